// Syndrome unit for the decoder proof: every codeword's syndrome set is replaced by a tag
// (valid, row number modulo 8, codeword), with the hold register and its shift kept as they are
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

  localparam SYM_W = 8;
  localparam CW = KD_RS_CW_PER_ROW;
  localparam SET_W = KD_RS_PARITY * SYM_W;

  input wire clk;
  input wire step;
  input wire row_first;
  input wire row_odd;
  input wire row_done;
  input wire shift;
  input wire [KD_WORD_W-1:0] data;
  output wire [CW*SET_W-1:0] synd_next;

  // row number, left free at the start like the accumulators it stands for
  reg  [2:0] row_num;
  wire [2:0] row_num_next = row_num + 3'd1;

  always @(posedge clk) begin
    if (step && row_done) begin
      row_num <= row_num_next;
    end
  end

  reg [CW*SYM_W-1:SYM_W] hold;

  genvar cw_gen;
  generate
    for (cw_gen = 0; cw_gen < CW; cw_gen = cw_gen + 1) begin : g_cw
      localparam [3:0] CW_NUM = cw_gen;
      wire [SYM_W-1:0] fresh = {1'b1, row_num_next, CW_NUM};
      wire [SYM_W-1:0] above;
      wire [SYM_W-1:0] next_tag = row_done ? fresh : above;

      if (cw_gen < CW - 1) begin : g_above
        assign above = hold[SYM_W*(cw_gen+1)+:SYM_W];
      end else begin : g_top
        assign above = hold[SYM_W*cw_gen+:SYM_W];
      end

      assign synd_next[SET_W*cw_gen+:SET_W] = {{(SET_W - SYM_W) {1'b0}}, next_tag};

      if (cw_gen > 0) begin : g_hold
        always @(posedge clk) begin
          if ((step && row_done) || shift) begin
            hold[SYM_W*cw_gen+:SYM_W] <= next_tag;
          end
        end
      end
    end
  endgenerate

endmodule
