  // TCM and trail trace registers of either instance

  localparam logic [11:0] TCM_CTRL1 = 12'h200;
  localparam logic [11:0] SM_TTI_CTRL = 12'h218;
  localparam logic [11:0] PM_TTI_CTRL = 12'h21C;
  localparam logic [11:0] TTI_ADDR = 12'h220;
  localparam logic [11:0] TTI_WDATA = 12'h224;
  localparam logic [11:0] TTI_RDATA = 12'h228;
  localparam logic [11:0] TTI_STATUS = 12'h22C;
  localparam logic [11:0] TCM_STATUS1 = 12'h230;
  localparam logic [11:0] DM_RESULT1 = 12'h250;
  localparam logic [11:0] TTI_ALARM = 12'h270;
  localparam logic [11:0] TTI_IRQ_EN = 12'h274;
  localparam logic [11:0] TCM_IRQ_EN = 12'h278;
  localparam logic [11:0] TCM_ALARM1 = 12'h280;
  localparam logic [11:0] CNT_TCM_BASE = 12'h300;

  // TCM_CTRLk fields
  localparam int TCM_TX_MODE = 0;
  localparam int TCM_RX_MODE = 1;
  localparam int TCM_DM_MODE = 4;
  localparam int TCM_AIS_EN = 8;
  localparam int TCM_BDI_EN = 9;
  localparam int TCM_TIM_ACT = 10;
  localparam int TCM_TIM_MODE = 12;

  // CMD and INJECT additions
  localparam logic [31:0] CMD_TTI_WRITE = 32'h10;
  localparam logic [31:0] CMD_TTI_READ = 32'h20;
  localparam logic [31:0] CMD_TTI_VALIDATE = 32'h40;
  localparam logic [31:0] CMD_TTI_INVALIDATE = 32'h80;
  localparam int INJ_TCM_BIP = 13;

  // TTI_ADDR fields
  localparam int TTI_BYTE = 0;
  localparam int TTI_LAYER = 8;
  localparam int TTI_TABLE = 12;

  // TCM_STATUSk bits, in the order of the model's kd_m_tcm_status, and ALARM's summary bit
  localparam logic [31:0] TCM_STATUS_MASK = 32'hFFF;
  localparam int ALARM_TCM = 28;

  // CNT_TCMk_BIP at CNT_TCM_BASE + 8(k-1), CNT_TCMk_BEI 4 above it
  function automatic logic [11:0] cnt_tcm(input int k, input bit bei);
    return CNT_TCM_BASE + 8 * (k - 1) + (bei ? 4 : 0);
  endfunction

  task automatic tcm_write(input bit is_a, input logic [11:0] addr, input logic [31:0] value);
    if (is_a) tb_otne.u_apb_a.write(addr, value);
    else tb_otne.u_apb_b.write(addr, value);
  endtask

  task automatic tcm_read(input bit is_a, input logic [11:0] addr, output logic [31:0] value);
    if (is_a) tb_otne.u_apb_a.read(addr, value);
    else tb_otne.u_apb_b.read(addr, value);
  endtask

  task automatic tcm_command(input bit is_a, input logic [31:0] value);
    if (is_a) tb_otne.u_apb_a.command(value);
    else tb_otne.u_apb_b.command(value);
  endtask

  task automatic tcm_wait_config(input bit is_a);
    if (is_a)
      tb_otne.u_apb_a.wait_status(32'h1 << tb_otne.u_apb_a.ST_CFG_BUSY, 0, 1000, "CFG_BUSY clear");
    else
      tb_otne.u_apb_b.wait_status(32'h1 << tb_otne.u_apb_b.ST_CFG_BUSY, 0, 1000, "CFG_BUSY clear");
  endtask

  task automatic tcm_ctrl(input bit is_a, input int k, input int tx_mode, input int rx_mode,
                          input int dm_mode, input bit ais_en, input bit bdi_en, input bit tim_act,
                          input int tim_mode);
    logic [31:0] value = 0;
    value[TCM_TX_MODE] = tx_mode[0];
    value[TCM_RX_MODE+:2] = rx_mode[1:0];
    value[TCM_DM_MODE+:2] = dm_mode[1:0];
    value[TCM_AIS_EN] = ais_en;
    value[TCM_BDI_EN] = bdi_en;
    value[TCM_TIM_ACT] = tim_act;
    value[TCM_TIM_MODE+:2] = tim_mode[1:0];
    tcm_write(is_a, TCM_CTRL1 + 4 * (k - 1), value);
  endtask

  // A window command must not slip between the writes and the command of a key load on the same
  // bus, so each one holds the master's sequence lock as a key load does.
  task automatic tcm_lock(input bit is_a, input bit take);
    if (is_a) begin
      if (take) tb_otne.u_apb_a.sequence_lock.get(1);
      else tb_otne.u_apb_a.sequence_lock.put(1);
    end else begin
      if (take) tb_otne.u_apb_b.sequence_lock.get(1);
      else tb_otne.u_apb_b.sequence_lock.put(1);
    end
  endtask

  // one byte of a table through the window, then the table's valid bit
  task automatic tti_write(input bit is_a, input int tti_table, input int layer, input int index,
                           input byte unsigned value);
    tcm_lock(is_a, 1);
    tcm_write(is_a, TTI_ADDR, (tti_table << TTI_TABLE) | (layer << TTI_LAYER) | (index << TTI_BYTE));
    tcm_write(is_a, TTI_WDATA, value);
    tcm_command(is_a, CMD_TTI_WRITE);
    tcm_lock(is_a, 0);
  endtask

  task automatic tti_validate(input bit is_a, input int tti_table, input int layer, input bit valid);
    tcm_lock(is_a, 1);
    tcm_write(is_a, TTI_ADDR, (tti_table << TTI_TABLE) | (layer << TTI_LAYER));
    tcm_command(is_a, valid ? CMD_TTI_VALIDATE : CMD_TTI_INVALIDATE);
    tcm_lock(is_a, 0);
  endtask

  task automatic tti_read(input bit is_a, input int tti_table, input int layer, input int index,
                          output logic [31:0] value);
    tcm_lock(is_a, 1);
    tcm_write(is_a, TTI_ADDR, (tti_table << TTI_TABLE) | (layer << TTI_LAYER) | (index << TTI_BYTE));
    tcm_command(is_a, CMD_TTI_READ);
    tcm_read(is_a, TTI_RDATA, value);
    tcm_lock(is_a, 0);
  endtask

  // per-level BIP-8 insertion, one for each level set in the mask (bit k-1)
  task automatic tcm_inject(input bit is_a, input bit [5:0] levels);
    logic [31:0] value = 32'(levels) << INJ_TCM_BIP;
    if (is_a) tb_otne.u_apb_a.inject(value);
    else tb_otne.u_apb_b.inject(value);
  endtask

  // a snapshot (cleared after it if asked) with the TCM counters of every level
  task automatic tcm_snapshot(input bit is_a, input bit clear, output int unsigned bip[6],
                              output int unsigned bei[6]);
    logic [31:0] value;
    if (is_a) tb_otne.u_apb_a.snapshot(clear);
    else tb_otne.u_apb_b.snapshot(clear);
    for (int k = 1; k <= 6; k++) begin
      tcm_read(is_a, cnt_tcm(k, 0), value);
      bip[k-1] = value;
      tcm_read(is_a, cnt_tcm(k, 1), value);
      bei[k-1] = value;
    end
  endtask

  task automatic tcm_status(input bit is_a, input int k, output logic [31:0] value);
    tcm_read(is_a, TCM_STATUS1 + 4 * (k - 1), value);
    value &= TCM_STATUS_MASK;
  endtask
