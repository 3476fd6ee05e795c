// Register access for delay measurement, the trail trace window and the table alarms
// Included after kd_tb_tcm_apb.svh, whose register names it shares; 1 names instance A, 0 B.

// TCM_CTRLk, SM_TTI_CTRL and PM_TTI_CTRL fields
localparam int TC_TX_MODE = 0;
localparam int TC_RX_MODE = 1;
localparam int TC_DM_MODE = 4;
localparam int TC_AIS_EN = 8;
localparam int TC_BDI_EN = 9;
localparam int TC_TIM_ACT = 10;
localparam int TC_TIM_MODE = 12;

localparam int RX_TRANSPARENT = 0;
localparam int RX_MONITOR = 1;
localparam int RX_SINK = 2;
localparam int DM_PASS = 0;
localparam int DM_LOOPBACK = 1;
localparam int DM_ORIGINATE = 2;
localparam int TIM_OFF = 0;
localparam int TIM_SAPI = 1;
localparam int TIM_DAPI = 2;
localparam int TIM_BOTH = 3;

// TTI_ADDR tables and layers
localparam int TABLE_TX = 0;
localparam int TABLE_EXPECTED = 1;
localparam int TABLE_ACCEPTED = 2;
localparam int LAYER_SM = 0;
localparam int LAYER_PM = 1;

// TTI_STATUS fields
localparam int TS_TX_VALID = 0;
localparam int TS_EXP_VALID = 8;
localparam int TS_RX_VALID = 16;
localparam int TS_TIM = 24;

// TCM_STATUSk bits
localparam int LS_LTC = 0;
localparam int LS_AIS = 1;
localparam int LS_LCK = 2;
localparam int LS_OCI = 3;
localparam int LS_IAE = 4;
localparam int LS_BIAE = 5;
localparam int LS_BDI = 6;
localparam int LS_TIM = 7;
localparam int LS_TSF = 8;
localparam int LS_DM_RUNNING = 9;
localparam int LS_DM_DONE = 10;
localparam int LS_DM_FAILED = 11;

// TCM_ALARMk takes the TCM_STATUSk positions, TTI_ALARM has TIM per layer and the table errors
localparam int TA_ECC_SINGLE = 8;
localparam int TA_ECC_DOUBLE = 9;

// CMD and INJECT additions
localparam logic [31:0] CMD_DM_START = 32'h400;
localparam int CMD_DM_LEVEL = 12;
localparam logic [31:0] INJ_TTI_ECC_SINGLE = 32'h800;
localparam logic [31:0] INJ_TTI_ECC_DOUBLE = 32'h1000;

// counters after the release 1.0 bank: BIP and BEI per level, then the table SECDED counts
localparam logic [11:0] CNT_TTI_ECC_CORR = CNT_TCM_BASE + 12'h030;
localparam logic [11:0] CNT_TTI_ECC_UNCORR = CNT_TCM_BASE + 12'h034;

task automatic tcm_transfer(input bit is_a, input bit write, input logic [11:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output bit err);
  if (is_a) tb_otne.u_apb_a.transfer(write, addr, wdata, rdata, err);
  else tb_otne.u_apb_b.transfer(write, addr, wdata, rdata, err);
endtask

task automatic tcm_status_wait(input bit is_a, input logic [31:0] mask, input logic [31:0] want,
                               input int timeout, input string what);
  if (is_a) tb_otne.u_apb_a.wait_status(mask, want, timeout, what);
  else tb_otne.u_apb_b.wait_status(mask, want, timeout, what);
endtask

// a window command or a start, with the bus held so no snapshot or key load comes between
task automatic window_command(input bit is_a, input logic [31:0] value);
  if (is_a) begin
    tb_otne.u_apb_a.sequence_lock.get(1);
    tb_otne.u_apb_a.command(value);
    tb_otne.u_apb_a.sequence_lock.put(1);
  end else begin
    tb_otne.u_apb_b.sequence_lock.get(1);
    tb_otne.u_apb_b.command(value);
    tb_otne.u_apb_b.sequence_lock.put(1);
  end
endtask

task automatic inject_bits(input bit is_a, input logic [31:0] value);
  if (is_a) tb_otne.u_apb_a.inject(value);
  else tb_otne.u_apb_b.inject(value);
endtask

function automatic logic [31:0] tti_address(input int table_id, input int layer, input int index);
  return (table_id << 12) | (layer << 8) | (index & 63);
endfunction

// level configuration
function automatic logic [31:0] level_ctrl(input int tx_mode, input int rx_mode, input int dm_mode,
                                           input bit ais_en, input bit bdi_en, input bit tim_act,
                                           input int tim_mode);
  return (tx_mode << TC_TX_MODE) | (rx_mode << TC_RX_MODE) | (dm_mode << TC_DM_MODE) |
      (ais_en << TC_AIS_EN) | (bdi_en << TC_BDI_EN) | (tim_act << TC_TIM_ACT) |
      (tim_mode << TC_TIM_MODE);
endfunction

// a configuration register, then CFG_BUSY clear so the set has reached the datapath
task automatic level_config(input bit is_a, input int level, input logic [31:0] value);
  tcm_write(is_a, TCM_CTRL1 + 4 * (level - 1), value);
  tcm_status_wait(is_a, 32'h1 << tb_otne.u_apb_a.ST_CFG_BUSY, 0, 1000, "CFG_BUSY clear");
endtask

task automatic layer_tim_config(input bit is_a, input int layer, input bit tim_act,
                                input int tim_mode);
  logic [31:0] value = (tim_act << TC_TIM_ACT) | (tim_mode << TC_TIM_MODE);
  if (layer == LAYER_SM) tcm_write(is_a, SM_TTI_CTRL, value);
  else if (layer == LAYER_PM) tcm_write(is_a, PM_TTI_CTRL, value);
  else begin
    logic [31:0] ctrl;
    tcm_read(is_a, TCM_CTRL1 + 4 * (layer - 2), ctrl);
    ctrl &= ~((32'h1 << TC_TIM_ACT) | (32'h3 << TC_TIM_MODE));
    tcm_write(is_a, TCM_CTRL1 + 4 * (layer - 2), ctrl | value);
  end
  tcm_status_wait(is_a, 32'h1 << tb_otne.u_apb_a.ST_CFG_BUSY, 0, 1000, "CFG_BUSY clear");
endtask

// window
task automatic tti_write_byte(input bit is_a, input int table_id, input int layer, input int index,
                              input byte unsigned data);
  tcm_write(is_a, TTI_ADDR, tti_address(table_id, layer, index));
  tcm_write(is_a, TTI_WDATA, data);
  window_command(is_a, CMD_TTI_WRITE);
endtask

task automatic tti_read_byte(input bit is_a, input int table_id, input int layer, input int index,
                             output logic [31:0] rdata);
  tcm_write(is_a, TTI_ADDR, tti_address(table_id, layer, index));
  window_command(is_a, CMD_TTI_READ);
  tcm_read(is_a, TTI_RDATA, rdata);
endtask

// whole layer: 64 bytes of a transmit or accepted table, 32 of an expected table
task automatic tti_write_layer(input bit is_a, input int table_id, input int layer,
                               input byte unsigned trace[64]);
  int length = table_id == TABLE_EXPECTED ? 32 : 64;
  for (int i = 0; i < length; i++) tti_write_byte(is_a, table_id, layer, i, trace[i]);
endtask

// read a layer back, counting bytes that differ from trace and reads without VALID
task automatic tti_check_layer(input bit is_a, input int table_id, input int layer,
                               input byte unsigned trace[64], input string what);
  logic [31:0] rdata;
  int length = table_id == TABLE_EXPECTED ? 32 : 64;
  int wrong = 0;
  int invalid = 0;
  int uncorrectable = 0;
  string first = "";
  for (int i = 0; i < length; i++) begin
    tti_read_byte(is_a, table_id, layer, i, rdata);
    if (!rdata[8]) invalid++;
    if (rdata[9]) uncorrectable++;
    if (rdata[7:0] != trace[i]) begin
      if (wrong == 0) first = $sformatf(" (first at byte %0d: %02x, expected %02x)", i, rdata[7:0],
                                        trace[i]);
      wrong++;
    end
  end
  if (wrong != 0 || invalid != 0 || uncorrectable != 0)
    fail($sformatf("%s: %s table %0d layer %0d read back with %0d wrong bytes%s, %0d without VALID, %0d UNCORR",
                   what, is_a ? "A" : "B", table_id, layer, wrong, first, invalid, uncorrectable));
endtask

// delay measurement
task automatic dm_start(input bit is_a, input int level);
  window_command(is_a, CMD_DM_START | (level << CMD_DM_LEVEL));
endtask

// a start the register map must refuse with pslverr
task automatic dm_start_refused(input bit is_a, input int level, input string what);
  logic [31:0] unused;
  bit err;
  tcm_status_wait(is_a, 32'h1 << tb_otne.u_apb_a.ST_CMD_BUSY, 0, 1000, "CMD_BUSY clear");
  tcm_transfer(is_a, 1, tb_otne.u_apb_a.CMD, CMD_DM_START | (level << CMD_DM_LEVEL), unused, err);
  if (!err) fail($sformatf("%s: the start on level %0d was taken", what, level));
  tcm_status_wait(is_a, 32'h1 << tb_otne.u_apb_a.ST_CMD_BUSY, 0, 1000, "CMD_BUSY clear");
endtask

// every sticky TCM and trail trace alarm of one end cleared
task automatic tcm_alarms_clear(input bit is_a);
  for (int level = 1; level <= 6; level++) tcm_write(is_a, TCM_ALARM1 + 4 * (level - 1), '1);
  tcm_write(is_a, TTI_ALARM, '1);
endtask

task automatic tcm2_alarms_clear();
  tcm_alarms_clear(1);
  tcm_alarms_clear(0);
endtask

task automatic level_status(input bit is_a, input int level, output logic [31:0] value);
  tcm_read(is_a, TCM_STATUS1 + 4 * (level - 1), value);
endtask

task automatic dm_result(input bit is_a, input int level, output int value);
  logic [31:0] word;
  tcm_read(is_a, DM_RESULT1 + 4 * (level - 1), word);
  value = word[15:0];
endtask

// one counter of the TCM bank through a snapshot that clears nothing
task automatic tcm_counter(input bit is_a, input logic [11:0] addr, output int unsigned value);
  logic [31:0] word;
  if (is_a) begin
    tb_otne.u_apb_a.sequence_lock.get(1);
    tb_otne.u_apb_a.command(tb_otne.u_apb_a.CMD_SNAPSHOT);
    tb_otne.u_apb_a.read(addr, word);
    tb_otne.u_apb_a.sequence_lock.put(1);
  end else begin
    tb_otne.u_apb_b.sequence_lock.get(1);
    tb_otne.u_apb_b.command(tb_otne.u_apb_b.CMD_SNAPSHOT);
    tb_otne.u_apb_b.read(addr, word);
    tb_otne.u_apb_b.sequence_lock.put(1);
  end
  value = word;
endtask

function automatic string level_status_text(input logic [31:0] value);
  string names[12] = '{"LTC", "AIS", "LCK", "OCI", "IAE", "BIAE", "BDI", "TIM", "TSF", "DM_RUNNING",
                       "DM_DONE", "DM_FAILED"};
  string s = "";
  for (int i = 0; i < 12; i++) if (value[i]) s = {s, " ", names[i]};
  return s == "" ? " clear" : s;
endfunction
