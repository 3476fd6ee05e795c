// Fixed delay of a word and its sideband for the keystream wait, in a
// circular buffer behind the RAM wrapper with SECDED, sized from LAG.
// The buffer is written and read on every cycle, so a word leaves exactly
// LAG cycles after it entered. The word's position also travels in flops,
// so a word whose sideband is uncorrectable still leaves where it belongs,
// with every byte flagged bad.
module kd_sec_dly #(
    parameter LAG = 17
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    in_sb,
    inj_ecc_single,
    inj_ecc_double,
    rd_valid,
    out_data,
    out_sb,
    out_single,
    out_double
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_frame.vh"
  `include "kd_word.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  input wire [KD_SB_W-1:0] in_sb;
  input wire inj_ecc_single;
  input wire inj_ecc_double;
  input wire rd_valid;
  output reg [KD_WORD_W-1:0] out_data;
  output reg [KD_SB_W-1:0] out_sb;
  output reg out_single;
  output reg out_double;

  localparam GROUPS = KD_WORD_W / 64;
  localparam GROUP_W = 72;
  localparam SB_CODE_W = KD_SB_W + 8;
  localparam RAM_W = GROUPS * GROUP_W + SB_CODE_W;

  // The write takes one cycle and the read and its decode two, so the read
  // trails the write by LAG - 3 entries. The buffer is the next power of two
  // above that, which keeps the address wrap free.
  localparam READ_BACK = LAG - 3;
  localparam ADDR_W = $clog2(READ_BACK + 1);
  localparam RAM_DEPTH = 1 << ADDR_W;

  // FAS, MFAS and the OTU overhead of row 1
  localparam OH_BYTES = 14;

  // frame start, word index and MFAS, then IF, IM, lane alignment and break
  localparam POS_W = KD_SB_MFAS_LSB + KD_SB_MFAS_W;
  localparam ALIGN_W = KD_SB_BREAK - KD_SB_INF + 1;

  // Depths above 32 would leave the flop build of the RAM wrapper, and a
  // read that does not trail the write returns the wrong word. Either stops
  // elaboration on the missing module below.
  generate
    if (READ_BACK < 1 || RAM_DEPTH > 32) begin : g_depth_check
      kd_sec_dly_depth_out_of_range u_depth_check ();
    end
  endgenerate

  // error insertion into byte 0 of the next valid word
  reg dly_inj_single;
  reg dly_inj_double;
  wire [63:0] inj_mask = dly_inj_double ? {2'b11, 62'h0} : dly_inj_single ? {1'b1, 63'h0} : 64'h0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_inj_single <= 1'b0;
      dly_inj_double <= 1'b0;
    end else begin
      dly_inj_single <= inj_ecc_single || (dly_inj_single && !in_valid);
      dly_inj_double <= inj_ecc_double || (dly_inj_double && !in_valid);
    end
  end

  // encode, then flip the injected bits so the stored word carries the error
  wire [RAM_W-1:0] enc_code;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_enc
      wire [GROUP_W-1:0] code;

      kd_secded_enc #(
          .DATA_W (64),
          .CHECK_W(8)
      ) u_enc (
          .data(in_data[KD_WORD_W-1-64*group-:64]),
          .code(code)
      );

      if (group == 0) begin : g_inj
        assign enc_code[0+:GROUP_W] = code ^ {8'h00, inj_mask};
      end else begin : g_plain
        assign enc_code[GROUP_W*group+:GROUP_W] = code;
      end
    end
  endgenerate

  kd_secded_enc #(
      .DATA_W (KD_SB_W),
      .CHECK_W(8)
  ) u_sb_enc (
      .data(in_sb),
      .code(enc_code[GROUPS*GROUP_W+:SB_CODE_W])
  );

  // circular buffer
  reg  [ADDR_W-1:0] dly_wr_addr;
  reg  [ RAM_W-1:0] dly_wr_code;
  wire [ RAM_W-1:0] rd_code;

  wire [ADDR_W-1:0] dly_rd_addr = dly_wr_addr - READ_BACK[ADDR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dly_wr_addr <= {ADDR_W{1'b0}};
    else dly_wr_addr <= dly_wr_addr + 1'b1;
  end

  always @(posedge clk) begin
    dly_wr_code <= enc_code;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire ram_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  kd_ram_1r1w #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (RAM_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (1'b1),
      .wr_addr (dly_wr_addr),
      .wr_data (dly_wr_code),
      .rd_en   (1'b1),
      .rd_addr (dly_rd_addr),
      .rd_data (rd_code),
      .overflow(ram_overflow)
  );

  // decode
  wire [KD_WORD_W-1:0] rd_data;
  wire [GROUPS-1:0] rd_single;
  wire [GROUPS-1:0] rd_double;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_dec
      kd_secded_dec #(
          .DATA_W (64),
          .CHECK_W(8)
      ) u_dec (
          .code      (rd_code[GROUP_W*group+:GROUP_W]),
          .data      (rd_data[KD_WORD_W-1-64*group-:64]),
          .err_single(rd_single[group]),
          .err_double(rd_double[group])
      );
    end
  endgenerate

  wire [KD_SB_W-1:0] rd_sb;
  wire               rd_sb_single;
  wire               rd_sb_double;

  kd_secded_dec #(
      .DATA_W (KD_SB_W),
      .CHECK_W(8)
  ) u_sb_dec (
      .code      (rd_code[GROUPS*GROUP_W+:SB_CODE_W]),
      .data      (rd_sb),
      .err_single(rd_sb_single),
      .err_double(rd_sb_double)
  );

  // position copy in flops, level with the read
  reg [POS_W-1:0] dly_pos[0:LAG-2];
  reg [ALIGN_W-1:0] dly_align[0:LAG-2];
  integer stage;

  always @(posedge clk) begin
    dly_pos[0]   <= in_sb[POS_W-1:0];
    dly_align[0] <= in_sb[KD_SB_BREAK:KD_SB_INF];
    for (stage = 1; stage < LAG - 1; stage = stage + 1) begin
      dly_pos[stage]   <= dly_pos[stage-1];
      dly_align[stage] <= dly_align[stage-1];
    end
  end

  // Rebuilding the position from the previous word would be wrong for the
  // first word after a break, grid move or realignment, so the flop copy
  // is used and only the frame number comes from the previous word.
  reg [KD_SB_W-1:0] lost_sb;

  always @(*) begin
    lost_sb = out_sb;
    lost_sb[POS_W-1:0] = dly_pos[LAG-2];
    lost_sb[KD_SB_BREAK:KD_SB_INF] = dly_align[LAG-2];
    lost_sb[KD_SB_BAD_LSB+:KD_SB_BAD_W] = {KD_SB_BAD_W{1'b1}};
  end

  // An uncorrectable word 0 gets its frame overhead back from the sideband,
  // so that one upset cannot cost the far end a frame alignment.
  wire [KD_SB_W-1:0] dec_sb = rd_sb_double ? lost_sb : rd_sb;
  wire dec_bad = (|rd_double) || rd_sb_double;
  wire dec_word0 = dec_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W] == {KD_SB_WIDX_W{1'b0}};
  wire [8*OH_BYTES-1:0] frame_oh = {
    {3{KD_OA1}}, {3{KD_OA2}}, dec_sb[KD_SB_MFAS_LSB+:KD_SB_MFAS_W], {(OH_BYTES - 7) {8'h00}}
  };
  wire [KD_WORD_W-1:0] dec_data = (dec_bad && dec_word0) ?
      {frame_oh, rd_data[KD_WORD_W-1-8*OH_BYTES:0]} : rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_single <= 1'b0;
      out_double <= 1'b0;
      out_sb <= {KD_SB_W{1'b0}};
    end else begin
      out_single <= rd_valid && ((|rd_single) || rd_sb_single);
      out_double <= rd_valid && dec_bad;
      if (rd_valid) out_sb <= dec_sb;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) out_data <= dec_data;
  end

endmodule
