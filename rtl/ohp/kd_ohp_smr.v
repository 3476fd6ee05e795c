// Receive SM overhead. The BIP-8 of frame i is checked against the SM BIP byte of frame i+2, and
// the far-end BEI and BDI are read from word 0 of every frame that arrives in frame and aligned.
// BDI is integrated over five frames. Words pass unchanged with one cycle of delay.
module kd_ohp_smr (
    clk,
    rst_n,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb,
    bei_local,
    st_sm_bdi,
    ev_sm_bip,
    ev_sm_bei,
    bip,
    bip_ok
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_ohp.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  input wire [KD_SB_W-1:0] in_sb;
  output reg out_valid;
  output reg [KD_WORD_W-1:0] out_data;
  output reg [KD_SB_W-1:0] out_sb;
  output reg [KD_BEI_W-1:0] bei_local;
  output wire st_sm_bdi;
  output reg [KD_BEI_W-1:0] ev_sm_bip;
  output reg [KD_BEI_W-1:0] ev_sm_bei;
  output wire [KD_BIP_W-1:0] bip;
  output wire bip_ok;

  wire [KD_WIDX_W-1:0] widx = in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire                 aligned = in_sb[KD_SB_INF] && in_sb[KD_SB_LALIGN];

  wire [ KD_BIP_W-1:0] bip_prev2;
  wire                 bip_prev2_ok;

  kd_ohp_bip u_bip (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (in_valid),
      .widx        (widx),
      .data        (in_data),
      .word_ok     (aligned),
      .restart     (in_sb[KD_SB_BREAK]),
      .bip_prev2   (bip_prev2),
      .bip_prev2_ok(bip_prev2_ok)
  );

  assign bip    = bip_prev2;
  assign bip_ok = bip_prev2_ok;

  // checks on word 0
  wire                check = in_valid && (widx == 9'd0) && aligned;
  wire [KD_BIP_W-1:0] sm_bip = in_data[319-8*KD_SM_BIP_BYTE-:8];
  wire [KD_BEI_W-1:0] sm_bei = in_data[319-8*KD_SM_STAT_BYTE-:4];
  wire                sm_bdi = in_data[319-8*KD_SM_STAT_BYTE-4];
  wire [KD_BIP_W-1:0] bip_diff = sm_bip ^ bip_prev2;
  wire [KD_BEI_W-1:0] far_bei = kd_bei_count(sm_bei);

  wire [KD_BEI_W-1:0] violations = kd_bip_violations(bip_diff);

  wire                bip_usable = check && bip_prev2_ok && !in_sb[KD_SB_BREAK];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_sm_bip <= 4'd0;
      ev_sm_bei <= 4'd0;
      bei_local <= 4'd0;
    end else begin
      ev_sm_bip <= bip_usable ? violations : 4'd0;
      ev_sm_bei <= check ? far_bei : 4'd0;
      if (check) begin
        bei_local <= bip_usable ? violations : 4'd0;
      end
    end
  end

  kd_ohp_persist #(
      .FRAMES(5)
  ) u_bdi (
      .clk   (clk),
      .rst_n (rst_n),
      .sample(check),
      .value (sm_bdi),
      .level (st_sm_bdi)
  );

  // pass through
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      out_data <= in_data;
      out_sb   <= in_sb;
    end
  end

endmodule
