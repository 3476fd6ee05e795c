// Syndromes S0 to S15 of the 16 codewords of a row, by Horner's rule over the 2
// or 3 symbols that each codeword has in every word. The accumulators restart on
// the first word of a row, and the finished set is copied to the hold register on
// the last word so that the solvers can read it while the next row arrives. The
// hold register moves down one codeword at the end of every solver slot, and its
// next value is given out so that a solver can load its start state with it.
module kd_fdec_synd (
    clk,
    step,
    row_first,
    row_odd,
    row_done,
    shift,
    data,
    synd_next
);

  `include "kd_frame.vh"
  `include "kd_fec.vh"

  localparam SYM_W = 8;
  localparam CW = KD_RS_CW_PER_ROW;
  localparam NSYN = KD_RS_PARITY;
  localparam SET_W = NSYN * SYM_W;

  input wire clk;
  input wire step;
  input wire row_first;
  input wire row_odd;
  input wire row_done;
  input wire shift;
  input wire [KD_WORD_W-1:0] data;
  output wire [CW*SET_W-1:0] synd_next;

  // codeword 0 goes straight to its solver and is not held
  reg [CW*SET_W-1:SET_W] synd_hold;

  genvar cw_gen;
  genvar syn_gen;
  generate
    for (cw_gen = 0; cw_gen < CW; cw_gen = cw_gen + 1) begin : g_cw
      // bytes of this codeword in an even and an odd word
      localparam FIRST_EVEN = kd_cw_first(cw_gen, 0);
      localparam COUNT_EVEN = kd_cw_count(cw_gen, 0);
      localparam FIRST_ODD = kd_cw_first(cw_gen, 1);
      localparam COUNT_ODD = kd_cw_count(cw_gen, 1);

      for (syn_gen = 0; syn_gen < NSYN; syn_gen = syn_gen + 1) begin : g_syn
        reg     [SYM_W-1:0] acc;
        reg     [SYM_W-1:0] even_next;
        reg     [SYM_W-1:0] odd_next;
        reg     [SYM_W-1:0] base;
        integer             slot;

        // S = S * a^(i m) + sum of u_t * a^(i (m - 1 - t))
        always @* begin
          base = row_first ? {SYM_W{1'b0}} : acc;
          even_next = kd_gf_mulc(base, syn_gen * COUNT_EVEN);
          odd_next = kd_gf_mulc(base, syn_gen * COUNT_ODD);
          for (slot = 0; slot < 3; slot = slot + 1) begin
            if (slot < COUNT_EVEN) begin
              even_next = even_next ^ kd_gf_mulc(
                data[KD_WORD_W-SYM_W*(FIRST_EVEN+16*slot)-1-:SYM_W],
                syn_gen * (COUNT_EVEN - 1 - slot)
              );
            end
            if (slot < COUNT_ODD) begin
              odd_next = odd_next ^ kd_gf_mulc(data[KD_WORD_W-SYM_W*(FIRST_ODD+16*slot)-1-:SYM_W],
                                               syn_gen * (COUNT_ODD - 1 - slot));
            end
          end
        end

        wire [SYM_W-1:0] acc_next = row_odd ? odd_next : even_next;
        wire [SYM_W-1:0] hold_above;

        if (cw_gen < CW - 1) begin : g_above
          assign hold_above = synd_hold[SET_W*(cw_gen+1)+SYM_W*syn_gen+:SYM_W];
        end else begin : g_top
          assign hold_above = synd_hold[SET_W*cw_gen+SYM_W*syn_gen+:SYM_W];
        end

        assign synd_next[SET_W*cw_gen+SYM_W*syn_gen+:SYM_W] = row_done ? acc_next : hold_above;

        always @(posedge clk) begin
          if (step) begin
            acc <= acc_next;
          end
        end

        if (cw_gen > 0) begin : g_hold
          always @(posedge clk) begin
            if ((step && row_done) || shift) begin
              synd_hold[SET_W*cw_gen+SYM_W*syn_gen+:SYM_W] <=
                  synd_next[SET_W*cw_gen+SYM_W*syn_gen+:SYM_W];
            end
          end
        end
      end
    end
  endgenerate

endmodule
