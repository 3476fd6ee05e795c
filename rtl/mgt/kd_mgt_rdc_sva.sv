// Reset crossings of kd_mgt: what one side takes from the other stays whole across the other's reset
module kd_mgt_rdc_sva #(
    parameter CMD_W  = 1,
    parameter CFG_W  = 1,
    parameter TX_W   = 1,
    parameter RD_W   = 1,
    parameter RX_W   = 1,
    parameter BANK_W = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              pclk,
    input logic              presetn,
    input logic              mg_up,
    input logic              dp_ready,
    input logic              cmd_take,
    input logic [ CMD_W-1:0] cmd_fields,
    input logic              cfg_take,
    input logic [ CFG_W-1:0] cfg_xfer,
    input logic              tx_take,
    input logic [  TX_W-1:0] tx_word,
    input logic              rd_take,
    input logic [  RD_W-1:0] rd_data,
    input logic              rx_take,
    input logic [  RX_W-1:0] rx_item,
    input logic              bank_take,
    input logic [BANK_W-1:0] bank_data,
    input logic [       2:0] pclk_gates,
    input logic              clk_gates
);

  // Times are noted the moment they happen, so the bookkeeping assigns at once.
  /* verilator lint_off BLKSEQ */

  // Zero-delay simulation cannot show a setup or hold failure, so we check its premise instead. A
  // tenth of the shortest clk period either side of an edge stands in for the flops' setup and
  // hold. It is measured from the clock, so the checker does not depend on a time unit.
  localparam realtime NEVER = -1.0e9;

  realtime clk_edge;
  realtime pclk_edge;
  realtime window;

  always @(posedge clk) begin
    if (clk_edge > NEVER && (window == 0.0 || ($realtime - clk_edge) / 10.0 < window))
      window = ($realtime - clk_edge) / 10.0;
    clk_edge = $realtime;
  end

  always @(posedge pclk) pclk_edge = $realtime;

  // Checks start once a clock edge has seen each reset asserted, because a run may start every
  // register from a random value, these included.
  bit  dp_reset_seen;
  bit  mg_reset_seen;
  wire armed = dp_reset_seen && mg_reset_seen;

  always @(posedge clk) if (rst_n === 1'b0) dp_reset_seen = 1'b1;
  always @(posedge pclk) if (presetn === 1'b0) mg_reset_seen = 1'b1;

  // the other side's reset read in this clock
  always @(mg_up) begin
    a_mg_up_on_edge :
    assert (!armed || rst_n !== 1'b1 || $realtime == clk_edge)
    else $error("mg_up changed at %0t, off a clk edge", $realtime);
  end

  always @(dp_ready) begin
    a_dp_ready_on_edge :
    assert (!armed || presetn !== 1'b1 || $realtime == pclk_edge)
    else $error("dp_ready changed at %0t, off a pclk edge", $realtime);
  end

  // gates of the takes
  always @(cmd_take) begin
    a_cmd_take_on_edge :
    assert (!armed || rst_n !== 1'b1 || $realtime == clk_edge)
    else $error("cmd_take changed at %0t, off a clk edge", $realtime);
  end

  always @(cfg_take) begin
    a_cfg_take_on_edge :
    assert (!armed || rst_n !== 1'b1 || $realtime == clk_edge)
    else $error("cfg_take changed at %0t, off a clk edge", $realtime);
  end

  always @(tx_take) begin
    a_tx_take_on_edge :
    assert (!armed || rst_n !== 1'b1 || $realtime == clk_edge)
    else $error("tx_take changed at %0t, off a clk edge", $realtime);
  end

  always @(rd_take) begin
    a_rd_take_on_edge :
    assert (!armed || presetn !== 1'b1 || $realtime == pclk_edge)
    else $error("read data take changed at %0t, off a pclk edge", $realtime);
  end

  always @(rx_take) begin
    a_rx_take_on_edge :
    assert (!armed || presetn !== 1'b1 || $realtime == pclk_edge)
    else $error("rx_take changed at %0t, off a pclk edge", $realtime);
  end

  // Gates of the loads into the holds. They decide both an accept and a load, so the holds' busy
  // flags may reach them only through a synchronizer.
  always @(pclk_gates) begin
    a_pclk_gates_on_edge :
    assert (!armed || presetn !== 1'b1 || $realtime == pclk_edge)
    else $error("a pclk load gate changed at %0t, off a pclk edge", $realtime);
  end

  always @(clk_gates) begin
    a_clk_gates_on_edge :
    assert (!armed || rst_n !== 1'b1 || $realtime == clk_edge)
    else $error("a clk load gate changed at %0t, off a clk edge", $realtime);
  end

  // Data of each take: no change within the window of an edge at which the take was enabled, or
  // had been enabled until less than the window before.
  realtime cmd_fall, cmd_taken, cmd_moved;
  realtime cfg_fall, cfg_taken, cfg_moved;
  realtime tx_fall, tx_taken, tx_moved;
  realtime rd_fall, rd_taken, rd_moved;
  realtime rx_fall, rx_taken, rx_moved;
  realtime bank_fall, bank_taken, bank_moved;

  // edges checked, for the directed bench
  int unsigned cmd_edges;
  int unsigned cfg_edges;
  int unsigned tx_edges;
  int unsigned rd_edges;
  int unsigned rx_edges;
  int unsigned bank_edges;

  // start values, set here since a random start would overwrite initializers
  initial begin
    dp_reset_seen = 1'b0;
    mg_reset_seen = 1'b0;
    clk_edge = NEVER;
    pclk_edge = NEVER;
    window = 0.0;
    cmd_fall = NEVER;
    cmd_taken = NEVER;
    cmd_moved = NEVER;
    cfg_fall = NEVER;
    cfg_taken = NEVER;
    cfg_moved = NEVER;
    tx_fall = NEVER;
    tx_taken = NEVER;
    tx_moved = NEVER;
    rd_fall = NEVER;
    rd_taken = NEVER;
    rd_moved = NEVER;
    rx_fall = NEVER;
    rx_taken = NEVER;
    rx_moved = NEVER;
    bank_fall = NEVER;
    bank_taken = NEVER;
    bank_moved = NEVER;
    cmd_edges = 0;
    cfg_edges = 0;
    tx_edges = 0;
    rd_edges = 0;
    rx_edges = 0;
    bank_edges = 0;
  end

  always @(negedge cmd_take) cmd_fall = $realtime;
  always @(negedge cfg_take) cfg_fall = $realtime;
  always @(negedge tx_take) tx_fall = $realtime;
  always @(negedge rd_take) rd_fall = $realtime;
  always @(negedge rx_take) rx_fall = $realtime;
  always @(negedge bank_take) bank_fall = $realtime;

  always @(posedge clk) begin
    if (armed && rst_n === 1'b1) begin
      if (cmd_take === 1'b1 || $realtime - cmd_fall < window) begin
        cmd_taken = $realtime;
        cmd_edges++;
        a_cmd_setup :
        assert ($realtime - cmd_moved >= window)
        else $error("command fields changed at %0t, before a take at %0t", cmd_moved, $realtime);
      end
      if (cfg_take === 1'b1 || $realtime - cfg_fall < window) begin
        cfg_taken = $realtime;
        cfg_edges++;
        a_cfg_setup :
        assert ($realtime - cfg_moved >= window)
        else $error("configuration changed at %0t, before a take at %0t", cfg_moved, $realtime);
      end
      if (tx_take === 1'b1 || $realtime - tx_fall < window) begin
        tx_taken = $realtime;
        tx_edges++;
        a_tx_setup :
        assert ($realtime - tx_moved >= window)
        else $error("channel word changed at %0t, before a take at %0t", tx_moved, $realtime);
      end
    end
  end

  always @(posedge pclk) begin
    if (armed && presetn === 1'b1) begin
      if (rd_take === 1'b1 || $realtime - rd_fall < window) begin
        rd_taken = $realtime;
        rd_edges++;
        a_rd_setup :
        assert ($realtime - rd_moved >= window)
        else $error("read data changed at %0t, before a take at %0t", rd_moved, $realtime);
      end
      if (rx_take === 1'b1 || $realtime - rx_fall < window) begin
        rx_taken = $realtime;
        rx_edges++;
        a_rx_setup :
        assert ($realtime - rx_moved >= window)
        else $error("channel item changed at %0t, before a take at %0t", rx_moved, $realtime);
      end
      if (bank_take === 1'b1 || $realtime - bank_fall < window) begin
        bank_taken = $realtime;
        bank_edges++;
        a_bank_setup :
        assert ($realtime - bank_moved >= window)
        else $error("counter bank changed at %0t, before a read at %0t", bank_moved, $realtime);
      end
    end
  end

  always @(cmd_fields) begin
    cmd_moved = $realtime;
    a_cmd_hold :
    assert (!armed || rst_n !== 1'b1 || $realtime - cmd_taken >= window)
    else $error("command fields changed at %0t, after a take at %0t", $realtime, cmd_taken);
  end

  always @(cfg_xfer) begin
    cfg_moved = $realtime;
    a_cfg_hold :
    assert (!armed || rst_n !== 1'b1 || $realtime - cfg_taken >= window)
    else $error("configuration changed at %0t, after a take at %0t", $realtime, cfg_taken);
  end

  always @(tx_word) begin
    tx_moved = $realtime;
    a_tx_hold :
    assert (!armed || rst_n !== 1'b1 || $realtime - tx_taken >= window)
    else $error("channel word changed at %0t, after a take at %0t", $realtime, tx_taken);
  end

  always @(rd_data) begin
    rd_moved = $realtime;
    a_rd_hold :
    assert (!armed || presetn !== 1'b1 || $realtime - rd_taken >= window)
    else $error("read data changed at %0t, after a take at %0t", $realtime, rd_taken);
  end

  always @(rx_item) begin
    rx_moved = $realtime;
    a_rx_hold :
    assert (!armed || presetn !== 1'b1 || $realtime - rx_taken >= window)
    else $error("channel item changed at %0t, after a take at %0t", $realtime, rx_taken);
  end

  // The whole bank, not only the row read, so that the address moving after the read is no move.
  always @(bank_data) begin
    bank_moved = $realtime;
    a_bank_hold :
    assert (!armed || presetn !== 1'b1 || $realtime - bank_taken >= window)
    else $error("counter bank changed at %0t, after a read at %0t", $realtime, bank_taken);
  end

  /* verilator lint_on BLKSEQ */

endmodule

bind kd_mgt kd_mgt_rdc_sva #(
    .CMD_W (KD_OP_W + KD_INJ_W + 1 + 256 + 64 + KD_ARG_W),
    .CFG_W (KD_XFER_W),
    .TX_W  (KD_GCC_W),
    .RD_W  (KD_TTI_RDATA_UNCORR + 1),
    .RX_W  (KD_GCC_W + 1),
    .BANK_W(KD_CNT_W * (KD_CNT_NUM + KD_LANES + KD_TCNT_NUM + 2 * KD_VAL_NUM))
) u_kd_mgt_rdc_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .pclk      (pclk),
    .presetn   (presetn),
    .mg_up     (mgt_mg_up),
    .dp_ready  (mgt_dp_ready),
    .cmd_take  (u_dp.cmd_take),
    .cmd_fields({mgt_cmd_op, mgt_cmd_inj, mgt_cmd_slot, mgt_cmd_key, mgt_cmd_ctr, mgt_cmd_arg}),
    .cfg_take  (u_dp.cfg_take),
    .cfg_xfer  (mgt_cfg_xfer),
    .tx_take   (u_kex.tx_take),
    .tx_word   (u_kex.tx_hold_q),
    .rd_take   (mgt_dp_ready && mgt_cmd_req_p && mgt_cmd_ack_p),
    .rd_data   (mgt_cmd_rdata),
    .rx_take   (u_kex.rx_take),
    .rx_item   (u_kex.rx_item_q),
    .bank_take (u_regs.access && u_regs.rd && u_regs.sel_bank && !u_regs.err),
    .bank_data (u_cnt.bank_flat),
    .pclk_gates({u_regs.cmd_busy, u_regs.cfg_idle, u_kex.tx_idle}),
    .clk_gates (u_kex.rx_idle)
);
