// Receive side of one TCM level. Each qualified frame received and applied in monitor or sink
// mode updates the BIP-8 check, the far-end counts, STAT acceptance and the BIAE and BDI
// integration, while a transparent level holds every state at its reset value. A sink's trail
// signal fail drives its actions and, with its BIP-8 result, the paired source's BEI and BDI.
module kd_tcm_lvl_rx (
    clk,
    rst_n,
    mode,
    ais_en,
    bdi_en,
    tim_act,
    tim,
    lof,
    lom,
    lane_align,
    rec_valid,
    rec_qualified,
    rec_mode,
    rec_field_bip,
    rec_field_status,
    rec_bip,
    rec_bip_ok,
    st_ltc,
    st_ais,
    st_lck,
    st_oci,
    st_iae,
    st_biae,
    st_bdi,
    st_tsf,
    ais_req,
    bei_back,
    bdi_back,
    ev_bip,
    ev_bei
);

  `include "kd_frame.vh"
  `include "kd_ohp.vh"
  `include "kd_tcm.vh"

  input wire clk;
  input wire rst_n;
  input wire [KD_TCM_MODE_W-1:0] mode;
  input wire ais_en;
  input wire bdi_en;
  input wire tim_act;
  input wire tim;
  input wire lof;
  input wire lom;
  input wire lane_align;
  input wire rec_valid;
  input wire rec_qualified;
  input wire [KD_TCM_MODE_W-1:0] rec_mode;
  input wire [7:0] rec_field_bip;
  input wire [7:0] rec_field_status;
  input wire [7:0] rec_bip;
  input wire rec_bip_ok;
  output reg st_ltc;
  output reg st_ais;
  output reg st_lck;
  output reg st_oci;
  output reg st_iae;
  output wire st_biae;
  output wire st_bdi;
  output reg st_tsf;
  output reg ais_req;
  output reg [KD_TCM_BEI_W-1:0] bei_back;
  output reg bdi_back;
  output reg [KD_TCM_BEI_W-1:0] ev_bip;
  output reg [KD_TCM_BEI_W-1:0] ev_bei;

  wire active = (mode == KD_TCM_RX_MONITOR) || (mode == KD_TCM_RX_SINK);
  wire sink = (mode == KD_TCM_RX_SINK);
  wire rec_active = (rec_mode == KD_TCM_RX_MONITOR) || (rec_mode == KD_TCM_RX_SINK);
  wire take = rec_valid && rec_qualified && active && rec_active;

  wire [7:0] field_bip = rec_field_bip;
  wire [7:0] field_status = rec_field_status;
  wire [KD_TCM_BEI_W-1:0] field_bei = field_status[KD_TCM_BEI_LSB+:KD_TCM_BEI_W];
  wire field_bdi = field_status[KD_TCM_BDI_BIT];
  wire [2:0] field_stat = field_status[KD_TCM_STAT_W-1:0];
  wire maintenance = st_ltc || st_ais || st_lck || st_oci;

  // STAT acceptance
  reg [2:0] stat_seen_q;
  reg [1:0] stat_run_q;
  reg [2:0] stat_accepted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_seen_q     <= KD_STAT_NORMAL;
      stat_run_q      <= 2'd0;
      stat_accepted_q <= KD_STAT_NORMAL;
    end else if (!active) begin
      stat_seen_q     <= KD_STAT_NORMAL;
      stat_run_q      <= 2'd0;
      stat_accepted_q <= KD_STAT_NORMAL;
    end else if (take) begin
      stat_seen_q <= field_stat;
      if (field_stat != stat_seen_q) begin
        stat_run_q <= 2'd1;
      end else if (stat_run_q != 2'd3) begin
        stat_run_q <= stat_run_q + 2'd1;
      end
      if ((field_stat == stat_seen_q) && (stat_run_q == KD_TCM_STAT_FRAMES - 1)) begin
        stat_accepted_q <= field_stat;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_ltc <= 1'b0;
      st_ais <= 1'b0;
      st_lck <= 1'b0;
      st_oci <= 1'b0;
      st_iae <= 1'b0;
    end else begin
      st_ltc <= (stat_accepted_q == KD_TCM_STAT_LTC);
      st_ais <= (stat_accepted_q == KD_STAT_AIS);
      st_lck <= (stat_accepted_q == KD_STAT_LCK);
      st_oci <= (stat_accepted_q == KD_STAT_OCI);
      st_iae <= (stat_accepted_q == KD_TCM_STAT_IAE);
    end
  end

  // BIAE and BDI integration
  kd_tcm_persist #(
      .FRAMES(KD_TCM_BIAE_FRAMES)
  ) u_biae (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (!active),
      .sample(take),
      .value (field_bei == KD_TCM_BIAE),
      .level (st_biae)
  );

  kd_tcm_persist #(
      .FRAMES(KD_TCM_BDI_FRAMES)
  ) u_bdi (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (!active),
      .sample(take),
      .value (field_bdi),
      .level (st_bdi)
  );

  // BIP-8 difference and far-end BEI, counted a cycle later
  // The skip conditions are taken before the frame's own STAT and BIAE updates land.
  reg take_q;
  reg [7:0] bip_diff_q;
  reg bip_use_q;
  reg [KD_TCM_BEI_W-1:0] bei_q;
  reg bei_use_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q     <= 1'b0;
      bip_diff_q <= 8'd0;
      bip_use_q  <= 1'b0;
      bei_q      <= {KD_TCM_BEI_W{1'b0}};
      bei_use_q  <= 1'b0;
    end else begin
      take_q <= take;
      if (take) begin
        bip_diff_q <= field_bip ^ rec_bip;
        bip_use_q  <= rec_bip_ok && !maintenance;
        bei_q      <= field_bei;
        bei_use_q  <= !maintenance && !st_biae;
      end
    end
  end

  wire [KD_TCM_BEI_W-1:0] violations = kd_bip_violations(bip_diff_q);
  reg  [KD_TCM_BEI_W-1:0] violations_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_bip       <= {KD_TCM_BEI_W{1'b0}};
      ev_bei       <= {KD_TCM_BEI_W{1'b0}};
      violations_q <= {KD_TCM_BEI_W{1'b0}};
    end else begin
      ev_bip <= (take_q && bip_use_q) ? violations : {KD_TCM_BEI_W{1'b0}};
      ev_bei <= (take_q && bei_use_q) ? kd_bei_count(bei_q) : {KD_TCM_BEI_W{1'b0}};
      if (!active) begin
        violations_q <= {KD_TCM_BEI_W{1'b0}};
      end else if (take_q) begin
        violations_q <= bip_use_q ? violations : {KD_TCM_BEI_W{1'b0}};
      end
    end
  end

  // trail signal fail and its actions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_tsf   <= 1'b0;
      ais_req  <= 1'b0;
      bdi_back <= 1'b0;
      bei_back <= {KD_TCM_BEI_W{1'b0}};
    end else begin
      st_tsf   <= active && (maintenance || (tim && tim_act) || lof || lom || !lane_align);
      ais_req  <= sink && ais_en && st_tsf;
      bdi_back <= sink && bdi_en && st_tsf;
      if (!sink) begin
        bei_back <= {KD_TCM_BEI_W{1'b0}};
      end else if (st_iae) begin
        bei_back <= KD_TCM_BIAE;
      end else begin
        bei_back <= violations_q;
      end
    end
  end

endmodule
