// Register map and APB access rules, without traffic for the most part

  // register classes
  localparam int REG_NONE = 0;
  localparam int REG_RO = 1;
  localparam int REG_RW = 2;
  localparam int REG_WO = 3;
  localparam int REG_W1C = 4;
  localparam int REG_BANK = 5;

  // offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_LOF_THR = 12'h014;
  localparam logic [11:0] REG_LOM_THR = 12'h018;
  localparam logic [11:0] REG_MISMATCH_LIMIT = 12'h01C;
  localparam logic [11:0] REG_TX_AID = 12'h020;
  localparam logic [11:0] REG_RX_AID = 12'h024;
  localparam logic [11:0] REG_CMD = 12'h030;
  localparam logic [11:0] REG_INJECT = 12'h034;
  localparam logic [11:0] REG_KEY0 = 12'h040;
  localparam logic [11:0] REG_KEY7 = 12'h05C;
  localparam logic [11:0] REG_LOAD_CTR_LO = 12'h060;
  localparam logic [11:0] REG_LOAD_CTR_HI = 12'h064;
  localparam logic [11:0] REG_STATUS = 12'h070;
  localparam logic [11:0] REG_LANE_LOCK = 12'h074;
  localparam logic [11:0] REG_ALARM = 12'h080;
  localparam logic [11:0] REG_IRQ_EN = 12'h084;
  localparam logic [11:0] REG_CNT_FIRST = 12'h100;
  localparam logic [11:0] REG_CNT_LAST = 12'h164;
  localparam logic [11:0] REG_CNT_STX_ECC_CORR = 12'h158;
  localparam logic [11:0] REG_CNT_STX_ECC_UNCORR = 12'h15C;
  localparam logic [11:0] REG_PRBS_FIRST = 12'h180;
  localparam logic [11:0] REG_PRBS_LAST = 12'h1CC;
  localparam logic [11:0] REG_TX_CTR0_LO = 12'h1E0;
  localparam logic [11:0] REG_RX_FLOOR0_LO = 12'h1F0;
  localparam logic [11:0] REG_BANK_LAST = 12'h1FC;
  localparam logic [11:0] REG_TCM_CTRL1 = 12'h200;
  localparam logic [11:0] REG_TCM_CTRL6 = 12'h214;
  localparam logic [11:0] REG_SM_TTI_CTRL = 12'h218;
  localparam logic [11:0] REG_PM_TTI_CTRL = 12'h21C;
  localparam logic [11:0] REG_TTI_ADDR = 12'h220;
  localparam logic [11:0] REG_TTI_WDATA = 12'h224;
  localparam logic [11:0] REG_TTI_RDATA = 12'h228;
  localparam logic [11:0] REG_TTI_STATUS = 12'h22C;
  localparam logic [11:0] REG_TCM_STATUS1 = 12'h230;
  localparam logic [11:0] REG_TCM_STATUS6 = 12'h244;
  localparam logic [11:0] REG_DM_RESULT1 = 12'h250;
  localparam logic [11:0] REG_DM_RESULT6 = 12'h264;
  localparam logic [11:0] REG_TTI_ALARM = 12'h270;
  localparam logic [11:0] REG_TTI_IRQ_EN = 12'h274;
  localparam logic [11:0] REG_TCM_IRQ_EN = 12'h278;
  localparam logic [11:0] REG_TCM_ALARM1 = 12'h280;
  localparam logic [11:0] REG_TCM_ALARM6 = 12'h294;
  localparam logic [11:0] REG_TCM_CNT_FIRST = 12'h300;
  localparam logic [11:0] REG_CNT_TTI_ECC_CORR = 12'h330;
  localparam logic [11:0] REG_TCM_CNT_LAST = 12'h334;
  localparam logic [11:0] REG_TCM_SPACE_LAST = 12'h33C;
  localparam logic [11:0] REG_CHANNEL_FIRST = 12'h400;
  localparam logic [11:0] REG_KEX_CTRL = 12'h400;
  localparam logic [11:0] REG_KEX_TX_ID = 12'h404;
  localparam logic [11:0] REG_KEX_RX_ID = 12'h408;
  localparam logic [11:0] REG_KEX_CMD = 12'h40C;
  localparam logic [11:0] REG_KEX_SEND = 12'h410;
  localparam logic [11:0] REG_KEX_TX_DATA = 12'h414;
  localparam logic [11:0] REG_KEX_RX_DATA = 12'h418;
  localparam logic [11:0] REG_KEX_STATUS = 12'h41C;
  localparam logic [11:0] REG_KEX_RX_INFO = 12'h420;
  localparam logic [11:0] REG_KEX_RX_SEQ_LO = 12'h424;
  localparam logic [11:0] REG_KEX_RX_SEQ_HI = 12'h428;
  localparam logic [11:0] REG_KEX_TX_SEQ_LO = 12'h42C;
  localparam logic [11:0] REG_KEX_TX_SEQ_HI = 12'h430;
  localparam logic [11:0] REG_KEX_RX_FLOOR_LO = 12'h434;
  localparam logic [11:0] REG_KEX_RX_FLOOR_HI = 12'h438;
  localparam logic [11:0] REG_KEX_SLOTS = 12'h43C;
  localparam logic [11:0] REG_KEX_ALARM = 12'h440;
  localparam logic [11:0] REG_KEX_IRQ_EN = 12'h444;
  localparam logic [11:0] REG_KEX_CNT_FIRST = 12'h480;
  localparam logic [11:0] REG_KEX_CNT_REFUSED = 12'h4BC;
  localparam logic [11:0] REG_CHANNEL_LAST = 12'h4FC;

  // reset values and implemented bits
  localparam logic [31:0] RESET_ID = 32'h4B44_4F54;
  localparam logic [31:0] RESET_VERSION = 32'h0001_0002;
  localparam logic [31:0] RESET_CTRL = 32'h0000_0004;
  localparam logic [31:0] RESET_THR = 32'h0A08_0A08;
  localparam logic [31:0] RESET_MISMATCH_LIMIT = 32'h0000_0003;
  localparam logic [31:0] MASK_CTRL = 32'h0000_017F;
  localparam logic [31:0] MASK_MISMATCH_LIMIT = 32'h0000_000F;
  localparam logic [31:0] MASK_IRQ_EN = 32'h1FFF_FFFF;
  localparam logic [31:0] MASK_TCM_CTRL = 32'h0000_3737;
  localparam logic [31:0] MASK_TTI_CTRL = 32'h0000_3400;
  localparam logic [31:0] MASK_TTI_ADDR = 32'h0000_373F;
  localparam logic [31:0] MASK_TTI_WDATA = 32'h0000_00FF;
  localparam logic [31:0] MASK_TTI_ALARM = 32'h0000_03FF;
  localparam logic [31:0] MASK_TCM_ALARM = 32'h0000_0DFF;
  localparam logic [31:0] MASK_KEX_CTRL = 32'h0000_0003;
  localparam logic [31:0] MASK_KEX_IRQ_EN = 32'h0000_7FFF;

  // STATUS
  localparam logic [31:0] STAT_LANE_ALIGN = 32'h1 << 0;
  localparam logic [31:0] STAT_OOF = 32'h1 << 1;
  localparam logic [31:0] STAT_OOM = 32'h1 << 3;
  localparam logic [31:0] STAT_TX_SLOT_ACTIVE = 32'h1 << 10;
  localparam int STAT_TX_SLOT_READY_SHIFT = 12;
  localparam int STAT_RX_SLOT_READY_SHIFT = 14;
  localparam logic [31:0] STAT_SLOT_READY = 32'hF << 12;
  localparam logic [31:0] STAT_TX_KEY_BUSY = 32'h1 << 18;
  localparam logic [31:0] STAT_RX_KEY_BUSY = 32'h1 << 19;
  localparam logic [31:0] STAT_CMD_BUSY = 32'h1 << 20;
  localparam logic [31:0] STAT_CFG_BUSY = 32'h1 << 21;
  localparam logic [31:0] STAT_DP_READY = 32'h1 << 22;
  localparam logic [31:0] STAT_DATAPATH = 32'h000F_FFFF;
  localparam logic [31:0] STAT_KEY_STAGED = 32'hFF00_0000;

  // with no line input the receiver stays out of lane alignment, frame and multiframe
  localparam logic [31:0] STAT_IDLE = STAT_DP_READY | STAT_OOF | STAT_OOM;

  // ALARM
  localparam logic [31:0] ALM_LANE_ALIGN_LOSS = 32'h1 << 0;
  localparam logic [31:0] ALM_OOF = 32'h1 << 1;
  localparam logic [31:0] ALM_OOM = 32'h1 << 3;
  localparam logic [31:0] ALM_STX_SINGLE = 32'h1 << 24;
  localparam logic [31:0] ALM_STX_DOUBLE = 32'h1 << 25;
  localparam logic [31:0] ALM_TCM = 32'h1 << 28;
  localparam logic [31:0] ALM_IDLE = ALM_LANE_ALIGN_LOSS | ALM_OOF | ALM_OOM;

  // CMD and INJECT
  localparam logic [31:0] COMMAND_SNAPSHOT = 32'h1;
  localparam logic [31:0] COMMAND_SNAPSHOT_CLEAR = 32'h2;
  localparam logic [31:0] COMMAND_KEY_LOAD = 32'h4;
  localparam logic [31:0] COMMAND_ZEROIZE = 32'h8;
  localparam int COMMAND_KEY_DIR = 8;
  localparam int COMMAND_KEY_SLOT = 9;
  localparam logic [31:0] INJ_STX_SINGLE = 32'h1 << 7;
  localparam logic [31:0] INJ_STX_DOUBLE = 32'h1 << 8;
  localparam logic [31:0] INJ_TTI_SINGLE = 32'h1 << 11;
  localparam int INJ_KEX_FIRST = 19;
  localparam int INJ_KEX_LAST = 23;
  localparam logic [31:0] INJ_KEX_ALL = 32'h00F8_0000;
  localparam logic [31:0] COMMAND_TTI_WRITE = 32'h10;
  localparam logic [31:0] COMMAND_TTI_READ = 32'h20;
  localparam logic [31:0] COMMAND_TTI_VALIDATE = 32'h40;
  localparam logic [31:0] COMMAND_TTI_INVALIDATE = 32'h80;
  localparam logic [31:0] COMMAND_DM_START = 32'h400;
  localparam int COMMAND_DM_LEVEL = 12;
  localparam logic [31:0] COMMAND_KEY_CHAN = 32'h800;
  localparam logic [31:0] COMMAND_CHAN_TX_LOAD = COMMAND_KEY_LOAD | COMMAND_KEY_CHAN;
  localparam logic [31:0] COMMAND_CHAN_RX_LOAD = COMMAND_CHAN_TX_LOAD | (1 << COMMAND_KEY_DIR);

  // KEX_STATUS, KEX_CMD, KEX_ALARM
  localparam logic [31:0] KEX_FILL = 32'h1 << 0;
  localparam logic [31:0] KEX_TX_KEY_VALID = 32'h1 << 13;
  localparam logic [31:0] KEX_RX_KEY_VALID = 32'h1 << 14;
  localparam logic [31:0] KEX_TX_KEY_BUSY = 32'h1 << 15;
  localparam logic [31:0] KEX_RX_KEY_BUSY = 32'h1 << 16;
  localparam logic [31:0] KEX_ZEROIZE_BUSY = 32'h1 << 17;
  localparam logic [31:0] KEX_ENGINE_BUSY = 32'h1 << 18;
  localparam logic [31:0] KEX_LINE_READY = 32'h1 << 20;
  localparam logic [31:0] KEX_KEYS = KEX_TX_KEY_VALID | KEX_RX_KEY_VALID | KEX_TX_KEY_BUSY |
      KEX_RX_KEY_BUSY | KEX_ZEROIZE_BUSY | KEX_ENGINE_BUSY;
  localparam logic [31:0] KEX_STATUS_IDLE = KEX_LINE_READY | KEX_FILL;
  localparam logic [31:0] KEX_SLOTS_IDLE = 32'h0000_0001;
  localparam logic [31:0] KEX_RELEASE = 32'h1;
  localparam logic [31:0] KEX_ZEROIZE = 32'h2;
  localparam logic [31:0] KEX_ALARM_REFUSED = 32'h1 << 13;

  // TTI_ADDR and TTI_ALARM fields
  localparam int TTI_ADDR_LAYER = 8;
  localparam int TTI_ADDR_TABLE = 12;
  localparam logic [31:0] TTI_ALARM_ECC_SINGLE = 32'h1 << 8;

  int regs_checks = 0;

  function automatic void regs_check(input bit ok, input string msg);
    regs_checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic string side(input bit is_a);
    return is_a ? "A" : "B";
  endfunction

  function automatic int reg_kind(input logic [11:0] addr);
    if (addr[1:0] != 2'b00) return REG_NONE;
    case (addr)
      REG_ID, REG_VERSION, REG_STATUS, REG_LANE_LOCK: return REG_RO;
      REG_CTRL, REG_LOF_THR, REG_LOM_THR, REG_MISMATCH_LIMIT, REG_TX_AID, REG_RX_AID,
          REG_LOAD_CTR_LO, REG_LOAD_CTR_HI, REG_IRQ_EN:
      return REG_RW;
      REG_CMD, REG_INJECT: return REG_WO;
      REG_ALARM: return REG_W1C;
      default: ;
    endcase
    if (addr >= REG_KEY0 && addr <= REG_KEY7) return REG_WO;
    if (addr >= REG_CNT_FIRST && addr <= REG_CNT_LAST) return REG_BANK;
    if (addr >= REG_PRBS_FIRST && addr <= REG_PRBS_LAST) return REG_BANK;
    if (addr >= REG_TX_CTR0_LO && addr <= REG_BANK_LAST) return REG_BANK;
    if (addr >= REG_TCM_CTRL1 && addr <= REG_TTI_WDATA) return REG_RW;
    if (addr >= REG_TTI_RDATA && addr <= REG_TCM_STATUS6) return REG_RO;
    if (addr >= REG_DM_RESULT1 && addr <= REG_DM_RESULT6) return REG_RO;
    if (addr == REG_TTI_ALARM) return REG_W1C;
    if (addr == REG_TTI_IRQ_EN || addr == REG_TCM_IRQ_EN) return REG_RW;
    if (addr >= REG_TCM_ALARM1 && addr <= REG_TCM_ALARM6) return REG_W1C;
    if (addr >= REG_TCM_CNT_FIRST && addr <= REG_TCM_CNT_LAST) return REG_BANK;

    // The channel counters read at any time, so they are plain RO words here
    case (addr)
      REG_KEX_CTRL, REG_KEX_TX_ID, REG_KEX_RX_ID, REG_KEX_IRQ_EN: return REG_RW;
      REG_KEX_CMD, REG_KEX_SEND, REG_KEX_TX_DATA: return REG_WO;
      REG_KEX_ALARM: return REG_W1C;
      default: ;
    endcase
    if (addr >= REG_KEX_RX_DATA && addr <= REG_KEX_SLOTS) return REG_RO;
    if (addr >= REG_KEX_CNT_FIRST && addr <= REG_KEX_CNT_REFUSED) return REG_RO;
    return REG_NONE;
  endfunction

  function automatic logic [31:0] rw_reset(input logic [11:0] addr);
    case (addr)
      REG_CTRL: return RESET_CTRL;
      REG_LOF_THR, REG_LOM_THR: return RESET_THR;
      REG_MISMATCH_LIMIT: return RESET_MISMATCH_LIMIT;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] rw_mask(input logic [11:0] addr);
    case (addr)
      REG_CTRL: return MASK_CTRL;
      REG_MISMATCH_LIMIT: return MASK_MISMATCH_LIMIT;
      REG_IRQ_EN: return MASK_IRQ_EN;
      REG_SM_TTI_CTRL, REG_PM_TTI_CTRL: return MASK_TTI_CTRL;
      REG_TTI_ADDR: return MASK_TTI_ADDR;
      REG_TTI_WDATA: return MASK_TTI_WDATA;
      REG_TTI_IRQ_EN: return MASK_TTI_ALARM;
      REG_TCM_IRQ_EN: return MASK_TCM_ALARM;
      REG_KEX_CTRL: return MASK_KEX_CTRL;
      REG_KEX_IRQ_EN: return MASK_KEX_IRQ_EN;
      default: ;
    endcase
    if (addr >= REG_TCM_CTRL1 && addr <= REG_TCM_CTRL6) return MASK_TCM_CTRL;
    return 32'hFFFF_FFFF;
  endfunction

  function automatic bit is_config(input logic [11:0] addr);
    return (addr >= REG_CTRL && addr <= REG_RX_AID) ||
        (addr >= REG_TCM_CTRL1 && addr <= REG_PM_TTI_CTRL);
  endfunction

  function automatic bit is_tcm_ctrl(input logic [11:0] addr);
    return addr >= REG_TCM_CTRL1 && addr <= REG_TCM_CTRL6;
  endfunction

  localparam logic [11:0] RW_REGS[9] = '{
      REG_CTRL,
      REG_LOF_THR,
      REG_LOM_THR,
      REG_MISMATCH_LIMIT,
      REG_TX_AID,
      REG_RX_AID,
      REG_LOAD_CTR_LO,
      REG_LOAD_CTR_HI,
      REG_IRQ_EN
  };

  // the RW registers of the TCM and trail trace space, all with reset value zero
  localparam logic [11:0] TCM_RW_REGS[12] = '{
      12'h200,
      12'h204,
      12'h208,
      12'h20C,
      12'h210,
      12'h214,
      REG_SM_TTI_CTRL,
      REG_PM_TTI_CTRL,
      REG_TTI_ADDR,
      REG_TTI_WDATA,
      REG_TTI_IRQ_EN,
      REG_TCM_IRQ_EN
  };

  // the RW registers of the channel, all with reset value zero
  localparam logic [11:0] KEX_RW_REGS[4] = '{
      REG_KEX_CTRL, REG_KEX_TX_ID, REG_KEX_RX_ID, REG_KEX_IRQ_EN
  };

  // a read refused with no message or traffic: nothing mapped, write-only, or the empty data port
  function automatic bit read_refused_idle(input logic [11:0] addr);
    int kind = reg_kind(addr);
    return kind == REG_NONE || kind == REG_WO || addr == REG_KEX_RX_DATA;
  endfunction

  // RX_MODE 1 and 2 start a monitor or sink on a line with no input, whose level alarms the later
  // checks of ALARM would see, so a pattern for TCM_CTRLk keeps bits 2:1 equal.
  function automatic logic [31:0] tcm_safe(input logic [11:0] addr, input logic [31:0] value);
    if (is_tcm_ctrl(addr)) value[2] = value[1];
    return value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // APB driven straight from here, for strobes, protection and exact edges

  task automatic bus_set(input bit is_a, input bit sel, input bit enable, input bit write,
                         input logic [11:0] addr, input logic [31:0] wdata, input logic [3:0] strb,
                         input logic [2:0] prot);
    if (is_a) begin
      tb_otne.u_apb_a.psel <= sel;
      tb_otne.u_apb_a.penable <= enable;
      tb_otne.u_apb_a.pwrite <= write;
      tb_otne.u_apb_a.paddr <= addr;
      tb_otne.u_apb_a.pwdata <= wdata;
      tb_otne.u_apb_a.pstrb <= strb;
      tb_otne.u_apb_a.pprot <= prot;
    end else begin
      tb_otne.u_apb_b.psel <= sel;
      tb_otne.u_apb_b.penable <= enable;
      tb_otne.u_apb_b.pwrite <= write;
      tb_otne.u_apb_b.paddr <= addr;
      tb_otne.u_apb_b.pwdata <= wdata;
      tb_otne.u_apb_b.pstrb <= strb;
      tb_otne.u_apb_b.pprot <= prot;
    end
  endtask

  // The setup phase is sampled on the next pclk edge and the transfer completes on the edge after,
  // so calls made right after an edge run back to back. The response is sampled on the falling
  // edge ahead of the completing edge, where the slave must already drive it.
  task automatic apb_raw(input bit is_a, input bit write, input logic [11:0] addr,
                         input logic [31:0] wdata, input logic [3:0] strb, input logic [2:0] prot,
                         output logic [31:0] rdata, output bit err);
    logic ready;
    logic slverr;
    bus_set(is_a, 1'b1, 1'b0, write, addr, wdata, strb, prot);
    @(posedge tb_otne.pclk);
    bus_set(is_a, 1'b1, 1'b1, write, addr, wdata, strb, prot);
    for (int wait_states = 0; wait_states < 8; wait_states++) begin
      @(negedge tb_otne.pclk);
      ready = is_a ? tb_otne.a_pready : tb_otne.b_pready;
      rdata = is_a ? tb_otne.a_prdata : tb_otne.b_prdata;
      slverr = is_a ? tb_otne.a_pslverr : tb_otne.b_pslverr;
      @(posedge tb_otne.pclk);
      if (ready === 1'b1) break;
      if (wait_states == 0)
        fail($sformatf("%s: %s of %03h has a wait state, pready must stay high", side(is_a),
                       write ? "write" : "read", addr));
      if (wait_states == 7) slverr = 1'b1;
    end
    bus_set(is_a, 1'b0, 1'b0, 1'b0, 12'h0, 32'h0, 4'h0, 3'h0);
    regs_check(!$isunknown({rdata, slverr}), $sformatf(
               "%s: %s of %03h answers prdata %h pslverr %b", side(is_a), write ? "write" : "read",
               addr, rdata, slverr));
    err = slverr === 1'b1;
  endtask

  // one full-word transfer after an idle cycle
  task automatic reg_access(input bit is_a, input bit write, input logic [11:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output bit err);
    @(posedge tb_otne.pclk);
    apb_raw(is_a, write, addr, wdata, write ? 4'hF : 4'h0, 3'b000, rdata, err);
  endtask

  task automatic reg_read(input bit is_a, input logic [11:0] addr, output logic [31:0] value);
    bit err;
    reg_access(is_a, 0, addr, 32'h0, value, err);
    regs_check(!err, $sformatf("%s: read of %03h refused", side(is_a), addr));
  endtask

  task automatic reg_write(input bit is_a, input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] unused;
    bit err;
    reg_access(is_a, 1, addr, value, unused, err);
    regs_check(!err, $sformatf("%s: write of %08h to %03h refused", side(is_a), value, addr));
  endtask

  task automatic expect_read(input bit is_a, input logic [11:0] addr, input logic [31:0] want,
                             input string what);
    logic [31:0] value;
    reg_read(is_a, addr, value);
    regs_check(value == want, $sformatf(
               "%s: %03h reads %08h %s, expected %08h", side(is_a), addr, value, what, want));
  endtask

  // a refused read answers pslverr and zero
  task automatic expect_read_refused(input bit is_a, input logic [11:0] addr, input string what);
    logic [31:0] value;
    bit err;
    reg_access(is_a, 0, addr, 32'h0, value, err);
    regs_check(err && value == 0, $sformatf(
               "%s: read of %03h %s gives %08h pslverr %0d, expected zero with pslverr",
               side(is_a), addr, what, value, err));
  endtask

  task automatic expect_write_refused(input bit is_a, input logic [11:0] addr,
                                      input logic [31:0] value, input logic [3:0] strb,
                                      input string what);
    logic [31:0] unused;
    bit err;
    @(posedge tb_otne.pclk);
    apb_raw(is_a, 1, addr, value, strb, 3'b000, unused, err);
    regs_check(err, $sformatf("%s: write of %08h to %03h with pstrb %b %s was taken", side(is_a),
                              value, addr, strb, what));
  endtask

  task automatic get_status(input bit is_a, output logic [31:0] status);
    reg_read(is_a, REG_STATUS, status);
  endtask

  // poll STATUS until the masked bits match, and fail after a number of reads
  task automatic await_status(input bit is_a, input logic [31:0] mask, input logic [31:0] want,
                              input int reads, input string what, output logic [31:0] status);
    for (int i = 0; i < reads; i++) begin
      get_status(is_a, status);
      if ((status & mask) == want) return;
    end
    regs_check(0, $sformatf("%s: STATUS %08h after %0d reads, waiting for %s", side(is_a), status,
                            reads, what));
  endtask

  task automatic await_idle(input bit is_a, input string what);
    logic [31:0] status;
    await_status(is_a, STAT_DP_READY | STAT_CMD_BUSY | STAT_CFG_BUSY | STAT_TX_KEY_BUSY |
                 STAT_RX_KEY_BUSY, STAT_DP_READY, 200, what, status);
  endtask

  // The ready bits follow the busy bits by a frame or two, because the hash key is made after the
  // key expansion, so a load is complete only once its slot reads ready.
  task automatic await_slots(input bit is_a, input logic [3:0] ready, input string what);
    logic [31:0] status;
    await_status(is_a, STAT_DP_READY | STAT_CMD_BUSY | STAT_TX_KEY_BUSY | STAT_RX_KEY_BUSY |
                 STAT_SLOT_READY, STAT_DP_READY | (32'(ready) << STAT_TX_SLOT_READY_SHIFT), 400,
                 what, status);
  endtask

  task automatic command(input bit is_a, input logic [31:0] value, input string what);
    reg_write(is_a, REG_CMD, value);
    await_idle(is_a, what);
  endtask

  task automatic stage_key(input bit is_a, input longint unsigned load_value);
    for (int k = 0; k < 8; k++) reg_write(is_a, REG_KEY0 + 4 * k, $urandom());
    reg_write(is_a, REG_LOAD_CTR_LO, load_value[31:0]);
    reg_write(is_a, REG_LOAD_CTR_HI, load_value[63:32]);
  endtask

  task automatic expect_staging(input bit is_a, input logic [7:0] staged,
                                input longint unsigned load_value, input string what);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    get_status(is_a, status);
    reg_read(is_a, REG_LOAD_CTR_LO, low);
    reg_read(is_a, REG_LOAD_CTR_HI, high);
    regs_check(status[31:24] == staged && {high, low} == load_value, $sformatf(
               "%s: KEY_STAGED %02h and LOAD_CTR %016h %s, expected %02h and %016h", side(is_a),
               status[31:24], {high, low}, what, staged, load_value));
  endtask

  // every word of the snapshot bank
  task automatic expect_bank(input bit is_a, input longint unsigned tx_ctr[2],
                             input longint unsigned rx_floor[2], input string what);
    logic [31:0] value;
    logic [31:0] want;
    for (logic [11:0] a = REG_CNT_FIRST; a <= REG_BANK_LAST; a += 4) begin
      if (reg_kind(a) != REG_BANK) continue;
      want = 0;
      if (a >= REG_TX_CTR0_LO) begin
        int index = (a - REG_TX_CTR0_LO) / 8;
        longint unsigned full = index < 2 ? tx_ctr[index] : rx_floor[index-2];
        want = a[2] ? full[63:32] : full[31:0];
      end
      reg_read(is_a, a, value);
      regs_check(value == want, $sformatf("%s: bank word %03h reads %08h %s, expected %08h",
                                          side(is_a), a, value, what, want));
    end
  endtask

  function automatic longint unsigned random_value();
    return {32'($urandom()), 32'($urandom())};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // clk stopped and stepped

  // We stop clk to hold a handshake to the datapath open for as long as a check needs, because
  // otherwise the window is a few pclk cycles and the access under test would race the acknowledge.
  task automatic stop_clk();
    @(negedge tb_otne.clk);
    tb_otne.clk_hold = 1'b1;
  endtask

  task automatic start_clk();
    tb_otne.clk_hold = 1'b0;
  endtask

  // run clk for a few cycles, then let the synchronizers settle on the stopped datapath
  task automatic step_clk(input int cycles);
    tb_otne.clk_hold = 1'b0;
    repeat (cycles) @(negedge tb_otne.clk);
    tb_otne.clk_hold = 1'b1;
    repeat (4) @(posedge tb_otne.pclk);
  endtask

  task automatic step_until(input bit is_a, input logic [31:0] mask, input logic [31:0] want,
                            input string what, output logic [31:0] status);
    for (int i = 0; i < 400; i++) begin
      step_clk(1);
      get_status(is_a, status);
      if ((status & mask) == want) begin
        $display("%s: STATUS %08h after %0d clk cycles run one at a time, %s", side(is_a), status,
                 i + 1, what);
        return;
      end
    end
    regs_check(0, $sformatf("%s: STATUS never showed %s while clk was stepped (last %08h)",
                            side(is_a), what, status));
  endtask

  // ---------------------------------------------------------------------------------------------
  // resets with transfers on exact edges

  // A reset of one instance is released 1 ns after pclk edge 0, and the transfers of the list run
  // back to back from the one that completes on edge first_edge.
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
  } probe_t;

  task automatic release_with_probes(input bit is_a, input bit management, input int first_edge,
                                     input probe_t probes[$], output logic [31:0] rdata[$],
                                     output bit err[$]);
    rdata = {};
    err = {};
    @(posedge tb_otne.pclk);
    fork
      begin
        @(posedge tb_otne.pclk);
        #1000;
        if (management && is_a) tb_otne.a_management_reset = 1'b0;
        if (management && !is_a) tb_otne.b_management_reset = 1'b0;
        if (!management && is_a) tb_otne.a_datapath_reset = 1'b0;
        if (!management && !is_a) tb_otne.b_datapath_reset = 1'b0;
      end
      begin
        logic [31:0] value;
        bit refused;
        repeat (first_edge - 1) @(posedge tb_otne.pclk);
        foreach (probes[i]) begin
          apb_raw(is_a, probes[i].write, probes[i].addr, probes[i].wdata,
                  probes[i].write ? 4'hF : 4'h0, 3'b000, value, refused);
          rdata.push_back(value);
          err.push_back(refused);
        end
      end
    join
  endtask

  task automatic assert_reset(input bit is_a, input bit management);
    @(posedge tb_otne.pclk);
    if (management && is_a) tb_otne.a_management_reset = 1'b1;
    if (management && !is_a) tb_otne.b_management_reset = 1'b1;
    if (!management && is_a) tb_otne.a_datapath_reset = 1'b1;
    if (!management && !is_a) tb_otne.b_datapath_reset = 1'b1;
    repeat (6) @(posedge tb_otne.pclk);
  endtask

  function automatic probe_t probe(input bit write, input logic [11:0] addr,
                                   input logic [31:0] wdata);
    probe_t p;
    p.write = write;
    p.addr  = addr;
    p.wdata = wdata;
    return p;
  endfunction

  function automatic void expect_probe(input string reset_name, input int edge_number,
                                       input probe_t p, input logic [31:0] value, input bit err,
                                       input bit want_err, input logic [31:0] mask,
                                       input logic [31:0] want);
    regs_check(err == want_err && (value & mask) == want, $sformatf(
               "%s of %03h completing on pclk edge %0d after the %s release: prdata %08h pslverr %0d, expected %08h under mask %08h and pslverr %0d",
               p.write ? "write" : "read", p.addr, edge_number, reset_name, value, err, want, mask,
               want_err));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // the checks

  // every register at its value after reset, with the receiver idle
  task automatic check_reset_values(input bit is_a, input string what);
    expect_read(is_a, REG_ID, RESET_ID, what);
    expect_read(is_a, REG_VERSION, RESET_VERSION, what);
    foreach (RW_REGS[i]) expect_read(is_a, RW_REGS[i], rw_reset(RW_REGS[i]), what);
    expect_read(is_a, REG_STATUS, STAT_IDLE, what);
    expect_read(is_a, REG_LANE_LOCK, 32'h0, what);
    expect_read(is_a, REG_ALARM, ALM_IDLE, what);
    regs_check((is_a ? tb_otne.a_irq : tb_otne.b_irq) === 1'b0, $sformatf(
               "%s: irq high %s", side(is_a), what));
    expect_read_refused(is_a, REG_CMD, what);
    expect_read_refused(is_a, REG_INJECT, what);
    for (int k = 0; k < 8; k++) expect_read_refused(is_a, REG_KEY0 + 4 * k, what);
    expect_bank(is_a, '{0, 0}, '{0, 0}, what);
    expect_tcm_space_zero(is_a, 1, what);
    expect_channel_reset(is_a, what);
  endtask

  // Every mapped register of the TCM and trail trace space at zero, its reset value with the
  // tables not valid and every level transparent. The bank words only where asked, because they
  // hold the last snapshot.
  task automatic expect_tcm_space_zero(input bit is_a, input bit with_bank, input string what);
    for (logic [11:0] a = REG_TCM_CTRL1; a <= REG_TCM_SPACE_LAST; a += 4) begin
      int kind = reg_kind(a);
      if (kind == REG_NONE || (kind == REG_BANK && !with_bank)) continue;
      expect_read(is_a, a, 32'h0, what);
    end
  endtask

  // Both instances leave reset together, rst_n first. Transfers complete while presetn is asserted,
  // then on A on edges 1, 3, 5 and 7 after the release of presetn and on B on edges 2, 4 and 6.
  task automatic power_on();
    logic [31:0] value_a;
    logic [31:0] value_b;
    bit err_a;
    bit err_b;
    probe_t probes_a[$];
    probe_t probes_b[$];
    logic [31:0] rdata_a[$];
    logic [31:0] rdata_b[$];
    bit refused_a[$];
    bit refused_b[$];

    repeat (4) @(posedge tb_otne.pclk);
    fork
      reg_access(1, 1, REG_CTRL, 32'h17F, value_a, err_a);
      reg_access(0, 0, REG_ID, 32'h0, value_b, err_b);
    join
    regs_check(err_a && err_b && value_b == 0, $sformatf(
               "transfers during presetn: write pslverr %0d, read %08h pslverr %0d", err_a,
               value_b, err_b));
    repeat (4) @(posedge tb_otne.pclk);
    @(posedge tb_otne.clk);
    tb_otne.rst_n <= 1'b1;
    repeat (2) @(posedge tb_otne.pclk);

    // the common presetn is released like the per-instance ones
    tb_otne.a_management_reset = 1'b1;
    tb_otne.b_management_reset = 1'b1;
    @(posedge tb_otne.pclk);
    tb_otne.presetn = 1'b1;
    probes_a = {
        probe(0, REG_ID, 0),
        probe(0, REG_STATUS, 0),
        probe(0, REG_CNT_FIRST, 0),
        probe(0, REG_CTRL, 0)
    };
    probes_b = {probe(0, REG_ID, 0), probe(1, REG_CMD, COMMAND_SNAPSHOT), probe(0, REG_CNT_LAST, 0)};
    fork
      release_with_probes(1, 1, 1, probes_a, rdata_a, refused_a);
      release_with_probes(0, 1, 2, probes_b, rdata_b, refused_b);
    join
    expect_probe("power-on", 1, probes_a[0], rdata_a[0], refused_a[0], 1, '1, 0);
    expect_probe("power-on", 3, probes_a[1], rdata_a[1], refused_a[1], 0, ~STAT_CFG_BUSY,
                 STAT_CMD_BUSY);
    expect_probe("power-on", 5, probes_a[2], rdata_a[2], refused_a[2], 0, '1, 0);
    expect_probe("power-on", 7, probes_a[3], rdata_a[3], refused_a[3], 0, '1, RESET_CTRL);
    expect_probe("power-on", 2, probes_b[0], rdata_b[0], refused_b[0], 1, '1, 0);
    expect_probe("power-on", 4, probes_b[1], rdata_b[1], refused_b[1], 1, 0, 0);
    expect_probe("power-on", 6, probes_b[2], rdata_b[2], refused_b[2], 0, '1, 0);

    fork
      await_idle(1, "the end of the power-on handoff");
      await_idle(0, "the end of the power-on handoff");
    join
    fork
      check_reset_values(1, "after power-on");
      check_reset_values(0, "after power-on");
    join
  endtask

  // every word address of the 12-bit space, read, and written where nothing is mapped, back to back
  task automatic address_scan(input bit is_a);
    logic [31:0] value;
    bit err;
    int kind;
    int unmapped = 0;
    int channel_unmapped = 0;
    @(posedge tb_otne.pclk);
    for (int a = 0; a < 4096; a += 4) begin
      kind = reg_kind(a);
      apb_raw(is_a, 0, a, 32'h0, 4'h0, 3'b000, value, err);
      if (read_refused_idle(a))
        regs_check(err && value == 0, $sformatf(
                   "%s: read of %s address %03h gives %08h pslverr %0d", side(is_a),
                   kind == REG_NONE ? "unmapped" : kind == REG_WO ? "write-only" : "empty data port",
                   a, value, err));
      else regs_check(!err, $sformatf("%s: read of %03h refused", side(is_a), a));
    end
    for (int a = 0; a < 4096; a += 4) begin
      if (reg_kind(a) != REG_NONE) continue;
      unmapped++;
      if (a >= REG_CHANNEL_FIRST && a <= REG_CHANNEL_LAST) channel_unmapped++;
      apb_raw(is_a, 1, a, 32'hFFFF_FFFF, 4'hF, 3'b000, value, err);
      regs_check(err, $sformatf("%s: write to unmapped address %03h taken", side(is_a), a));
    end
    $display("%s: %0d unmapped word addresses refused on read and write, %0d of them in the channel window",
             side(is_a), unmapped, channel_unmapped);

    // nothing moved
    foreach (RW_REGS[i])
    expect_read(is_a, RW_REGS[i], rw_reset(RW_REGS[i]), "after writes to every unmapped address");
    expect_read(is_a, REG_STATUS, STAT_IDLE, "after writes to every unmapped address");
    expect_read(is_a, REG_ALARM, ALM_IDLE, "after writes to every unmapped address");
    expect_channel_reset(is_a, "after writes to every unmapped address");
  endtask

  // One or two configuration writes back to back, then STATUS back to back until CFG_BUSY clears.
  // The second write lands while the first handoff is in flight.
  task automatic handoff_reads(input bit is_a, input bit twice, output int reads);
    logic [31:0] unused;
    logic [31:0] status;
    bit err;
    reads = 0;
    @(posedge tb_otne.pclk);
    apb_raw(is_a, 1, REG_TX_AID, $urandom(), 4'hF, 3'b000, unused, err);
    if (twice) apb_raw(is_a, 1, REG_RX_AID, $urandom(), 4'hF, 3'b000, unused, err);
    for (int i = 0; i < 100; i++) begin
      apb_raw(is_a, 0, REG_STATUS, 32'h0, 4'h0, 3'b000, status, err);
      if (!status[21]) break;
      reads++;
    end
  endtask

  // RW registers keep what is written, reserved bits read zero, partial strobes change nothing
  task automatic read_write(input bit is_a);
    int single_reads;
    int double_reads;
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] unused;
    logic [31:0] patterns[4];
    bit err;
    foreach (RW_REGS[i]) begin
      logic [11:0] a = RW_REGS[i];
      patterns = '{32'hFFFF_FFFF, 32'h0, $urandom(), 32'h0};
      patterns[3] = ~patterns[2];
      foreach (patterns[p]) begin
        await_idle(is_a, "the previous handoff");
        @(posedge tb_otne.pclk);
        apb_raw(is_a, 1, a, patterns[p], 4'hF, 3'b000, unused, err);
        apb_raw(is_a, 0, REG_STATUS, 32'h0, 4'h0, 3'b000, status, err);
        regs_check(status[21] == is_config(a), $sformatf(
                   "%s: STATUS %08h right after a write to %03h, CFG_BUSY should be %0d",
                   side(is_a), status, a, is_config(a)));
        expect_read(is_a, a, patterns[p] & rw_mask(a), $sformatf("after writing %08h", patterns[p]
                    ));
      end

      // partial strobes
      reg_write(is_a, a, patterns[2]);
      for (int strb = 0; strb < 15; strb++)
      expect_write_refused(is_a, a, patterns[3], strb, "(partial strobe)");
      expect_read(is_a, a, patterns[2] & rw_mask(a), "after writes with partial strobes");

      // pprot is ignored
      @(posedge tb_otne.pclk);
      apb_raw(is_a, 1, a, patterns[3], 4'hF, 3'($urandom_range(1, 7)), unused, err);
      regs_check(!err, $sformatf("%s: write to %03h with pprot set refused", side(is_a), a));
      @(posedge tb_otne.pclk);
      apb_raw(is_a, 0, a, 32'h0, 4'h0, 3'($urandom_range(1, 7)), value, err);
      regs_check(!err && value == (patterns[3] & rw_mask(a)), $sformatf(
                 "%s: read of %03h with pprot set gives %08h pslverr %0d", side(is_a), a, value,
                 err));
      reg_write(is_a, a, rw_reset(a));
    end
    await_idle(is_a, "the last handoff");

    // a write during a handoff causes one more, so CFG_BUSY lasts longer than for one write
    handoff_reads(is_a, 0, single_reads);
    handoff_reads(is_a, 1, double_reads);
    $display("%s: CFG_BUSY seen on %0d back-to-back STATUS reads after one write, %0d after two",
             side(is_a), single_reads, double_reads);
    regs_check(single_reads > 0 && double_reads > single_reads, $sformatf(
               "%s: CFG_BUSY on %0d reads after one configuration write and %0d after two",
               side(is_a), single_reads, double_reads));
    foreach (RW_REGS[i]) reg_write(is_a, RW_REGS[i], rw_reset(RW_REGS[i]));
    await_idle(is_a, "the handoff of the reset values");

    // read-only registers keep their value and refuse writes
    foreach (RW_REGS[i]) expect_read(is_a, RW_REGS[i], rw_reset(RW_REGS[i]), "after the RW pass");
    for (int a = 0; a < 12'h200; a += 4) begin
      int kind = reg_kind(a);
      if (kind != REG_RO && kind != REG_BANK) continue;
      expect_write_refused(is_a, a, 32'hFFFF_FFFF, 4'hF, "(read-only)");
      expect_write_refused(is_a, a, 32'h0, 4'hF, "(read-only)");
    end
    expect_read(is_a, REG_ID, RESET_ID, "after writes");
    expect_read(is_a, REG_VERSION, RESET_VERSION, "after writes");
    expect_read(is_a, REG_STATUS, STAT_IDLE, "after writes");
    expect_read(is_a, REG_LANE_LOCK, 32'h0, "after writes");
    expect_bank(is_a, '{0, 0}, '{0, 0}, "after writes");
  endtask

  // The TCM and trail trace registers as read_write treats the others: RW bits kept, reserved bits
  // zero, CFG_BUSY for the configuration set only, partial strobes refused, pprot ignored. Then
  // writes refused by the read-only and bank registers, and the W1C alarms left at zero.
  task automatic tcm_space_read_write(input bit is_a);
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] unused;
    logic [31:0] patterns[4];
    bit err;
    foreach (TCM_RW_REGS[i]) begin
      logic [11:0] a = TCM_RW_REGS[i];
      patterns = '{32'hFFFF_FFFF, 32'h0, $urandom(), 32'h0};
      patterns[3] = ~patterns[2];
      foreach (patterns[p]) patterns[p] = tcm_safe(a, patterns[p]);
      foreach (patterns[p]) begin
        await_idle(is_a, "the previous handoff");
        @(posedge tb_otne.pclk);
        apb_raw(is_a, 1, a, patterns[p], 4'hF, 3'b000, unused, err);
        regs_check(!err, $sformatf("%s: write of %08h to %03h refused", side(is_a), patterns[p], a
                                   ));
        apb_raw(is_a, 0, REG_STATUS, 32'h0, 4'h0, 3'b000, status, err);
        regs_check(status[21] == is_config(a), $sformatf(
                   "%s: STATUS %08h right after a write to %03h, CFG_BUSY should be %0d",
                   side(is_a), status, a, is_config(a)));
        expect_read(is_a, a, patterns[p] & rw_mask(a), $sformatf("after writing %08h", patterns[p]
                    ));
      end

      // partial strobes
      reg_write(is_a, a, patterns[2]);
      for (int strb = 0; strb < 15; strb++)
      expect_write_refused(is_a, a, patterns[3], strb, "(partial strobe)");
      expect_read(is_a, a, patterns[2] & rw_mask(a), "after writes with partial strobes");

      // pprot is ignored
      @(posedge tb_otne.pclk);
      apb_raw(is_a, 1, a, patterns[3], 4'hF, 3'($urandom_range(1, 7)), unused, err);
      regs_check(!err, $sformatf("%s: write to %03h with pprot set refused", side(is_a), a));
      @(posedge tb_otne.pclk);
      apb_raw(is_a, 0, a, 32'h0, 4'h0, 3'($urandom_range(1, 7)), value, err);
      regs_check(!err && value == (patterns[3] & rw_mask(a)), $sformatf(
                 "%s: read of %03h with pprot set gives %08h pslverr %0d", side(is_a), a, value,
                 err));
      reg_write(is_a, a, 32'h0);
    end
    await_idle(is_a, "the handoff of the TCM and trail trace reset values");

    // read-only and bank words refuse writes, W1C alarms with nothing set stay zero
    for (logic [11:0] a = REG_TCM_CTRL1; a <= REG_TCM_SPACE_LAST; a += 4) begin
      int kind = reg_kind(a);
      if (kind == REG_RO || kind == REG_BANK) begin
        expect_write_refused(is_a, a, 32'hFFFF_FFFF, 4'hF, "(read-only)");
        expect_write_refused(is_a, a, 32'h0, 4'hF, "(read-only)");
      end else if (kind == REG_W1C) begin
        reg_write(is_a, a, 32'hFFFF_FFFF);
        for (int strb = 0; strb < 15; strb++)
        expect_write_refused(is_a, a, 32'hFFFF_FFFF, strb, "(partial strobe)");
      end
    end
    expect_tcm_space_zero(is_a, 1, "after the TCM and trail trace register pass");
  endtask

  // A trail trace command whose TTI_ADDR names no entry
  task automatic expect_tti_refused(input bit is_a, input logic [31:0] address,
                                    input logic [31:0] cmd, input string what);
    logic [31:0] status;
    reg_write(is_a, REG_TTI_ADDR, address);
    expect_write_refused(is_a, REG_CMD, cmd, 4'hF, what);
    get_status(is_a, status);
    regs_check(!status[20], $sformatf("%s: CMD_BUSY set after the refused command %08h at %08h",
                                      side(is_a), cmd, address));
  endtask

  // The refusals of the window and of DM_START, then the sticky ECC bit of TTI_ALARM set by an
  // injected single error, kept by writes of zero and partial strobes, and cleared by writing 1.
  // TCM6 (layer 7) is never sourced here, so its transmit table is free for the window.
  task automatic tcm_space_commands(input bit is_a);
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] unused;
    logic [31:0] tti_commands[4] = '{
        COMMAND_TTI_WRITE, COMMAND_TTI_READ, COMMAND_TTI_VALIDATE, COMMAND_TTI_INVALIDATE
    };
    bit err;
    int corrected;

    // entries that do not exist, and writes to the accepted table
    foreach (tti_commands[c]) begin
      expect_tti_refused(is_a, (3 << TTI_ADDR_TABLE) | ($urandom_range(7) << TTI_ADDR_LAYER) |
                         $urandom_range(63), tti_commands[c], "(table 3)");
      expect_tti_refused(is_a, (0 << TTI_ADDR_TABLE) | (1 << TTI_ADDR_LAYER) | $urandom_range(63),
                         tti_commands[c], "(PM transmit)");
      expect_tti_refused(is_a, (1 << TTI_ADDR_TABLE) | ($urandom_range(7) << TTI_ADDR_LAYER) | 32,
                         tti_commands[c], "(expected byte 32)");
      expect_tti_refused(is_a, (1 << TTI_ADDR_TABLE) | ($urandom_range(7) << TTI_ADDR_LAYER) |
                         $urandom_range(33, 63), tti_commands[c], "(expected byte above 32)");
      if (tti_commands[c] != COMMAND_TTI_READ)
        expect_tti_refused(is_a, (2 << TTI_ADDR_TABLE) | ($urandom_range(7) << TTI_ADDR_LAYER) |
                           $urandom_range(63), tti_commands[c], "(accepted table)");
    end
    expect_read(is_a, REG_TTI_STATUS, 32'h0, "after the refused trail trace commands");
    expect_read(is_a, REG_TTI_RDATA, 32'h0, "after the refused trail trace commands");

    // the edge entries are taken: a read of the accepted table, expected byte 31, and TCM6's
    // transmit layer validated and invalidated
    reg_write(is_a, REG_TTI_ADDR, (2 << TTI_ADDR_TABLE) | (7 << TTI_ADDR_LAYER) | 63);
    command(is_a, COMMAND_TTI_READ, "a read of the accepted table");
    expect_read(is_a, REG_TTI_RDATA, 32'h0, "from an accepted trace not valid");
    reg_write(is_a, REG_TTI_ADDR, (1 << TTI_ADDR_TABLE) | (7 << TTI_ADDR_LAYER) | 31);
    command(is_a, COMMAND_TTI_READ, "a read of expected byte 31");
    reg_read(is_a, REG_TTI_RDATA, value);
    regs_check((value & ~32'hFF) == 0, $sformatf("%s: TTI_RDATA %08h from an expected table not valid",
                                                 side(is_a), value));
    reg_write(is_a, REG_TTI_ADDR, (0 << TTI_ADDR_TABLE) | (7 << TTI_ADDR_LAYER));
    command(is_a, COMMAND_TTI_VALIDATE, "a validation of TCM6's transmit table");
    for (int i = 0; i < 10 && value != 32'h80; i++) reg_read(is_a, REG_TTI_STATUS, value);
    regs_check(value == 32'h80, $sformatf("%s: TTI_STATUS %08h after TCM6's transmit table was validated",
                                          side(is_a), value));
    command(is_a, COMMAND_TTI_INVALIDATE, "an invalidation of TCM6's transmit table");
    for (int i = 0; i < 10 && value != 0; i++) reg_read(is_a, REG_TTI_STATUS, value);
    regs_check(value == 0, $sformatf("%s: TTI_STATUS %08h after the invalidation", side(is_a),
                                     value));

    // DM_START on levels 0 and 7, on a level in pass mode, and while CFG_BUSY is set
    expect_write_refused(is_a, REG_CMD, COMMAND_DM_START, 4'hF, "(DM_LEVEL 0)");
    expect_write_refused(is_a, REG_CMD, COMMAND_DM_START | (7 << COMMAND_DM_LEVEL), 4'hF,
                         "(DM_LEVEL 7)");
    for (int level = 1; level <= 6; level++)
    expect_write_refused(is_a, REG_CMD, COMMAND_DM_START | (level << COMMAND_DM_LEVEL), 4'hF,
                         "(DM_MODE pass)");
    @(posedge tb_otne.pclk);
    apb_raw(is_a, 1, REG_TCM_CTRL1, 32'h20, 4'hF, 3'b000, unused, err);
    apb_raw(is_a, 1, REG_CMD, COMMAND_DM_START | (1 << COMMAND_DM_LEVEL), 4'hF, 3'b000, unused,
            err);
    regs_check(err, $sformatf("%s: DM_START on TCM1 taken while CFG_BUSY was set", side(is_a)));
    reg_write(is_a, REG_TCM_CTRL1, 32'h0);
    await_idle(is_a, "TCM1 back in pass mode");
    expect_read(is_a, REG_TCM_STATUS1, 32'h0, "after the refused delay measurement starts");

    // a single error in TCM6's transmit word 0, found by a read
    command(is_a, COMMAND_SNAPSHOT, "a snapshot before the trail trace injection");
    reg_read(is_a, REG_CNT_TTI_ECC_CORR, value);
    corrected = value;
    reg_write(is_a, REG_INJECT, INJ_TTI_SINGLE);
    await_idle(is_a, "the trail trace injection");
    reg_write(is_a, REG_TTI_ADDR, (0 << TTI_ADDR_TABLE) | (7 << TTI_ADDR_LAYER) | 1);
    reg_write(is_a, REG_TTI_WDATA, 32'h5A);
    command(is_a, COMMAND_TTI_WRITE, "the write that stores the error");
    command(is_a, COMMAND_TTI_READ, "a read of the word with the error");
    expect_read(is_a, REG_TTI_RDATA, 32'h5A, "from a word with a single error");
    for (int i = 0; i < 20 && value != TTI_ALARM_ECC_SINGLE; i++)
      reg_read(is_a, REG_TTI_ALARM, value);
    regs_check(value == TTI_ALARM_ECC_SINGLE, $sformatf(
               "%s: TTI_ALARM %08h after a corrected read", side(is_a), value));
    command(is_a, COMMAND_SNAPSHOT, "a snapshot after the trail trace injection");
    expect_read(is_a, REG_CNT_TTI_ECC_CORR, corrected + 1, "after one corrected read");

    // the byte written again repairs the word, and its read half finds the error once more
    command(is_a, COMMAND_TTI_WRITE, "the repair of the word");
    command(is_a, COMMAND_TTI_READ, "a read of the repaired word");
    command(is_a, COMMAND_SNAPSHOT, "a snapshot after the repair");
    expect_read(is_a, REG_CNT_TTI_ECC_CORR, corrected + 2, "after the repair");
    expect_read(is_a, REG_TTI_RDATA, 32'h5A, "from the repaired word");

    // kept through writes of zero, of the other bits and with partial strobes
    reg_write(is_a, REG_TTI_ALARM, 32'h0);
    expect_read(is_a, REG_TTI_ALARM, TTI_ALARM_ECC_SINGLE, "after writing zero");
    reg_write(is_a, REG_TTI_ALARM, ~TTI_ALARM_ECC_SINGLE);
    expect_read(is_a, REG_TTI_ALARM, TTI_ALARM_ECC_SINGLE, "after writing 1 to every other bit");
    for (int strb = 0; strb < 15; strb++)
    expect_write_refused(is_a, REG_TTI_ALARM, 32'hFFFF_FFFF, strb, "(partial strobe)");
    expect_read(is_a, REG_TTI_ALARM, TTI_ALARM_ECC_SINGLE, "after partial-strobe clears");

    // ALARM bit 28 follows it and cannot be cleared on its own, and TTI_IRQ_EN raises irq
    reg_read(is_a, REG_ALARM, value);
    regs_check(value[28], $sformatf("%s: ALARM %08h with a trail trace alarm set", side(is_a),
                                    value));
    reg_write(is_a, REG_ALARM, ALM_TCM);
    reg_read(is_a, REG_ALARM, value);
    regs_check(value[28], $sformatf("%s: ALARM %08h after writing 1 to bit 28 alone", side(is_a),
                                    value));
    reg_write(is_a, REG_TTI_IRQ_EN, TTI_ALARM_ECC_SINGLE);
    repeat (2) @(posedge tb_otne.pclk);
    regs_check((is_a ? tb_otne.a_irq : tb_otne.b_irq) === 1'b1, $sformatf(
               "%s: irq low with the trail trace alarm enabled", side(is_a)));
    reg_write(is_a, REG_TTI_ALARM, TTI_ALARM_ECC_SINGLE);
    expect_read(is_a, REG_TTI_ALARM, 32'h0, "after writing 1 to its bit");
    reg_read(is_a, REG_ALARM, value);
    regs_check(!value[28], $sformatf("%s: ALARM %08h with every TCM and trail trace alarm clear",
                                     side(is_a), value));
    repeat (2) @(posedge tb_otne.pclk);
    regs_check((is_a ? tb_otne.a_irq : tb_otne.b_irq) === 1'b0, $sformatf(
               "%s: irq high after the trail trace alarm was cleared", side(is_a)));
    reg_write(is_a, REG_TTI_IRQ_EN, 32'h0);
    reg_write(is_a, REG_TTI_ADDR, 32'h0);
    reg_write(is_a, REG_TTI_WDATA, 32'h0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // the key-exchange channel window

  realtime pclk_period;

  task automatic await_kex(input bit is_a, input logic [31:0] mask, input logic [31:0] want,
                           input int reads, input string what, output logic [31:0] value);
    for (int i = 0; i < reads; i++) begin
      reg_read(is_a, REG_KEX_STATUS, value);
      if ((value & mask) == want) return;
    end
    regs_check(0, $sformatf("%s: KEX_STATUS %08h after %0d reads, waiting for %s", side(is_a),
                            value, reads, what));
  endtask

  // Every channel register at its reset value. LINE_READY follows the crossing with a lag the map
  // leaves open, so it is awaited first.
  task automatic expect_channel_reset(input bit is_a, input string what);
    logic [31:0] value;
    await_kex(is_a, KEX_LINE_READY, KEX_LINE_READY, 100, {"LINE_READY ", what}, value);
    expect_read(is_a, REG_KEX_STATUS, KEX_STATUS_IDLE, what);
    foreach (KEX_RW_REGS[i]) expect_read(is_a, KEX_RW_REGS[i], 32'h0, what);
    for (logic [11:0] a = REG_KEX_RX_INFO; a <= REG_KEX_RX_FLOOR_HI; a += 4)
    expect_read(is_a, a, 32'h0, what);
    expect_read(is_a, REG_KEX_SLOTS, KEX_SLOTS_IDLE, what);
    expect_read(is_a, REG_KEX_ALARM, 32'h0, what);
    expect_read_refused(is_a, REG_KEX_RX_DATA, what);
    expect_read_refused(is_a, REG_KEX_CMD, what);
    expect_read_refused(is_a, REG_KEX_SEND, what);
    expect_read_refused(is_a, REG_KEX_TX_DATA, what);
    for (logic [11:0] a = REG_KEX_CNT_FIRST; a <= REG_KEX_CNT_REFUSED; a += 4)
    expect_read(is_a, a, 32'h0, what);
  endtask

  // a refused write that KEX_CNT_REFUSED counts
  task automatic kex_refuse(input bit is_a, input logic [11:0] addr, input logic [31:0] value,
                            input logic [3:0] strb, input string what, ref int count);
    expect_write_refused(is_a, addr, value, strb, what);
    count++;
  endtask

  // The channel counters are copied when the snapshot is accepted, so the bank is complete at once
  task automatic expect_kex_count(input bit is_a, input int want, input string what);
    command(is_a, COMMAND_SNAPSHOT, {"a snapshot ", what});
    expect_read(is_a, REG_KEX_CNT_REFUSED, want, what);
  endtask

  function automatic logic [31:0] send_word(input int length, input int message_type);
    return (32'(message_type) << 16) | 32'(length);
  endfunction

  // A channel zeroize through KEX_CMD, then KEX_STATUS back to back until ZEROIZE_BUSY clears,
  // which must take at most 300 pclk cycles, and slot 0 is the fill slot again.
  task automatic channel_zeroize(input bit is_a, input logic [31:0] value, input string what);
    logic [31:0] status;
    logic [31:0] unused;
    bit err;
    realtime accepted;
    @(posedge tb_otne.pclk);
    apb_raw(is_a, 1, REG_KEX_CMD, value, 4'hF, 3'b000, unused, err);
    accepted = $realtime;
    regs_check(!err, $sformatf("%s: KEX_CMD %08h refused, %s", side(is_a), value, what));
    apb_raw(is_a, 0, REG_KEX_STATUS, 32'h0, 4'h0, 3'b000, status, err);
    regs_check((status & (KEX_ZEROIZE_BUSY | KEX_FILL)) == KEX_ZEROIZE_BUSY, $sformatf(
               "%s: KEX_STATUS %08h right after %s, expected ZEROIZE_BUSY and no fill slot",
               side(is_a), status, what));
    await_zeroize(is_a, accepted, what);
  endtask

  task automatic await_zeroize(input bit is_a, input realtime accepted, input string what);
    logic [31:0] status;
    logic [31:0] slots;
    bit err;
    int cycles;
    for (int i = 0; i < 400; i++) begin
      apb_raw(is_a, 0, REG_KEX_STATUS, 32'h0, 4'h0, 3'b000, status, err);
      if (!(status & KEX_ZEROIZE_BUSY)) break;
    end
    cycles = int'(($realtime - accepted) / pclk_period);
    regs_check(!(status & KEX_ZEROIZE_BUSY) && cycles <= 301, $sformatf(
               "%s: KEX_STATUS %08h %0d pclk cycles after %s, ZEROIZE_BUSY must clear within 300",
               side(is_a), status, cycles, what));
    $display("%s: ZEROIZE_BUSY read clear %0d pclk cycles after %s", side(is_a), cycles, what);
    apb_raw(is_a, 0, REG_KEX_STATUS, 32'h0, 4'h0, 3'b000, status, err);
    apb_raw(is_a, 0, REG_KEX_SLOTS, 32'h0, 4'h0, 3'b000, slots, err);
    regs_check((status & 32'h7) == KEX_FILL && slots == KEX_SLOTS_IDLE, $sformatf(
               "%s: KEX_STATUS %08h and KEX_SLOTS %08h once %s is done, expected fill slot 0",
               side(is_a), status, slots, what));
  endtask

  // The channel's RW registers as read_write treats the others, without CFG_BUSY. Then the
  // read-only words refuse writes, the alarms stay clear, and no unaligned address answers.
  // KEX_CTRL turns the channel on, so every register is written back to zero.
  task automatic channel_read_write(input bit is_a);
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] unused;
    logic [31:0] patterns[4];
    bit err;
    await_idle(is_a, "the handoffs before the channel registers");
    foreach (KEX_RW_REGS[i]) begin
      logic [11:0] a = KEX_RW_REGS[i];
      patterns = '{32'hFFFF_FFFF, 32'h0, $urandom(), 32'h0};
      patterns[3] = ~patterns[2];
      foreach (patterns[p]) begin
        @(posedge tb_otne.pclk);
        apb_raw(is_a, 1, a, patterns[p], 4'hF, 3'b000, unused, err);
        regs_check(!err, $sformatf("%s: write of %08h to %03h refused", side(is_a), patterns[p], a
                                   ));
        apb_raw(is_a, 0, REG_STATUS, 32'h0, 4'h0, 3'b000, status, err);
        regs_check(!status[21], $sformatf(
                   "%s: STATUS %08h right after a write to %03h, CFG_BUSY set", side(is_a), status,
                   a));
        expect_read(is_a, a, patterns[p] & rw_mask(a), $sformatf("after writing %08h", patterns[p]
                    ));
      end

      // partial strobes
      reg_write(is_a, a, patterns[2]);
      for (int strb = 0; strb < 15; strb++)
      expect_write_refused(is_a, a, patterns[3], strb, "(partial strobe)");
      expect_read(is_a, a, patterns[2] & rw_mask(a), "after writes with partial strobes");

      // pprot is ignored
      @(posedge tb_otne.pclk);
      apb_raw(is_a, 1, a, patterns[3], 4'hF, 3'($urandom_range(1, 7)), unused, err);
      regs_check(!err, $sformatf("%s: write to %03h with pprot set refused", side(is_a), a));
      @(posedge tb_otne.pclk);
      apb_raw(is_a, 0, a, 32'h0, 4'h0, 3'($urandom_range(1, 7)), value, err);
      regs_check(!err && value == (patterns[3] & rw_mask(a)), $sformatf(
                 "%s: read of %03h with pprot set gives %08h pslverr %0d", side(is_a), a, value,
                 err));
      reg_write(is_a, a, 32'h0);
    end

    // every interrupt enable with no alarm set
    reg_write(is_a, REG_KEX_IRQ_EN, 32'hFFFF_FFFF);
    repeat (2) @(posedge tb_otne.pclk);
    regs_check((is_a ? tb_otne.a_irq : tb_otne.b_irq) === 1'b0, $sformatf(
               "%s: irq high with every KEX_IRQ_EN bit set and KEX_ALARM clear", side(is_a)));
    reg_write(is_a, REG_KEX_IRQ_EN, 32'h0);

    // read-only words refuse writes, KEX_ALARM with nothing set stays zero
    for (logic [11:0] a = REG_CHANNEL_FIRST; a <= REG_CHANNEL_LAST; a += 4) begin
      int kind = reg_kind(a);
      if (kind == REG_RO) begin
        expect_write_refused(is_a, a, 32'hFFFF_FFFF, 4'hF, "(read-only)");
        expect_write_refused(is_a, a, 32'h0, 4'hF, "(read-only)");
      end else if (kind == REG_W1C) begin
        reg_write(is_a, a, 32'hFFFF_FFFF);
        for (int strb = 0; strb < 15; strb++)
        expect_write_refused(is_a, a, 32'hFFFF_FFFF, strb, "(partial strobe)");
      end
    end

    // unaligned addresses, read and written with every bit set
    @(posedge tb_otne.pclk);
    for (int a = REG_CHANNEL_FIRST; a <= REG_CHANNEL_LAST + 3; a++) begin
      if (a % 4 == 0) continue;
      apb_raw(is_a, 0, a, 32'h0, 4'h0, 3'b000, value, err);
      regs_check(err && value == 0, $sformatf(
                 "%s: read of unaligned address %03h gives %08h pslverr %0d", side(is_a), a, value,
                 err));
      apb_raw(is_a, 1, a, 32'hFFFF_FFFF, 4'hF, 3'b000, unused, err);
      regs_check(err, $sformatf("%s: write to unaligned address %03h taken", side(is_a), a));
    end
    expect_channel_reset(is_a, "after the channel register pass");
  endtask

  // Refusals the channel can give without traffic, counted or not as the map lists, and channel
  // key loads. No send is ever accepted, so no message is queued.
  task automatic channel_commands(input bit is_a);
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] load_status;
    logic [31:0] kex_status;
    logic [31:0] unused;
    logic [31:0] cmd_refused[4] = '{32'h0, KEX_RELEASE, 32'hFFFF_FFFC, 32'hFFFF_FFFD};
    bit err;
    bit load_err;
    bit send_err;
    int refused = 0;
    longint unsigned tx_value = random_value();
    longint unsigned rx_value = random_value();
    longint unsigned rx_later = random_value();
    realtime accepted;

    // the refused accesses of the register pass count nothing
    expect_kex_count(is_a, 0, "after the channel register pass");

    // the empty data port and KEX_CMD, not counted
    expect_read_refused(is_a, REG_KEX_RX_DATA, "(no read slot)");
    foreach (cmd_refused[i])
    expect_write_refused(is_a, REG_KEX_CMD, cmd_refused[i], 4'hF,
                         "(no bit, or RELEASE alone with no read slot)");
    for (int strb = 0; strb < 15; strb++)
    expect_write_refused(is_a, REG_KEX_CMD, KEX_ZEROIZE, strb, "(partial strobe)");
    expect_read(is_a, REG_KEX_STATUS, KEX_STATUS_IDLE, "after the refused KEX_CMD writes");
    expect_read(is_a, REG_KEX_ALARM, 32'h0, "after refusals that are not counted");
    expect_kex_count(is_a, 0, "after refusals that are not counted");

    // data port writes with partial strobes, each counted
    for (int strb = 0; strb < 15; strb++)
    kex_refuse(is_a, REG_KEX_TX_DATA, $urandom(), strb, "(partial strobe)", refused);
    expect_kex_count(is_a, refused, "after partial-strobe data port writes");
    expect_read(is_a, REG_KEX_ALARM, KEX_ALARM_REFUSED, "after counted refusals");

    // sends refused by their length, by the words written and for want of a key
    kex_refuse(is_a, REG_KEX_SEND, send_word(0, 8'h21), 4'hF, "(LEN 0)", refused);
    kex_refuse(is_a, REG_KEX_SEND, send_word(1, 8'h21), 4'hF, "(no word written)", refused);
    kex_refuse(is_a, REG_KEX_SEND, send_word(257, 8'h21), 4'hF, "(LEN 257)", refused);
    kex_refuse(is_a, REG_KEX_SEND, send_word(511, 8'h21), 4'hF, "(LEN 511)", refused);
    kex_refuse(is_a, REG_KEX_SEND, 32'hFF00_0200, 4'hF, "(LEN 0, reserved bits set)", refused);
    reg_write(is_a, REG_KEX_TX_DATA, $urandom());
    kex_refuse(is_a, REG_KEX_SEND, send_word(5, 8'h21), 4'hF, "(LEN 5 after one word)", refused);
    kex_refuse(is_a, REG_KEX_SEND, send_word(4, 8'h21), 4'hF, "(no transmit key)", refused);
    expect_kex_count(is_a, refused, "after refused sends");

    // the fill slot holds 64 words
    for (int w = 1; w < 64; w++) reg_write(is_a, REG_KEX_TX_DATA, $urandom());
    kex_refuse(is_a, REG_KEX_TX_DATA, $urandom(), 4'hF, "(65th word)", refused);
    kex_refuse(is_a, REG_KEX_SEND, send_word(256, 8'hFF), 4'hF, "(no transmit key, full slot)",
               refused);
    kex_refuse(is_a, REG_KEX_SEND, send_word(257, 8'hFF), 4'hF, "(LEN 257, full slot)", refused);
    expect_read(is_a, REG_KEX_STATUS, KEX_STATUS_IDLE, "with a full fill slot");
    expect_read(is_a, REG_KEX_SLOTS, KEX_SLOTS_IDLE, "with a full fill slot");
    expect_kex_count(is_a, refused, "after the full fill slot");

    // a channel load with another command bit is refused and keeps the staging
    stage_key(is_a, tx_value);
    expect_write_refused(is_a, REG_CMD, COMMAND_CHAN_TX_LOAD | COMMAND_SNAPSHOT, 4'hF,
                         "(channel load and snapshot)");
    expect_write_refused(is_a, REG_CMD, COMMAND_CHAN_RX_LOAD | COMMAND_ZEROIZE, 4'hF,
                         "(channel load and zeroize)");
    expect_staging(is_a, 8'hFF, tx_value, "after refused channel loads");

    // A transmit load, KEY_SLOT ignored, with a second load and a send right behind it. Both are
    // refused while the hash key is made, and the read after them must still find TX_KEY_BUSY.
    @(posedge tb_otne.pclk);
    apb_raw(is_a, 1, REG_CMD, COMMAND_CHAN_TX_LOAD | (1 << COMMAND_KEY_SLOT), 4'hF, 3'b000, unused,
            err);
    apb_raw(is_a, 0, REG_STATUS, 32'h0, 4'h0, 3'b000, status, err);
    apb_raw(is_a, 1, REG_CMD, COMMAND_CHAN_TX_LOAD, 4'hF, 3'b000, unused, load_err);
    apb_raw(is_a, 1, REG_KEX_SEND, send_word(4, 8'h21), 4'hF, 3'b000, unused, send_err);
    apb_raw(is_a, 0, REG_KEX_STATUS, 32'h0, 4'h0, 3'b000, kex_status, err);
    refused++;
    regs_check((status & (STAT_CMD_BUSY | STAT_KEY_STAGED)) == 0, $sformatf(
               "%s: STATUS %08h right after a transmit channel load, expected no staging and CMD_BUSY clear",
               side(is_a), status));
    regs_check(load_err && send_err, $sformatf(
               "%s: right after a transmit channel load, a second load pslverr %0d and a send pslverr %0d, expected both refused",
               side(is_a), load_err, send_err));
    regs_check((kex_status & (KEX_TX_KEY_BUSY | KEX_TX_KEY_VALID)) == KEX_TX_KEY_BUSY, $sformatf(
               "%s: KEX_STATUS %08h after a transmit channel load, expected TX_KEY_BUSY alone",
               side(is_a), kex_status));
    expect_staging(is_a, 8'h00, 0, "after a channel load");
    expect_read(is_a, REG_KEX_TX_SEQ_LO, tx_value[31:0], "after a transmit channel load");
    expect_read(is_a, REG_KEX_TX_SEQ_HI, tx_value[63:32], "after a transmit channel load");

    // receive loads are never refused, and a later one wins
    stage_key(is_a, rx_value);
    reg_write(is_a, REG_CMD, COMMAND_CHAN_RX_LOAD);
    stage_key(is_a, rx_later);
    reg_write(is_a, REG_CMD, COMMAND_CHAN_RX_LOAD);
    await_kex(is_a, KEX_KEYS, KEX_TX_KEY_VALID | KEX_RX_KEY_VALID, 500, "both channel keys",
              kex_status);
    expect_read(is_a, REG_KEX_STATUS, KEX_STATUS_IDLE | KEX_TX_KEY_VALID | KEX_RX_KEY_VALID,
                "with both channel keys");
    expect_read(is_a, REG_KEX_RX_FLOOR_LO, rx_later[31:0], "after two receive channel loads");
    expect_read(is_a, REG_KEX_RX_FLOOR_HI, rx_later[63:32], "after two receive channel loads");
    expect_read(is_a, REG_KEX_TX_SEQ_LO, tx_value[31:0], "after the receive channel loads");
    expect_read(is_a, REG_KEX_TX_SEQ_HI, tx_value[63:32], "after the receive channel loads");
    for (logic [11:0] a = REG_KEX_RX_INFO; a <= REG_KEX_RX_SEQ_HI; a += 4)
    expect_read(is_a, a, 32'h0, "with no message received");
    expect_read(is_a, REG_KEX_SLOTS, KEX_SLOTS_IDLE, "after the channel loads");
    get_status(is_a, status);
    regs_check(status == STAT_IDLE, $sformatf(
               "%s: STATUS %08h after the channel loads, expected %08h (traffic slots untouched)",
               side(is_a), status, STAT_IDLE));

    // With the key valid and no message queued a transmit load is taken. All ones leaves no
    // sequence number to send with.
    stage_key(is_a, 64'hFFFF_FFFF_FFFF_FFFF);
    reg_write(is_a, REG_CMD, COMMAND_CHAN_TX_LOAD);
    await_kex(is_a, KEX_KEYS, KEX_TX_KEY_VALID | KEX_RX_KEY_VALID, 500,
              "the transmit key loaded again", kex_status);
    expect_read(is_a, REG_KEX_TX_SEQ_LO, 32'hFFFF_FFFF, "after a load of all ones");
    expect_read(is_a, REG_KEX_TX_SEQ_HI, 32'hFFFF_FFFF, "after a load of all ones");
    kex_refuse(is_a, REG_KEX_SEND, send_word(4, 8'h21), 4'hF, "(KEX_TX_SEQ all ones)", refused);
    for (int strb = 0; strb < 15; strb++)
    kex_refuse(is_a, REG_KEX_SEND, send_word(4, 8'h21), strb, "(partial strobe)", refused);

    // A receive load with a snapshot held in flight. The channel bank already holds the count,
    // and the load neither waits for CMD_BUSY nor is refused by it.
    stage_key(is_a, rx_value);
    stop_clk();
    reg_write(is_a, REG_CMD, COMMAND_SNAPSHOT);
    expect_read(is_a, REG_KEX_CNT_REFUSED, refused, "with the snapshot in flight");
    reg_write(is_a, REG_CMD, COMMAND_CHAN_RX_LOAD);
    expect_staging(is_a, 8'h00, 0, "after a channel load with a snapshot in flight");
    get_status(is_a, status);
    regs_check(status[20], $sformatf("%s: STATUS %08h, CMD_BUSY cleared with clk stopped",
                                     side(is_a), status));
    start_clk();
    await_idle(is_a, "the held snapshot");
    await_kex(is_a, KEX_KEYS, KEX_TX_KEY_VALID | KEX_RX_KEY_VALID, 500,
              "the receive key loaded during a snapshot", kex_status);
    expect_read(is_a, REG_KEX_RX_FLOOR_LO, rx_value[31:0], "after a load during a snapshot");
    expect_read(is_a, REG_KEX_RX_FLOOR_HI, rx_value[63:32], "after a load during a snapshot");

    // the alarm raises irq, on A one pclk cycle after the write, and writes of other bits or
    // partial strobes leave it
    if (is_a) check_irq_write(REG_KEX_IRQ_EN, KEX_ALARM_REFUSED, 1, "KEX_IRQ_EN on a set bit");
    else reg_write(is_a, REG_KEX_IRQ_EN, KEX_ALARM_REFUSED);
    repeat (2) @(posedge tb_otne.pclk);
    regs_check((is_a ? tb_otne.a_irq : tb_otne.b_irq) === 1'b1, $sformatf(
               "%s: irq low with KEX_ALARM.REFUSED set and enabled", side(is_a)));
    reg_write(is_a, REG_KEX_ALARM, ~KEX_ALARM_REFUSED);
    for (int strb = 0; strb < 15; strb++)
    expect_write_refused(is_a, REG_KEX_ALARM, 32'hFFFF_FFFF, strb, "(partial strobe)");
    expect_read(is_a, REG_KEX_ALARM, KEX_ALARM_REFUSED, "after writes of other bits and partial strobes");

    // KEX_CMD with both bits and no read slot: the zeroize alone, with the refusals of its window
    reg_write(is_a, REG_KEX_TX_ID, 32'h1234_5678);
    reg_write(is_a, REG_KEX_RX_ID, 32'h9ABC_DEF0);
    @(posedge tb_otne.pclk);
    apb_raw(is_a, 1, REG_KEX_CMD, KEX_ZEROIZE | KEX_RELEASE, 4'hF, 3'b000, unused, err);
    accepted = $realtime;
    regs_check(!err, $sformatf("%s: KEX_CMD %08h with no read slot refused", side(is_a),
                               KEX_ZEROIZE | KEX_RELEASE));
    apb_raw(is_a, 0, REG_KEX_STATUS, 32'h0, 4'h0, 3'b000, kex_status, err);
    apb_raw(is_a, 0, REG_KEX_SLOTS, 32'h0, 4'h0, 3'b000, value, err);
    regs_check((kex_status & ~KEX_LINE_READY) == KEX_ZEROIZE_BUSY && value == 0, $sformatf(
               "%s: KEX_STATUS %08h and KEX_SLOTS %08h right after a zeroize, expected ZEROIZE_BUSY alone and every slot free",
               side(is_a), kex_status, value));
    kex_refuse(is_a, REG_KEX_TX_DATA, $urandom(), 4'hF, "(no fill slot)", refused);
    kex_refuse(is_a, REG_KEX_SEND, send_word(4, 8'h21), 4'hF, "(ZEROIZE_BUSY)", refused);
    for (logic [11:0] a = REG_KEX_TX_SEQ_LO; a <= REG_KEX_RX_FLOOR_HI; a += 4)
    expect_read(is_a, a, 32'h0, "during a zeroize");
    stage_key(is_a, rx_later);
    expect_write_refused(is_a, REG_CMD, COMMAND_CHAN_TX_LOAD, 4'hF, "(ZEROIZE_BUSY)");
    expect_staging(is_a, 8'hFF, rx_later, "after a transmit channel load refused during a zeroize");
    reg_write(is_a, REG_CMD, COMMAND_CHAN_RX_LOAD);
    reg_read(is_a, REG_KEX_STATUS, kex_status);
    regs_check((kex_status & KEX_ZEROIZE_BUSY) != 0, $sformatf(
               "%s: KEX_STATUS %08h, the zeroize ended before the accesses meant for its window",
               side(is_a), kex_status));
    await_zeroize(is_a, accepted, "a zeroize through KEX_CMD");

    // the waiting receive load lands after it, and registers, alarm and counters are kept
    await_kex(is_a, KEX_KEYS, KEX_RX_KEY_VALID, 500, "the receive key loaded during a zeroize",
              kex_status);
    expect_read(is_a, REG_KEX_RX_FLOOR_LO, rx_later[31:0], "after a load during a zeroize");
    expect_read(is_a, REG_KEX_RX_FLOOR_HI, rx_later[63:32], "after a load during a zeroize");
    expect_read(is_a, REG_KEX_TX_SEQ_LO, 32'h0, "after a zeroize");
    expect_read(is_a, REG_KEX_TX_SEQ_HI, 32'h0, "after a zeroize");
    expect_read(is_a, REG_KEX_TX_ID, 32'h1234_5678, "after a zeroize");
    expect_read(is_a, REG_KEX_RX_ID, 32'h9ABC_DEF0, "after a zeroize");
    expect_read(is_a, REG_KEX_IRQ_EN, KEX_ALARM_REFUSED, "after a zeroize");
    expect_read(is_a, REG_KEX_ALARM, KEX_ALARM_REFUSED, "after a zeroize");
    regs_check((is_a ? tb_otne.a_irq : tb_otne.b_irq) === 1'b1, $sformatf(
               "%s: irq low after a zeroize with KEX_ALARM.REFUSED enabled", side(is_a)));

    // the counters restart from zero with SNAPSHOT_CLEAR
    command(is_a, COMMAND_SNAPSHOT_CLEAR, "a clearing snapshot of the channel counters");
    for (logic [11:0] a = REG_KEX_CNT_FIRST; a <= REG_KEX_CNT_REFUSED; a += 4)
    expect_read(is_a, a, a == REG_KEX_CNT_REFUSED ? refused : 0, "at the clearing snapshot");
    command(is_a, COMMAND_SNAPSHOT, "a snapshot after the clearing one");
    for (logic [11:0] a = REG_KEX_CNT_FIRST; a <= REG_KEX_CNT_REFUSED; a += 4)
    expect_read(is_a, a, 32'h0, "after the clearing snapshot");
    $display("%s: %0d refused channel writes counted", side(is_a), refused);

    // back to the reset state, the receive key dropped by CMD ZEROIZE
    if (is_a) check_irq_write(REG_KEX_ALARM, KEX_ALARM_REFUSED, 0, "a clear of KEX_ALARM");
    else reg_write(is_a, REG_KEX_ALARM, KEX_ALARM_REFUSED);
    expect_read(is_a, REG_KEX_ALARM, 32'h0, "after writing 1 to its bit");
    repeat (2) @(posedge tb_otne.pclk);
    regs_check((is_a ? tb_otne.a_irq : tb_otne.b_irq) === 1'b0, $sformatf(
               "%s: irq high after KEX_ALARM was cleared", side(is_a)));
    foreach (KEX_RW_REGS[i]) reg_write(is_a, KEX_RW_REGS[i], 32'h0);
    @(posedge tb_otne.pclk);
    apb_raw(is_a, 1, REG_CMD, COMMAND_ZEROIZE, 4'hF, 3'b000, unused, err);
    accepted = $realtime;
    apb_raw(is_a, 0, REG_KEX_STATUS, 32'h0, 4'h0, 3'b000, kex_status, err);
    regs_check((kex_status & (KEX_ZEROIZE_BUSY | KEX_FILL | KEX_KEYS)) == KEX_ZEROIZE_BUSY,
               $sformatf("%s: KEX_STATUS %08h right after CMD ZEROIZE, expected ZEROIZE_BUSY alone",
                         side(is_a), kex_status));
    await_zeroize(is_a, accepted, "CMD ZEROIZE");
    await_idle(is_a, "CMD ZEROIZE");
    expect_channel_reset(is_a, "after the channel commands");
    expect_staging(is_a, 8'h00, 0, "after the channel commands");
  endtask

  // The channel away from reset: registers, both keys, a word in the fill slot, one counted
  // refusal and its alarm enabled, with the counters restarted from zero first.
  task automatic channel_dirty(input bit is_a, output logic [31:0] regs[4],
                               output longint unsigned tx_seq, output longint unsigned rx_floor);
    logic [31:0] kex_status;
    regs = '{32'h3, $urandom(), $urandom(), KEX_ALARM_REFUSED};
    foreach (KEX_RW_REGS[i]) reg_write(is_a, KEX_RW_REGS[i], regs[i]);
    tx_seq = random_value();
    rx_floor = random_value();
    stage_key(is_a, tx_seq);
    reg_write(is_a, REG_CMD, COMMAND_CHAN_TX_LOAD);
    stage_key(is_a, rx_floor);
    reg_write(is_a, REG_CMD, COMMAND_CHAN_RX_LOAD);
    await_kex(is_a, KEX_KEYS, KEX_TX_KEY_VALID | KEX_RX_KEY_VALID, 500, "both channel keys",
              kex_status);
    reg_write(is_a, REG_KEX_TX_DATA, $urandom());
    command(is_a, COMMAND_SNAPSHOT_CLEAR, "a clearing snapshot before the channel resets");
    expect_write_refused(is_a, REG_KEX_SEND, send_word(0, 8'h21), 4'hF, "(LEN 0)");
    command(is_a, COMMAND_SNAPSHOT, "a snapshot before the channel resets");
    expect_channel_state(is_a, regs, tx_seq, rx_floor, "before a reset");
  endtask

  task automatic expect_channel_state(input bit is_a, input logic [31:0] regs[4],
                                      input longint unsigned tx_seq,
                                      input longint unsigned rx_floor, input string what);
    logic [31:0] value;
    foreach (KEX_RW_REGS[i]) expect_read(is_a, KEX_RW_REGS[i], regs[i], what);
    reg_read(is_a, REG_KEX_STATUS, value);
    regs_check((value & ~KEX_LINE_READY) == (KEX_FILL | KEX_TX_KEY_VALID | KEX_RX_KEY_VALID),
               $sformatf("%s: KEX_STATUS %08h %s, expected %08h apart from LINE_READY",
                         side(is_a), value, what, KEX_FILL | KEX_TX_KEY_VALID | KEX_RX_KEY_VALID));
    expect_read(is_a, REG_KEX_TX_SEQ_LO, tx_seq[31:0], what);
    expect_read(is_a, REG_KEX_TX_SEQ_HI, tx_seq[63:32], what);
    expect_read(is_a, REG_KEX_RX_FLOOR_LO, rx_floor[31:0], what);
    expect_read(is_a, REG_KEX_RX_FLOOR_HI, rx_floor[63:32], what);
    expect_read(is_a, REG_KEX_SLOTS, KEX_SLOTS_IDLE, what);
    expect_read(is_a, REG_KEX_RX_INFO, 32'h0, what);
    expect_read(is_a, REG_KEX_ALARM, KEX_ALARM_REFUSED, what);
    for (logic [11:0] a = REG_KEX_CNT_FIRST; a <= REG_KEX_CNT_REFUSED; a += 4)
    expect_read(is_a, a, a == REG_KEX_CNT_REFUSED ? 1 : 0, what);
    regs_check((is_a ? tb_otne.a_irq : tb_otne.b_irq) === 1'b1, $sformatf(
               "%s: irq low %s with KEX_ALARM.REFUSED enabled", side(is_a), what));
  endtask

  // expected first read after a reset, with the state of channel_dirty or at reset
  function automatic logic [31:0] channel_mask(input logic [11:0] addr);
    return addr == REG_KEX_STATUS ? ~KEX_LINE_READY : '1;
  endfunction

  function automatic logic [31:0] channel_kept(input logic [11:0] addr, input logic [31:0] regs[4],
                                               input longint unsigned tx_seq);
    case (addr)
      REG_KEX_STATUS: return KEX_FILL | KEX_TX_KEY_VALID | KEX_RX_KEY_VALID;
      REG_KEX_SLOTS: return KEX_SLOTS_IDLE;
      REG_KEX_CNT_REFUSED: return 32'h1;
      REG_KEX_TX_SEQ_LO: return tx_seq[31:0];
      REG_KEX_CTRL: return regs[0];
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] channel_cleared(input logic [11:0] addr);
    case (addr)
      REG_KEX_STATUS: return KEX_FILL;
      REG_KEX_SLOTS: return KEX_SLOTS_IDLE;
      default: return 32'h0;
    endcase
  endfunction

  // A datapath reset alone leaves the channel as it is, and its registers answer throughout.
  // A management reset alone clears all of it. Each reset reads one register first: on pclk
  // edge 1 after a datapath reset and on edge 3, the first that answers, after a management reset.
  task automatic channel_resets(input bit is_a);
    logic [31:0] regs[4];
    longint unsigned tx_seq;
    longint unsigned rx_floor;
    logic [31:0] value;
    logic [31:0] rdata[$];
    bit refused[$];
    bit err;
    probe_t probes[$];
    string reset_name;
    logic [11:0] first_reads[5] = '{
        REG_KEX_STATUS, REG_KEX_SLOTS, REG_KEX_CNT_REFUSED, REG_KEX_TX_SEQ_LO, REG_KEX_CTRL
    };

    // irq from the channel alone
    reg_write(is_a, REG_IRQ_EN, 32'h0);
    reg_write(is_a, REG_TTI_IRQ_EN, 32'h0);
    reg_write(is_a, REG_TCM_IRQ_EN, 32'h0);
    reg_write(is_a, REG_KEX_ALARM, 32'hFFFF_FFFF);
    repeat (2) @(posedge tb_otne.pclk);
    regs_check((is_a ? tb_otne.a_irq : tb_otne.b_irq) === 1'b0, $sformatf(
               "%s: irq high with every enable clear", side(is_a)));

    // datapath resets alone
    channel_dirty(is_a, regs, tx_seq, rx_floor);
    for (int r = 0; r < 3; r++) begin
      assert_reset(is_a, 0);
      if (r == 0) begin
        await_kex(is_a, KEX_LINE_READY, 32'h0, 50, "LINE_READY clear in the datapath reset", value);
        expect_channel_state(is_a, regs, tx_seq, rx_floor, "during a datapath reset");
        expect_write_refused(is_a, REG_CMD, COMMAND_SNAPSHOT, 4'hF, "(DP_READY clear)");
        rx_floor = random_value();
        stage_key(is_a, rx_floor);
        reg_write(is_a, REG_CMD, COMMAND_CHAN_RX_LOAD);
        await_kex(is_a, KEX_KEYS, KEX_TX_KEY_VALID | KEX_RX_KEY_VALID, 500,
                  "a receive channel load in the datapath reset", value);
        expect_channel_state(is_a, regs, tx_seq, rx_floor,
                             "after a receive channel load in the datapath reset");
      end
      probes = {
          probe(0, first_reads[r], 0), probe(0, REG_KEX_RX_FLOOR_LO, 0), probe(0, REG_KEX_ALARM, 0)
      };
      release_with_probes(is_a, 0, 1, probes, rdata, refused);
      reset_name = {side(is_a), " datapath reset"};
      expect_probe(reset_name, 1, probes[0], rdata[0], refused[0], 0, channel_mask(first_reads[r]),
                   channel_kept(first_reads[r], regs, tx_seq));
      expect_probe(reset_name, 3, probes[1], rdata[1], refused[1], 0, '1, rx_floor[31:0]);
      expect_probe(reset_name, 5, probes[2], rdata[2], refused[2], 0, '1, KEX_ALARM_REFUSED);
      await_idle(is_a, "the end of a datapath reset");
      await_kex(is_a, KEX_LINE_READY, KEX_LINE_READY, 100, "LINE_READY after a datapath reset",
                value);
      expect_channel_state(is_a, regs, tx_seq, rx_floor, "after a datapath reset");
    end

    // management resets alone
    foreach (first_reads[r]) begin
      if (r > 0) channel_dirty(is_a, regs, tx_seq, rx_floor);
      assert_reset(is_a, 1);
      regs_check((is_a ? tb_otne.a_irq : tb_otne.b_irq) === 1'b0, $sformatf(
                 "%s: irq high during a management reset", side(is_a)));
      reg_access(is_a, 0, REG_KEX_CTRL, 32'h0, value, err);
      regs_check(err && value == 0, $sformatf(
                 "%s: KEX_CTRL read during a management reset gives %08h pslverr %0d", side(is_a),
                 value, err));
      probes = {
          probe(0, REG_KEX_TX_ID, 0), probe(0, first_reads[r], 0), probe(0, REG_KEX_STATUS, 0)
      };
      release_with_probes(is_a, 1, 1, probes, rdata, refused);
      reset_name = {side(is_a), " management reset"};
      expect_probe(reset_name, 1, probes[0], rdata[0], refused[0], 1, '1, 0);
      expect_probe(reset_name, 3, probes[1], rdata[1], refused[1], 0, channel_mask(first_reads[r]),
                   channel_cleared(first_reads[r]));
      expect_probe(reset_name, 5, probes[2], rdata[2], refused[2], 0, ~KEX_LINE_READY, KEX_FILL);
      await_idle(is_a, "the end of a management reset");
      expect_channel_reset(is_a, "after a management reset");
      regs_check((is_a ? tb_otne.a_irq : tb_otne.b_irq) === 1'b0, $sformatf(
                 "%s: irq high after a management reset", side(is_a)));
    end
  endtask

  // staging, refused commands, and the command handshake held open
  task automatic staging_and_commands(input bit is_a);
    logic [31:0] status;
    logic [31:0] unused;
    longint unsigned load_value = random_value();
    logic [31:0] refused_commands[11] = '{
        32'h0, 32'h3, 32'h5, 32'h6, 32'h9, 32'hA, 32'hC, 32'hF, 32'h300, 32'hFFFF_FFF0, 32'hFFFF_FFFF
    };
    logic [31:0] refused_injections[3] = '{32'h0, 32'h0100_0000, 32'hFF00_0000};
    bit err;

    // KEY_STAGED bit by bit after a partial-strobe write, and no key reads back
    expect_write_refused(is_a, REG_KEY0 + 4 * 5, 32'hFFFF_FFFF, 4'b0111, "(partial strobe)");
    expect_staging(is_a, 8'h00, 0, "after a partial key write");
    for (int k = 0; k < 8; k++) begin
      reg_write(is_a, REG_KEY0 + 4 * k, $urandom());
      get_status(is_a, status);
      regs_check(status[31:24] == 8'((1 << (k + 1)) - 1), $sformatf(
                 "%s: KEY_STAGED %02h after writing KEY0 to KEY%0d", side(is_a), status[31:24], k));
      expect_read_refused(is_a, REG_KEY0 + 4 * k, "after the key was written");
    end

    // zeroize clears staging and LOAD_CTR at once
    reg_write(is_a, REG_LOAD_CTR_LO, load_value[31:0]);
    reg_write(is_a, REG_LOAD_CTR_HI, load_value[63:32]);
    expect_staging(is_a, 8'hFF, load_value, "before zeroize");
    @(posedge tb_otne.pclk);
    apb_raw(is_a, 1, REG_CMD, COMMAND_ZEROIZE, 4'hF, 3'b000, unused, err);
    apb_raw(is_a, 0, REG_STATUS, 32'h0, 4'h0, 3'b000, status, err);
    regs_check(status[31:24] == 0, $sformatf("%s: KEY_STAGED %02h right after zeroize", side(is_a),
                                             status[31:24]));
    expect_staging(is_a, 8'h00, 0, "after zeroize");
    await_idle(is_a, "zeroize");

    // refused commands and injections change nothing
    stage_key(is_a, load_value);
    foreach (refused_commands[i]) begin
      expect_write_refused(is_a, REG_CMD, refused_commands[i], 4'hF, "(not one command)");
      get_status(is_a, status);
      regs_check((status & (STAT_CMD_BUSY | STAT_KEY_STAGED)) == STAT_KEY_STAGED, $sformatf(
                 "%s: STATUS %08h after the refused command %08h", side(is_a), status,
                 refused_commands[i]));
    end
    expect_write_refused(is_a, REG_CMD, COMMAND_ZEROIZE, 4'b1110, "(partial strobe)");
    foreach (refused_injections[i]) begin
      expect_write_refused(is_a, REG_INJECT, refused_injections[i], 4'hF, "(no injection bit)");
      get_status(is_a, status);
      regs_check(!status[20], $sformatf("%s: CMD_BUSY set after the refused injection %08h",
                                        side(is_a), refused_injections[i]));
    end
    expect_staging(is_a, 8'hFF, load_value, "after the refused commands");

    // Every injection bit alone is taken, and a combination. The transmit delay buffer bits are
    // left for the alarm checks, and the others find no receive traffic at A.
    for (int b = 0; b < 11; b++) begin
      if (b == 7 || b == 8) continue;
      reg_write(is_a, REG_INJECT, 32'h1 << b);
      await_idle(is_a, $sformatf("the injection of bit %0d", b));
    end
    reg_write(is_a, REG_INJECT, 32'h0000_0603);
    await_idle(is_a, "an injection of four bits");

    // The channel bits alone act in pclk and start no handshake, so with clk stopped CMD_BUSY stays
    // clear and a second one is taken. With a datapath bit beside them the write is held as usual.
    for (int b = INJ_KEX_FIRST; b <= INJ_KEX_LAST; b++) begin
      stop_clk();
      reg_write(is_a, REG_INJECT, 32'h1 << b);
      get_status(is_a, status);
      regs_check(!status[20], $sformatf("%s: STATUS %08h after a channel injection of bit %0d, CMD_BUSY set",
                                        side(is_a), status, b));
      reg_write(is_a, REG_INJECT, INJ_KEX_ALL);
      reg_write(is_a, REG_INJECT, (32'h1 << b) | 32'h0000_0001);
      get_status(is_a, status);
      regs_check(status[20], $sformatf("%s: STATUS %08h after bits %0d and 0 together, CMD_BUSY clear",
                                       side(is_a), status, b));
      expect_write_refused(is_a, REG_INJECT, INJ_KEX_ALL, 4'hF, "(CMD_BUSY after a mixed injection)");
      start_clk();
      await_idle(is_a, $sformatf("the channel injection of bit %0d", b));
    end
    reg_write(is_a, REG_INJECT, INJ_KEX_ALL);
    await_idle(is_a, "an injection of every channel bit");

    // The channel keeps those injections until a slot RAM word is written, so a channel zeroize
    // drops them here, before any later data port write can take one.
    channel_zeroize(is_a, KEX_ZEROIZE, "the zeroize that drops the channel injections");

    // reserved bits are ignored: a snapshot with them all set
    command(is_a, 32'hFFFF_8801, "a snapshot with reserved bits set");
    command(is_a, 32'h0000_0301, "a snapshot with the key fields set");
    expect_staging(is_a, 8'hFF, load_value, "after two snapshots");

    // with clk stopped the command stays in flight
    stop_clk();
    reg_write(is_a, REG_CMD, COMMAND_SNAPSHOT);
    get_status(is_a, status);
    regs_check(status[20], $sformatf("%s: STATUS %08h with a snapshot in flight, CMD_BUSY clear",
                                     side(is_a), status));
    expect_write_refused(is_a, REG_CMD, COMMAND_ZEROIZE, 4'hF, "(CMD_BUSY)");
    expect_write_refused(is_a, REG_CMD, COMMAND_SNAPSHOT, 4'hF, "(CMD_BUSY)");
    expect_write_refused(is_a, REG_INJECT, INJ_STX_SINGLE, 4'hF, "(CMD_BUSY)");
    expect_read_refused(is_a, REG_CNT_FIRST, "(CMD_BUSY)");
    expect_read_refused(is_a, REG_PRBS_FIRST, "(CMD_BUSY)");
    expect_read_refused(is_a, REG_BANK_LAST, "(CMD_BUSY)");
    expect_read_refused(is_a, REG_TCM_CNT_FIRST, "(CMD_BUSY)");
    expect_read_refused(is_a, REG_TCM_CNT_LAST, "(CMD_BUSY)");
    expect_read(is_a, REG_ID, RESET_ID, "with a command in flight");
    get_status(is_a, status);
    regs_check(status[20], $sformatf("%s: STATUS %08h, CMD_BUSY cleared with clk stopped",
                                     side(is_a), status));
    start_clk();
    await_idle(is_a, "the held snapshot");
    expect_staging(is_a, 8'hFF, load_value, "after the commands refused as busy");
    expect_bank(is_a, '{0, 0}, '{0, 0}, "after the held snapshot");
  endtask

  // key loads: the active slot, the busy directions, and the bank's counters and floors
  longint unsigned tx_loaded[2];
  longint unsigned rx_loaded[2];

  task automatic key_loads(input bit is_a);
    logic [31:0] status;
    logic [31:0] unused;
    bit err;
    int active;
    int other;
    longint unsigned value;

    get_status(is_a, status);
    regs_check((status & ~STAT_KEY_STAGED) == STAT_IDLE, $sformatf(
               "%s: STATUS %08h before the key loads", side(is_a), status));
    active = status[10];
    other = 1 - active;
    tx_loaded = '{0, 0};
    rx_loaded = '{0, 0};

    // the empty active slot can be loaded, and the load clears staging and LOAD_CTR at once
    tx_loaded[active] = random_value();
    stage_key(is_a, tx_loaded[active]);
    @(posedge tb_otne.pclk);
    apb_raw(is_a, 1, REG_CMD, COMMAND_KEY_LOAD | (active << COMMAND_KEY_SLOT), 4'hF, 3'b000,
            unused, err);
    regs_check(!err, $sformatf("%s: transmit key load into the empty active slot %0d refused",
                               side(is_a), active));
    apb_raw(is_a, 0, REG_STATUS, 32'h0, 4'h0, 3'b000, status, err);
    regs_check(status[31:24] == 0, $sformatf("%s: KEY_STAGED %02h right after a key load",
                                             side(is_a), status[31:24]));
    expect_staging(is_a, 8'h00, 0, "after a key load");
    await_slots(is_a, 4'(1 << active), "the load of the active slot");

    // the ready active slot is refused
    value = random_value();
    stage_key(is_a, value);
    expect_write_refused(is_a, REG_CMD, COMMAND_KEY_LOAD | (active << COMMAND_KEY_SLOT), 4'hF,
                         "(the ready active slot)");
    expect_staging(is_a, 8'hFF, value, "after a refused key load");

    // A load of the other slot with clk stopped, stepped until the command is done while the
    // key expansion still runs. Then another transmit load is refused and a receive load is taken.
    tx_loaded[other] = random_value();
    stage_key(is_a, tx_loaded[other]);
    stop_clk();
    reg_write(is_a, REG_CMD, COMMAND_KEY_LOAD | (other << COMMAND_KEY_SLOT));
    step_until(is_a, STAT_CMD_BUSY | STAT_TX_KEY_BUSY, STAT_TX_KEY_BUSY,
               "TX_KEY_BUSY with CMD_BUSY clear", status);
    if ((status & (STAT_CMD_BUSY | STAT_TX_KEY_BUSY)) == STAT_TX_KEY_BUSY) begin
      value = random_value();
      stage_key(is_a, value);
      expect_write_refused(is_a, REG_CMD, COMMAND_KEY_LOAD | (other << COMMAND_KEY_SLOT), 4'hF,
                           "(TX_KEY_BUSY)");
      expect_staging(is_a, 8'hFF, value, "after a load refused as TX_KEY_BUSY");
      rx_loaded[0] = value;
      reg_write(is_a, REG_CMD, COMMAND_KEY_LOAD | (1 << COMMAND_KEY_DIR));
      step_until(is_a, STAT_CMD_BUSY | STAT_RX_KEY_BUSY, STAT_RX_KEY_BUSY,
                 "RX_KEY_BUSY with CMD_BUSY clear", status);
      if ((status & (STAT_CMD_BUSY | STAT_RX_KEY_BUSY)) == STAT_RX_KEY_BUSY) begin
        value = random_value();
        stage_key(is_a, value);
        expect_write_refused(is_a, REG_CMD, COMMAND_KEY_LOAD | (1 << COMMAND_KEY_DIR) |
                             (1 << COMMAND_KEY_SLOT), 4'hF, "(RX_KEY_BUSY)");
        expect_staging(is_a, 8'hFF, value, "after a load refused as RX_KEY_BUSY");
      end
    end
    start_clk();
    await_slots(is_a, 4'b0111, "the key loads");

    // a ready receive slot is loaded again
    rx_loaded[0] = random_value();
    stage_key(is_a, rx_loaded[0]);
    command(is_a, COMMAND_KEY_LOAD | (1 << COMMAND_KEY_DIR), "a second load of receive slot 0");
    await_slots(is_a, 4'b0111, "a second load of receive slot 0");

    // the loaded values reach the bank
    command(is_a, COMMAND_SNAPSHOT, "a snapshot after the key loads");
    expect_bank(is_a, tx_loaded, rx_loaded, "after the key loads");
  endtask

  // Management resets of A alone. Keys, counters and the bank are kept, the registers return to
  // their reset values, and each reset has a few transfers on exact edges after its release.
  task automatic management_resets();
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] rdata[$];
    bit refused[$];
    probe_t probes[$];
    bit err;
    logic [31:0] slots_before;

    get_status(1, slots_before);
    slots_before &= STAT_SLOT_READY;
    reg_write(1, REG_TX_AID, 32'h1234_5678);
    reg_write(1, REG_LOF_THR, 32'h0003_0004);
    reg_write(1, REG_IRQ_EN, ALM_OOF);
    stage_key(1, 64'h0123_4567_89AB_CDEF);
    reg_write(1, REG_TTI_ADDR, (7 << TTI_ADDR_LAYER) | 1);
    command(1, COMMAND_TTI_READ, "a trace read before the management reset");
    expect_read(1, REG_TTI_RDATA, 32'h5A, "before the management reset");
    foreach (TCM_RW_REGS[i]) reg_write(1, TCM_RW_REGS[i], tcm_safe(TCM_RW_REGS[i], rw_mask(
                                       TCM_RW_REGS[i])));
    await_idle(1, "the configuration before the management reset");
    regs_check(tb_otne.a_irq === 1'b1, "A: irq low with OOF enabled");

    // 1: a zeroize while presetn is asserted, then edges 1, 3 and 5
    assert_reset(1, 1);
    regs_check(tb_otne.a_irq === 1'b0, "A: irq high during the management reset");
    reg_access(1, 1, REG_CMD, COMMAND_ZEROIZE, value, err);
    regs_check(err, "A: zeroize during the management reset answered without pslverr");
    probes = {probe(0, REG_ID, 0), probe(0, REG_LOF_THR, 0), probe(0, REG_TX_CTR0_LO, 0)};
    release_with_probes(1, 1, 1, probes, rdata, refused);
    expect_probe("management reset", 1, probes[0], rdata[0], refused[0], 1, '1, 0);
    expect_probe("management reset", 3, probes[1], rdata[1], refused[1], 0, '1, RESET_THR);
    expect_probe("management reset", 5, probes[2], rdata[2], refused[2], 0, '1,
                 tx_loaded[0][31:0]);
    await_idle(1, "the end of the management reset");
    check_management_reset(slots_before);

    // 2: edges 2, 4 and 6
    reg_write(1, REG_TX_AID, 32'h1234_5678);
    await_idle(1, "a configuration write");
    assert_reset(1, 1);
    probes = {
        probe(1, REG_TX_AID, 32'h5555_AAAA),
        probe(1, REG_CMD, COMMAND_ZEROIZE),
        probe(0, REG_STATUS, 0)
    };
    release_with_probes(1, 1, 2, probes, rdata, refused);
    expect_probe("management reset", 2, probes[0], rdata[0], refused[0], 1, 0, 0);
    expect_probe("management reset", 4, probes[1], rdata[1], refused[1], 1, 0, 0);
    expect_probe("management reset", 6, probes[2], rdata[2], refused[2], 0, '1,
                 STAT_IDLE | slots_before);
    check_management_reset(slots_before);

    // 3: edges 3, 5 and 7
    assert_reset(1, 1);
    probes = {probe(0, REG_STATUS, 0), probe(0, REG_STATUS, 0), probe(0, REG_CNT_FIRST, 0)};
    release_with_probes(1, 1, 3, probes, rdata, refused);
    expect_probe("management reset", 3, probes[0], rdata[0], refused[0], 0,
                 ~(STAT_CMD_BUSY | STAT_CFG_BUSY), 0);
    expect_probe("management reset", 5, probes[1], rdata[1], refused[1], 0, '1,
                 STAT_IDLE | slots_before);
    expect_probe("management reset", 7, probes[2], rdata[2], refused[2], 0, '1, 0);

    // 4: edges 3 and 5, the counter bank and a command
    assert_reset(1, 1);
    probes = {probe(0, REG_CNT_FIRST, 0), probe(1, REG_CMD, COMMAND_SNAPSHOT)};
    release_with_probes(1, 1, 3, probes, rdata, refused);
    expect_probe("management reset", 3, probes[0], rdata[0], refused[0], 1, '1, 0);
    expect_probe("management reset", 5, probes[1], rdata[1], refused[1], 0, 0, 0);
    await_idle(1, "the snapshot after the management reset");
    expect_read(1, REG_RX_FLOOR0_LO, rx_loaded[0][31:0], "after the management reset");

    // 5: edges 4, 6 and 8
    assert_reset(1, 1);
    probes = {probe(0, REG_ALARM, 0), probe(1, REG_CMD, COMMAND_SNAPSHOT), probe(0, REG_ALARM, 0)};
    release_with_probes(1, 1, 4, probes, rdata, refused);
    expect_probe("management reset", 4, probes[0], rdata[0], refused[0], 0, '1, 0);
    expect_probe("management reset", 6, probes[1], rdata[1], refused[1], 0, 0, 0);
    expect_probe("management reset", 8, probes[2], rdata[2], refused[2], 0, '1, ALM_IDLE);
    await_idle(1, "the snapshot after the management reset");

    // 6: edges 4 and 6
    assert_reset(1, 1);
    probes = {probe(0, REG_TX_CTR0_LO, 0), probe(0, REG_TX_CTR0_LO, 0)};
    release_with_probes(1, 1, 4, probes, rdata, refused);
    expect_probe("management reset", 4, probes[0], rdata[0], refused[0], 1, '1, 0);
    expect_probe("management reset", 6, probes[1], rdata[1], refused[1], 0, '1,
                 tx_loaded[0][31:0]);
    await_idle(1, "the end of the management resets");
    check_management_reset(slots_before);

    // a zeroize held in flight across a management reset is carried out whole or not at all
    stop_clk();
    reg_write(1, REG_CMD, COMMAND_ZEROIZE);
    @(posedge tb_otne.pclk);
    tb_otne.a_management_reset = 1'b1;
    repeat (2) @(posedge tb_otne.pclk);
    start_clk();
    repeat (6) @(posedge tb_otne.pclk);
    tb_otne.a_management_reset = 1'b0;
    await_idle(1, "the management reset over a zeroize");
    get_status(1, status);
    regs_check((status & STAT_SLOT_READY) == 0 || (status & STAT_SLOT_READY) == slots_before,
               $sformatf("A: STATUS %08h after a management reset over a zeroize, slots were %08h",
                         status, slots_before));
    $display("A: a zeroize in flight across a management reset was %s",
             (status & STAT_SLOT_READY) == 0 ? "carried out" : "dropped");

    // Zeroize empties every slot, and the empty active slot takes a load again. The other slot
    // is loaded as soon as the busy bits clear, which can be before the first slot reads ready,
    // and both must end up ready.
    command(1, COMMAND_ZEROIZE, "zeroize with the slots loaded");
    await_slots(1, 4'b0000, "zeroize");
    stage_key(1, random_value());
    command(1, COMMAND_KEY_LOAD | (status[10] << COMMAND_KEY_SLOT),
            "a load of the active slot after zeroize");
    get_status(1, value);
    $display("A: STATUS %08h when the busy bits of the first load cleared", value);
    stage_key(1, random_value());
    command(1, COMMAND_KEY_LOAD | ((1 - status[10]) << COMMAND_KEY_SLOT),
            "a load of the other slot while the first one's hash key is made");
    await_slots(1, 4'b0011, "two transmit loads in a row");
  endtask

  task automatic check_management_reset(input logic [31:0] slots_before);
    check_reset_values_kept_bank(1, "after a management reset", slots_before);
  endtask

  // the register reset values with the datapath left as it was
  task automatic check_reset_values_kept_bank(input bit is_a, input string what,
                                              input logic [31:0] slots);
    logic [31:0] status;
    expect_read(is_a, REG_ID, RESET_ID, what);
    expect_read(is_a, REG_VERSION, RESET_VERSION, what);
    foreach (RW_REGS[i]) expect_read(is_a, RW_REGS[i], rw_reset(RW_REGS[i]), what);
    get_status(is_a, status);
    regs_check(status == (STAT_IDLE | slots), $sformatf(
               "%s: STATUS %08h %s, expected %08h (no handoff, slots kept, staging cleared)",
               side(is_a), status, what, STAT_IDLE | slots));
    expect_read(is_a, REG_LANE_LOCK, 32'h0, what);
    expect_read(is_a, REG_ALARM, ALM_IDLE, what);
    expect_read_refused(is_a, REG_CMD, what);
    expect_read_refused(is_a, REG_INJECT, what);
    for (int k = 0; k < 8; k++) expect_read_refused(is_a, REG_KEY0 + 4 * k, what);
    expect_bank(is_a, tx_loaded, rx_loaded, what);
    expect_tcm_space_zero(is_a, 0, what);
    expect_channel_reset(is_a, what);
  endtask

  // Sticky alarms, their clear and the interrupt on the transmit delay buffer's error counts,
  // with A's client running and nothing arriving at A's line input
  task automatic alarms_and_irq();
    logic [31:0] alarm;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] unused;
    bit err;

    tb_otne.u_gen_a.start($urandom());
    reg_write(1, REG_ALARM, 32'hFFFF_FFFF);
    reg_read(1, REG_ALARM, alarm);
    regs_check((alarm & ALM_IDLE) == ALM_IDLE && (alarm & (ALM_STX_SINGLE | ALM_STX_DOUBLE)) == 0 &&
               alarm[31:28] == 0, $sformatf("A: ALARM %08h after clearing every bit", alarm));
    command(1, COMMAND_SNAPSHOT_CLEAR, "a clearing snapshot before the injections");

    // single error with the reserved bits of INJECT set
    reg_write(1, REG_INJECT, INJ_STX_SINGLE | 32'hFF00_0000);
    await_idle(1, "the single error injection");
    for (int i = 0; i < 200 && !alarm[24]; i++) reg_read(1, REG_ALARM, alarm);
    regs_check(alarm[24] && !alarm[25], $sformatf("A: ALARM %08h after a single error injection",
                                                  alarm));
    reg_write(1, REG_INJECT, INJ_STX_DOUBLE);
    await_idle(1, "the double error injection");
    for (int i = 0; i < 200 && !alarm[25]; i++) reg_read(1, REG_ALARM, alarm);
    regs_check(alarm[24] && alarm[25], $sformatf("A: ALARM %08h after a double error injection",
                                                 alarm));

    // one count each, then zero after the clearing snapshot
    command(1, COMMAND_SNAPSHOT_CLEAR, "a clearing snapshot after the injections");
    expect_read(1, REG_CNT_STX_ECC_CORR, 1, "after one single error");
    expect_read(1, REG_CNT_STX_ECC_UNCORR, 1, "after one double error");
    command(1, COMMAND_SNAPSHOT, "a snapshot after the clearing one");
    expect_read(1, REG_CNT_STX_ECC_CORR, 0, "after the clearing snapshot");
    expect_read(1, REG_CNT_STX_ECC_UNCORR, 0, "after the clearing snapshot");

    // write one to clear, bit by bit, and the defects stay while they last
    reg_read(1, REG_ALARM, alarm);
    reg_write(1, REG_ALARM, 32'h0);
    reg_read(1, REG_ALARM, value);
    regs_check((value & alarm) == alarm, $sformatf("A: ALARM %08h after writing zero, was %08h",
                                                   value, alarm));
    expect_write_refused(1, REG_ALARM, 32'hFFFF_FFFF, 4'b0111, "(partial strobe)");
    reg_read(1, REG_ALARM, value);
    regs_check((value & alarm) == alarm, $sformatf(
               "A: ALARM %08h after a partial-strobe clear, was %08h", value, alarm));
    reg_write(1, REG_ALARM, ALM_STX_SINGLE | ALM_IDLE);
    reg_read(1, REG_ALARM, value);
    regs_check((value & (ALM_STX_SINGLE | ALM_STX_DOUBLE | ALM_IDLE)) == (ALM_STX_DOUBLE | ALM_IDLE) &&
               (value & alarm) == (alarm & ~ALM_STX_SINGLE), $sformatf(
               "A: ALARM %08h after clearing bit 24 and the defects, was %08h", value, alarm));

    // the interrupt follows ALARM & IRQ_EN one pclk cycle later
    check_irq_write(REG_IRQ_EN, ALM_STX_SINGLE, 0, "IRQ_EN on a cleared bit");
    check_irq_write(REG_IRQ_EN, ALM_STX_DOUBLE, 1, "IRQ_EN on a set bit");
    check_irq_write(REG_ALARM, ALM_STX_SINGLE, 1, "a clear of another bit");
    check_irq_write(REG_ALARM, ALM_STX_DOUBLE, 0, "a clear of the enabled bit");
    check_irq_write(REG_IRQ_EN, ALM_OOF, 1, "IRQ_EN on a lasting defect");
    check_irq_write(REG_ALARM, ALM_OOF, 1, "a clear of a lasting defect");
    check_irq_write(REG_IRQ_EN, 32'h0, 0, "IRQ_EN cleared");
    reg_read(1, REG_ALARM, value);
    regs_check((value & ALM_IDLE) == ALM_IDLE && (value & (ALM_STX_SINGLE | ALM_STX_DOUBLE)) == 0,
               $sformatf(
               "A: ALARM %08h at the end of the interrupt checks", value));

    // one more single error left set for the datapath reset
    reg_write(1, REG_INJECT, INJ_STX_SINGLE);
    await_idle(1, "the last injection");
    for (int i = 0; i < 200 && !value[24]; i++) reg_read(1, REG_ALARM, value);
    regs_check(value[24], $sformatf("A: ALARM %08h after the last injection", value));
    tb_otne.u_gen_a.running = 0;
    repeat (2 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
  endtask

  // a write completing on edge e, then irq unchanged until edge e+1 and as wanted after it
  task automatic check_irq_write(input logic [11:0] addr, input logic [31:0] value, input bit want,
                                 input string what);
    logic [31:0] unused;
    bit err;
    logic irq_before;
    logic irq_first;
    logic irq_second;
    logic irq_later;
    irq_before = tb_otne.a_irq;
    @(posedge tb_otne.pclk);
    apb_raw(1, 1, addr, value, 4'hF, 3'b000, unused, err);
    regs_check(!err, $sformatf("A: write of %08h to %03h refused", value, addr));
    @(negedge tb_otne.pclk);
    irq_first = tb_otne.a_irq;
    @(negedge tb_otne.pclk);
    irq_second = tb_otne.a_irq;
    repeat (2) @(negedge tb_otne.pclk);
    irq_later = tb_otne.a_irq;
    regs_check(irq_first === irq_before && irq_second === want && irq_later === want, $sformatf(
               "A: irq %b before %s, then %b, %b and %b in the three pclk cycles from its edge, expected %b %b %b",
               irq_before, what, irq_first, irq_second, irq_later, irq_before, want, want));
  endtask

  // Datapath resets of A alone. Configuration, staging, ALARM and IRQ_EN are kept, keys, counters
  // and the bank are cleared, and the bank and commands wait for DP_READY.
  task automatic datapath_resets();
    logic [31:0] written[9];
    logic [31:0] tcm_written[12];
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] alarm;
    logic [31:0] rdata[$];
    bit refused[$];
    probe_t probes[$];
    logic [31:0] ctrl = 32'h0000_0105;
    longint unsigned staged = random_value();

    // every RW register away from its reset value
    foreach (RW_REGS[i]) written[i] = $urandom() & rw_mask(RW_REGS[i]);
    written[0] = ctrl;
    written[6] = staged[31:0];
    written[7] = staged[63:32];
    written[8] = ALM_STX_SINGLE;
    foreach (RW_REGS[i]) reg_write(1, RW_REGS[i], written[i]);
    for (int k = 0; k < 4; k++) reg_write(1, REG_KEY0 + 4 * k, $urandom());
    reg_write(1, REG_TTI_ADDR, (7 << TTI_ADDR_LAYER) | 1);
    command(1, COMMAND_TTI_READ, "a trace read before the datapath reset");
    foreach (TCM_RW_REGS[i]) begin
      tcm_written[i] = tcm_safe(TCM_RW_REGS[i], $urandom() & rw_mask(TCM_RW_REGS[i]));
      reg_write(1, TCM_RW_REGS[i], tcm_written[i]);
    end
    await_idle(1, "the configuration before the datapath reset");
    reg_read(1, REG_ALARM, alarm);
    regs_check(tb_otne.a_irq === 1'b1, "A: irq low with a set alarm enabled");

    // during the reset
    assert_reset(1, 0);
    get_status(1, status);
    regs_check((status & (STAT_DATAPATH | STAT_DP_READY | STAT_CMD_BUSY | STAT_KEY_STAGED)) ==
               32'h0F00_0000, $sformatf("A: STATUS %08h during the datapath reset", status));
    expect_read(1, REG_LANE_LOCK, 32'h0, "during the datapath reset");
    foreach (RW_REGS[i]) expect_read(1, RW_REGS[i], written[i], "during the datapath reset");
    expect_staging(1, 8'h0F, staged, "during the datapath reset");
    reg_read(1, REG_ALARM, value);
    regs_check(value == alarm, $sformatf(
               "A: ALARM %08h during the datapath reset, %08h before", value, alarm));
    regs_check(tb_otne.a_irq === 1'b1, "A: irq low during the datapath reset");
    expect_read_refused(1, REG_CNT_FIRST, "(DP_READY clear)");
    expect_read_refused(1, REG_TX_CTR0_LO, "(DP_READY clear)");
    expect_read_refused(1, REG_TCM_CNT_FIRST, "(DP_READY clear)");
    expect_read_refused(1, REG_TCM_CNT_LAST, "(DP_READY clear)");
    foreach (TCM_RW_REGS[i])
    expect_read(1, TCM_RW_REGS[i], tcm_written[i], "during the datapath reset");
    expect_read(1, REG_TTI_RDATA, 32'h5A, "during the datapath reset");
    for (logic [11:0] a = REG_TTI_STATUS; a <= REG_DM_RESULT6; a += 4)
    if (reg_kind(a) == REG_RO) expect_read(1, a, 32'h0, "during the datapath reset");
    expect_write_refused(1, REG_CMD, COMMAND_SNAPSHOT, 4'hF, "(DP_READY clear)");
    expect_write_refused(1, REG_INJECT, INJ_STX_SINGLE, 4'hF, "(DP_READY clear)");
    expect_write_refused(1, REG_INJECT, INJ_KEX_ALL, 4'hF, "(DP_READY clear)");
    reg_write(1, REG_ALARM, 32'hFFFF_FFFF);
    expect_read(1, REG_ALARM, 32'h0, "cleared during the datapath reset");
    regs_check(tb_otne.a_irq === 1'b0, "A: irq high after ALARM was cleared");

    // 1: edges 1, 3, 5 and 7
    probes = {
        probe(0, REG_STATUS, 0),
        probe(0, REG_CTRL, 0),
        probe(0, REG_CNT_STX_ECC_CORR, 0),
        probe(0, REG_STATUS, 0)
    };
    release_with_probes(1, 0, 1, probes, rdata, refused);
    expect_probe("datapath reset", 1, probes[0], rdata[0], refused[0], 0, STAT_DATAPATH |
                 STAT_DP_READY | STAT_CFG_BUSY | STAT_KEY_STAGED, STAT_CFG_BUSY | 32'h0F00_0000);
    expect_probe("datapath reset", 3, probes[1], rdata[1], refused[1], 0, '1, ctrl);
    expect_probe("datapath reset", 5, probes[2], rdata[2], refused[2], 0, '1, 0);
    expect_probe("datapath reset", 7, probes[3], rdata[3], refused[3], 0, STAT_DP_READY |
                 STAT_CFG_BUSY | STAT_CMD_BUSY | STAT_SLOT_READY, STAT_DP_READY | STAT_CFG_BUSY);
    await_idle(1, "the handoff after the datapath reset");
    foreach (RW_REGS[i]) expect_read(1, RW_REGS[i], written[i], "after the datapath reset");
    foreach (TCM_RW_REGS[i])
    expect_read(1, TCM_RW_REGS[i], tcm_written[i], "after the datapath reset");
    expect_read(1, REG_TTI_RDATA, 32'h5A, "after the datapath reset");
    expect_staging(1, 8'h0F, staged, "after the datapath reset");
    reg_read(1, REG_ALARM, value);
    regs_check(value == ALM_IDLE, $sformatf(
               "A: ALARM %08h after the datapath reset, the idle defects only", value));

    // 2: over a key load held in flight, which is aborted and has already cleared the staging,
    // then edges 2, 4 and 6
    stage_key(1, staged);
    stop_clk();
    reg_write(1, REG_CMD, COMMAND_KEY_LOAD);
    get_status(1, status);
    regs_check((status & (STAT_CMD_BUSY | STAT_KEY_STAGED)) == STAT_CMD_BUSY, $sformatf(
               "A: STATUS %08h with a key load in flight", status));
    @(posedge tb_otne.pclk);
    tb_otne.a_datapath_reset = 1'b1;
    start_clk();
    repeat (6) @(posedge tb_otne.pclk);
    get_status(1, status);
    regs_check((status & (STAT_CMD_BUSY | STAT_DP_READY | STAT_KEY_STAGED)) == 0, $sformatf(
               "A: STATUS %08h after a datapath reset over a key load", status));
    expect_staging(1, 8'h00, 0, "after a datapath reset over a key load");
    probes = {
        probe(0, REG_CNT_FIRST, 0),
        probe(0, REG_TX_CTR0_LO, 0),
        probe(1, REG_CMD, COMMAND_SNAPSHOT)
    };
    release_with_probes(1, 0, 2, probes, rdata, refused);
    expect_probe("datapath reset", 2, probes[0], rdata[0], refused[0], 1, '1, 0);
    // DP_READY sets on edge 3 or 4, so the read on edge 4 may still be refused. It reads zero
    // either way, because a refused read returns zero and the bank has been cleared.
    expect_probe("datapath reset", 4, probes[1], rdata[1], refused[1], refused[1], '1, 0);
    expect_probe("datapath reset", 6, probes[2], rdata[2], refused[2], 0, 0, 0);
    await_idle(1, "the snapshot after the datapath reset");
    get_status(1, status);
    regs_check((status & ~STAT_KEY_STAGED) == STAT_IDLE, $sformatf(
               "A: STATUS %08h after the datapath reset, key slots must be empty", status));
    expect_bank(1, '{0, 0}, '{0, 0}, "after the datapath reset");
    tx_loaded = '{0, 0};
    rx_loaded = '{0, 0};
  endtask

  // STATUS on edges 3 and 4 after a management reset alone: the reset value with both busy bits
  // set, because the block waits there to see both acknowledges low
  task automatic presetn_status();
    logic [31:0] rdata[$];
    bit refused[$];
    probe_t probes[$];
    for (int first_edge = 3; first_edge <= 4; first_edge++) begin
      assert_reset(1, 1);
      probes = {probe(0, REG_STATUS, 0)};
      release_with_probes(1, 1, first_edge, probes, rdata, refused);
      expect_probe("management reset", first_edge, probes[0], rdata[0], refused[0], 0, '1,
                   STAT_CMD_BUSY | STAT_CFG_BUSY);
      await_idle(1, "the end of the management reset");
    end
  endtask

  // pready stays high on every pclk cycle, in reset as well
  int pready_low = 0;

  task automatic watch_pready();
    forever begin
      @(negedge tb_otne.pclk);
      if (tb_otne.a_pready !== 1'b1 || tb_otne.b_pready !== 1'b1) begin
        pready_low++;
        if (pready_low <= 3)
          fail($sformatf("pready low (A %b, B %b) at cycle %0d", tb_otne.a_pready,
                         tb_otne.b_pready, tb_otne.cycle));
      end
    end
  endtask

  task automatic registers_test();
    int checks_before;
    int channel_checks;
    realtime edge_time;
    fork
      watch_pready();
    join_none
    @(posedge tb_otne.pclk);
    edge_time = $realtime;
    @(posedge tb_otne.pclk);
    pclk_period = $realtime - edge_time;
    power_on();
    if (test == "regs-presetn-status") begin
      presetn_status();
    end else begin
      fork
        address_scan(1);
        address_scan(0);
      join
      fork
        read_write(1);
        read_write(0);
      join
      checks_before = regs_checks;
      fork
        tcm_space_read_write(1);
        tcm_space_read_write(0);
      join
      fork
        tcm_space_commands(1);
        tcm_space_commands(0);
      join
      $display("%0d checks of the TCM and trail trace registers on both instances",
               regs_checks - checks_before);
      checks_before = regs_checks;
      fork
        channel_read_write(1);
        channel_read_write(0);
      join
      fork
        channel_commands(1);
        channel_commands(0);
      join
      channel_checks = regs_checks - checks_before;
      staging_and_commands(1);
      key_loads(1);
      management_resets();
      alarms_and_irq();
      datapath_resets();
      checks_before = regs_checks;
      fork
        channel_resets(1);
        channel_resets(0);
      join
      channel_checks += regs_checks - checks_before;
      $display("%0d checks of the channel registers, commands and resets on both instances",
               channel_checks);
    end
    $display("%0d register checks and %0d errors, %0d errors elsewhere in the testbench, %0d clk cycles",
             regs_checks, errors, total_errors() - errors, tb_otne.cycle);
    if (total_errors() == 0) begin
      $display("KD-PASS tb_otne %s: %0d checks of the register map and the access rules passed",
               test, regs_checks);
    end else begin
      $display("KD-FAIL tb_otne %s: %0d errors", test, total_errors());
    end
  endtask
