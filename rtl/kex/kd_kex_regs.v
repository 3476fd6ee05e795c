// Register window of the channel. Decode, read data and refusals are
// combinational in the access cycle, so the slave keeps zero wait states,
// and a refused access changes nothing but the REFUSED count of a refused
// send or data-port write. It also holds the enables, the identifiers and
// the sticky alarms with their interrupt.
module kd_kex_regs (
    clk,
    rst_n,
    reg_req,
    reg_write,
    reg_addr,
    reg_wdata,
    reg_strb,
    reg_rdata,
    reg_err,
    tx_en,
    rx_en,
    tx_id,
    rx_id,
    send_acc,
    send_len,
    send_type,
    txd_acc,
    rxd_acc,
    release_acc,
    zero_cmd,
    ev_refused,
    zero_busy,
    fill_valid,
    fill_slot,
    fill_words,
    tx_committed,
    rd_valid,
    rx_count,
    rd_damaged,
    tx_key_valid,
    rx_key_valid,
    tx_key_busy,
    rx_key_busy,
    engine_busy,
    on_wire,
    line_ready,
    rd_type,
    rd_len,
    rd_seq,
    rd_word,
    tx_seq,
    rx_floor,
    tx_states,
    rx_states,
    bank_sel,
    bank_rdata,
    alarm_set,
    irq
);

  `include "kd_kex.vh"

  input wire clk;
  input wire rst_n;
  // access
  input wire reg_req;
  input wire reg_write;
  input wire [KD_KEX_ADDR_W-1:0] reg_addr;
  input wire [31:0] reg_wdata;
  input wire [3:0] reg_strb;
  output reg [31:0] reg_rdata;
  output reg reg_err;
  // configuration
  output wire tx_en;
  output wire rx_en;
  output reg [KD_KEX_ID_W-1:0] tx_id;
  output reg [KD_KEX_ID_W-1:0] rx_id;
  // commands, each in the accepted access cycle
  output wire send_acc;
  output wire [KD_KEX_LEN_W-1:0] send_len;
  output wire [7:0] send_type;
  output wire txd_acc;
  output wire rxd_acc;
  output wire release_acc;
  output wire zero_cmd;
  output wire ev_refused;
  // state for refusals and reads
  input wire zero_busy;
  input wire fill_valid;
  input wire [KD_KEX_SLOT_W-1:0] fill_slot;
  input wire [KD_KEX_WORD_W:0] fill_words;
  input wire [2:0] tx_committed;
  input wire rd_valid;
  input wire [2:0] rx_count;
  input wire rd_damaged;
  input wire tx_key_valid;
  input wire rx_key_valid;
  input wire tx_key_busy;
  input wire rx_key_busy;
  input wire engine_busy;
  input wire on_wire;
  input wire line_ready;
  input wire [7:0] rd_type;
  input wire [KD_KEX_LEN_W-1:0] rd_len;
  input wire [KD_KEX_SEQ_W-1:0] rd_seq;
  input wire [31:0] rd_word;
  input wire [KD_KEX_SEQ_W-1:0] tx_seq;
  input wire [KD_KEX_SEQ_W-1:0] rx_floor;
  input wire [KD_KEX_STATE_W*KD_KEX_SLOTS_N-1:0] tx_states;
  input wire [KD_KEX_STATE_W*KD_KEX_SLOTS_N-1:0] rx_states;
  // counters and alarms
  output wire [3:0] bank_sel;
  input wire [KD_KEX_CNT_W-1:0] bank_rdata;
  input wire [KD_KEX_AL_W-1:0] alarm_set;
  output reg irq;

  localparam [KD_KEX_WORD_W:0] SLOT_WORDS = KD_KEX_SLOT_ROWS;
  localparam [KD_KEX_LEN_W-1:0] LEN_MAX = KD_KEX_MAX_LEN;

  reg [1:0] ctrl_q;
  reg [KD_KEX_AL_W-1:0] alarm_q;
  reg [KD_KEX_AL_W-1:0] irq_en_q;

  // decode
  wire sel_ctrl = (reg_addr == KD_KEX_CTRL);
  wire sel_tx_id = (reg_addr == KD_KEX_TX_ID);
  wire sel_rx_id = (reg_addr == KD_KEX_RX_ID);
  wire sel_cmd = (reg_addr == KD_KEX_CMD);
  wire sel_send = (reg_addr == KD_KEX_SEND);
  wire sel_tx_data = (reg_addr == KD_KEX_TX_DATA);
  wire sel_rx_data = (reg_addr == KD_KEX_RX_DATA);
  wire sel_status = (reg_addr == KD_KEX_STATUS);
  wire sel_rx_info = (reg_addr == KD_KEX_RX_INFO);
  wire sel_rx_seq_lo = (reg_addr == KD_KEX_RX_SEQ_LO);
  wire sel_rx_seq_hi = (reg_addr == KD_KEX_RX_SEQ_HI);
  wire sel_tx_seq_lo = (reg_addr == KD_KEX_TX_SEQ_LO);
  wire sel_tx_seq_hi = (reg_addr == KD_KEX_TX_SEQ_HI);
  wire sel_floor_lo = (reg_addr == KD_KEX_RX_FLOOR_LO);
  wire sel_floor_hi = (reg_addr == KD_KEX_RX_FLOOR_HI);
  wire sel_slots = (reg_addr == KD_KEX_SLOTS);
  wire sel_alarm = (reg_addr == KD_KEX_ALARM);
  wire sel_irq_en = (reg_addr == KD_KEX_IRQ_EN);
  wire sel_cnt = (reg_addr[7:6] == KD_KEX_CNT_BASE[7:6]);

  wire sel_readable = sel_ctrl || sel_tx_id || sel_rx_id || sel_rx_data || sel_status ||
      sel_rx_info || sel_rx_seq_lo || sel_rx_seq_hi || sel_tx_seq_lo || sel_tx_seq_hi ||
      sel_floor_lo || sel_floor_hi || sel_slots || sel_alarm || sel_irq_en || sel_cnt;
  wire sel_writable = sel_ctrl || sel_tx_id || sel_rx_id || sel_cmd || sel_send || sel_tx_data ||
      sel_alarm || sel_irq_en;

  assign bank_sel = reg_addr[5:2];

  // command checks
  wire strb_ok = (reg_strb == 4'hF);
  // with both bits set, zeroize acts alone
  wire cmd_zeroize = reg_wdata[KD_KEX_CMD_ZEROIZE];
  wire cmd_release = reg_wdata[KD_KEX_CMD_RELEASE] && !cmd_zeroize;
  wire cmd_refused = !(cmd_zeroize || (cmd_release && rd_valid));

  wire [KD_KEX_LEN_W-1:0] len_field = reg_wdata[KD_KEX_SEND_LEN+:KD_KEX_LEN_W];
  wire [KD_KEX_LEN_W-1:0] fill_bytes = {fill_words, 2'b00};
  wire send_refused = !fill_valid || zero_busy || (len_field == {KD_KEX_LEN_W{1'b0}}) ||
      (len_field > LEN_MAX) || (len_field > fill_bytes) || !tx_key_valid || tx_key_busy ||
      (&tx_seq);
  wire data_refused = !fill_valid || zero_busy || (fill_words == SLOT_WORDS);

  always @(*) begin
    if (!reg_write) begin
      reg_err = !sel_readable || (sel_rx_data && !rd_valid);
    end else begin
      reg_err = !sel_writable || !strb_ok || (sel_cmd && cmd_refused) ||
          (sel_send && send_refused) || (sel_tx_data && data_refused);
    end
  end

  wire wr_ok = reg_req && reg_write && !reg_err;
  wire rd_ok = reg_req && !reg_write && !reg_err;

  assign send_acc    = wr_ok && sel_send;
  assign send_len    = len_field;
  assign send_type   = reg_wdata[KD_KEX_SEND_TYPE+:8];
  assign txd_acc     = wr_ok && sel_tx_data;
  assign rxd_acc     = rd_ok && sel_rx_data;
  assign release_acc = wr_ok && sel_cmd && cmd_release;
  assign zero_cmd    = wr_ok && sel_cmd && cmd_zeroize;
  assign ev_refused  = reg_req && reg_write && reg_err && (sel_send || sel_tx_data);

  // read data
  wire [31:0] status_word = {
    11'd0,
    line_ready,
    on_wire,
    engine_busy,
    zero_busy,
    rx_key_busy,
    tx_key_busy,
    rx_key_valid,
    tx_key_valid,
    rd_damaged,
    rx_count,
    rd_valid,
    1'b0,
    tx_committed,
    1'b0,
    fill_slot & {KD_KEX_SLOT_W{fill_valid}},
    fill_valid
  };
  wire [31:0] info_word = {rd_valid, 7'd0, rd_type, 7'd0, rd_len};
  // one nibble a slot, transmit slots in the low half
  reg [31:0] slots_word;
  integer slot;

  always @(*) begin
    slots_word = 32'd0;
    for (slot = 0; slot < KD_KEX_SLOTS_N; slot = slot + 1) begin
      slots_word[KD_KEX_SLOTS_TX+4*slot+:KD_KEX_STATE_W] = tx_states[KD_KEX_STATE_W*slot+:KD_KEX_STATE_W];
      slots_word[KD_KEX_SLOTS_RX+4*slot+:KD_KEX_STATE_W] = rx_states[KD_KEX_STATE_W*slot+:KD_KEX_STATE_W];
    end
  end

  always @(*) begin
    reg_rdata = 32'd0;
    if (rd_ok) begin
      case (1'b1)
        sel_ctrl: reg_rdata = {30'd0, ctrl_q};
        sel_tx_id: reg_rdata = tx_id;
        sel_rx_id: reg_rdata = rx_id;
        sel_rx_data: reg_rdata = rd_word;
        sel_status: reg_rdata = status_word;
        sel_rx_info: reg_rdata = info_word;
        sel_rx_seq_lo: reg_rdata = rd_seq[31:0];
        sel_rx_seq_hi: reg_rdata = rd_seq[63:32];
        sel_tx_seq_lo: reg_rdata = tx_seq[31:0];
        sel_tx_seq_hi: reg_rdata = tx_seq[63:32];
        sel_floor_lo: reg_rdata = rx_floor[31:0];
        sel_floor_hi: reg_rdata = rx_floor[63:32];
        sel_slots: reg_rdata = slots_word;
        sel_alarm: reg_rdata = {{(32 - KD_KEX_AL_W) {1'b0}}, alarm_q};
        sel_irq_en: reg_rdata = {{(32 - KD_KEX_AL_W) {1'b0}}, irq_en_q};
        sel_cnt: reg_rdata = bank_rdata;
        default: reg_rdata = 32'd0;
      endcase
    end
  end

  // configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q   <= 2'd0;
      tx_id    <= {KD_KEX_ID_W{1'b0}};
      rx_id    <= {KD_KEX_ID_W{1'b0}};
      irq_en_q <= {KD_KEX_AL_W{1'b0}};
    end else if (wr_ok) begin
      if (sel_ctrl) ctrl_q <= reg_wdata[1:0] & KD_KEX_CTRL_MASK[1:0];
      if (sel_tx_id) tx_id <= reg_wdata;
      if (sel_rx_id) rx_id <= reg_wdata;
      if (sel_irq_en) irq_en_q <= reg_wdata[KD_KEX_AL_W-1:0];
    end
  end

  assign tx_en = ctrl_q[KD_KEX_CTRL_TX_EN];
  assign rx_en = ctrl_q[KD_KEX_CTRL_RX_EN];

  // sticky alarms, an event in the clearing cycle stays set
  wire [KD_KEX_AL_W-1:0] alarm_clear = (wr_ok && sel_alarm) ? reg_wdata[KD_KEX_AL_W-1:0] :
      {KD_KEX_AL_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alarm_q <= {KD_KEX_AL_W{1'b0}};
      irq     <= 1'b0;
    end else begin
      alarm_q <= (alarm_q & ~alarm_clear) | alarm_set;
      irq     <= |(alarm_q & irq_en_q);
    end
  end

endmodule
