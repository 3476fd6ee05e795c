// Transmit SM overhead. Word 0 of each frame leaves with TTI zero, the BIP-8 of the frame two
// before it, and BEI and BDI from the receiver. GCC0, OSMC and RES are zeroed on the way.
module kd_ohp_smt (
    clk,
    rst_n,
    inj_sm_bip,
    bei,
    bdi,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb,
    bip
);

  `include "kd_frame.vh"
  `include "kd_word.vh"

  input wire clk;
  input wire rst_n;
  input wire inj_sm_bip;
  input wire [3:0] bei;
  input wire bdi;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  input wire [KD_SB_W-1:0] in_sb;
  output reg out_valid;
  output reg [KD_WORD_W-1:0] out_data;
  output reg [KD_SB_W-1:0] out_sb;
  output wire [7:0] bip;

  wire [KD_WIDX_W-1:0] widx = in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire                 frame_start = in_valid && (widx == 9'd0);

  wire [          7:0] bip_prev2;
  wire                 bip_prev2_ok;

  kd_ohp_bip u_bip (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (in_valid),
      .widx        (widx),
      .data        (in_data),
      .word_ok     (1'b1),
      .restart     (1'b0),
      .bip_prev2   (bip_prev2),
      .bip_prev2_ok(bip_prev2_ok)
  );

  // error insertion waits for the next word 0
  reg  inj_pending_q;
  wire inj_now = inj_pending_q || inj_sm_bip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_pending_q <= 1'b0;
    end else begin
      inj_pending_q <= inj_now && !frame_start;
    end
  end

  // SM bytes
  wire [7:0] sm_bip = bip_prev2 ^ {8{inj_now}};
  wire [7:0] sm_stat = {bei, bdi, 3'b000};

  reg [KD_WORD_W-1:0] data_next;
  always @* begin
    data_next = in_data;
    if (widx == 9'd0) begin
      data_next[319-8*KD_SM_TTI_BYTE-:8]  = 8'h00;
      data_next[319-8*KD_SM_BIP_BYTE-:8]  = sm_bip;
      data_next[319-8*KD_SM_STAT_BYTE-:8] = sm_stat;
      data_next[319-8*KD_GCC0_BYTE-:32]   = 32'h0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      out_data <= data_next;
      out_sb   <= in_sb;
    end
  end

  assign bip = bip_prev2;

  // bip_prev2_ok only matters on receive
  wire unused_ok = bip_prev2_ok;

endmodule
