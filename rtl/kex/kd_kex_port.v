// Data ports of the slot RAMs. A transmit data write waits in a register
// until the port is free, which is at most one framer read away. A receive
// data read returns the prefetch register and starts the next prefetch in
// the same cycle, so the word is there by the next access. A slot becomes
// the read slot only once its word 0 is in the prefetch register, except
// after a release, where the next slot's word 0 is asked for in the
// release cycle and arrives within two cycles.
module kd_kex_port (
    clk,
    rst_n,
    stop,
    txd_acc,
    txd_data,
    fill_slot,
    fill_words,
    txm_req,
    txm_row,
    txm_wdata,
    txm_gnt,
    rxd_acc,
    release_acc,
    head_valid,
    head_slot,
    order_valid,
    order_slot,
    rd_len,
    take,
    take_slot,
    rxm_req,
    rxm_row,
    rxm_gnt,
    rxm_rvalid,
    rxm_rdata,
    rxm_rdouble,
    rd_valid,
    rd_slot,
    rd_damaged,
    rd_word,
    rd_ready
);

  `include "kd_kex.vh"

  input wire clk;
  input wire rst_n;
  input wire stop;
  // transmit data writes into the fill slot
  input wire txd_acc;
  input wire [31:0] txd_data;
  input wire [KD_KEX_SLOT_W-1:0] fill_slot;
  input wire [KD_KEX_WORD_W-1:0] fill_words;
  output wire txm_req;
  output reg [KD_KEX_ROW_W-1:0] txm_row;
  output reg [31:0] txm_wdata;
  input wire txm_gnt;
  // receive data reads
  input wire rxd_acc;
  input wire release_acc;
  input wire head_valid;
  input wire [KD_KEX_SLOT_W-1:0] head_slot;
  input wire order_valid;
  input wire [KD_KEX_SLOT_W-1:0] order_slot;
  input wire [KD_KEX_LEN_W-1:0] rd_len;
  output wire take;
  output wire [KD_KEX_SLOT_W-1:0] take_slot;
  output wire rxm_req;
  output wire [KD_KEX_ROW_W-1:0] rxm_row;
  input wire rxm_gnt;
  input wire rxm_rvalid;
  input wire [31:0] rxm_rdata;
  input wire rxm_rdouble;
  output reg rd_valid;
  output reg [KD_KEX_SLOT_W-1:0] rd_slot;
  output reg rd_damaged;
  output wire [31:0] rd_word;
  output wire rd_ready;

  localparam SW = KD_KEX_SLOT_W;
  localparam PW = KD_KEX_WORD_W + 1;

  // transmit data port
  reg txm_pend;
  assign txm_req = txm_pend && !stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txm_pend  <= 1'b0;
      txm_row   <= {KD_KEX_ROW_W{1'b0}};
      txm_wdata <= 32'd0;
    end else if (stop) begin
      txm_pend <= 1'b0;
    end else if (txd_acc) begin
      txm_pend  <= 1'b1;
      txm_row   <= {fill_slot, fill_words};
      txm_wdata <= txd_data;
    end else if (txm_gnt) begin
      txm_pend <= 1'b0;
    end
  end

  // receive prefetch: pf_word is the word the next read returns
  reg [PW-1:0] pf_word;
  reg pf_req;
  reg pf_wait;
  reg pf_ready;
  reg [31:0] pf_data;
  reg arm_wait;
  reg [SW-1:0] arm_slot;

  wire [PW-1:0] rd_words = rd_len[KD_KEX_LEN_W-1:2] + {{(PW - 1) {1'b0}}, |rd_len[1:0]};
  wire [PW-1:0] pf_word_next = pf_word + {{(PW - 1) {1'b0}}, !pf_word[PW-1]};
  wire pf_now = rxd_acc && (pf_word_next < rd_words);
  wire pf_arrive = pf_wait && rxm_rvalid;

  // a new read slot after a release, or the first one once its word 0 is in
  wire switch_now = release_acc && head_valid && !stop;
  wire arm_req = !rd_valid && !arm_wait && order_valid && !stop;
  wire arm_arrive = arm_wait && rxm_rvalid && !stop;

  assign take      = switch_now || arm_arrive;
  assign take_slot = switch_now ? head_slot : arm_slot;

  reg [KD_KEX_WORD_W-1:0] fetch_word;
  reg [SW-1:0] fetch_slot;

  always @(*) begin
    fetch_slot = rd_slot;
    fetch_word = pf_word[KD_KEX_WORD_W-1:0];
    if (switch_now) begin
      fetch_slot = head_slot;
      fetch_word = {KD_KEX_WORD_W{1'b0}};
    end else if (arm_req) begin
      fetch_slot = order_slot;
      fetch_word = {KD_KEX_WORD_W{1'b0}};
    end else if (pf_now) begin
      fetch_word = pf_word_next[KD_KEX_WORD_W-1:0];
    end
  end

  wire fetch_rd = switch_now || pf_now || (pf_req && rd_valid && !release_acc);
  assign rxm_req = !stop && (fetch_rd || arm_req);
  assign rxm_row = {fetch_slot, fetch_word};

  // Reads past the last word return zero, and the bytes of the last word past
  // the length, which the engine leaves undefined, read zero as well.
  reg [31:0] last_mask;

  always @(*) begin
    case (rd_len[1:0])
      2'd1: last_mask = 32'hFF00_0000;
      2'd2: last_mask = 32'hFFFF_0000;
      2'd3: last_mask = 32'hFFFF_FF00;
      default: last_mask = 32'hFFFF_FFFF;
    endcase
  end

  wire [31:0] pf_word_data = pf_ready ? pf_data : pf_arrive ? rxm_rdata : 32'd0;
  wire in_message = (pf_word < rd_words);
  wire at_last = (pf_word == rd_words - 1'b1);

  assign rd_word  = in_message ? (pf_word_data & (at_last ? last_mask : 32'hFFFF_FFFF)) : 32'd0;
  assign rd_ready = pf_ready || pf_arrive || !in_message;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid   <= 1'b0;
      rd_slot    <= {SW{1'b0}};
      rd_damaged <= 1'b0;
      pf_word    <= {PW{1'b0}};
      pf_req     <= 1'b0;
      pf_wait    <= 1'b0;
      pf_ready   <= 1'b0;
      pf_data    <= 32'd0;
      arm_wait   <= 1'b0;
      arm_slot   <= {SW{1'b0}};
    end else if (stop) begin
      rd_valid   <= 1'b0;
      rd_damaged <= 1'b0;
      pf_req     <= 1'b0;
      pf_wait    <= 1'b0;
      pf_ready   <= 1'b0;
      arm_wait   <= 1'b0;
    end else if (release_acc) begin
      rd_valid   <= switch_now;
      rd_slot    <= head_slot;
      rd_damaged <= 1'b0;
      pf_word    <= {PW{1'b0}};
      pf_ready   <= 1'b0;
      pf_req     <= switch_now && !rxm_gnt;
      pf_wait    <= switch_now && rxm_gnt;
    end else if (!rd_valid) begin
      if (arm_arrive) begin
        arm_wait   <= 1'b0;
        rd_valid   <= 1'b1;
        rd_slot    <= arm_slot;
        rd_damaged <= rxm_rdouble;
        pf_word    <= {PW{1'b0}};
        pf_ready   <= 1'b1;
        pf_data    <= rxm_rdata;
      end else if (arm_req && rxm_gnt) begin
        arm_wait <= 1'b1;
        arm_slot <= order_slot;
      end
    end else begin
      if (pf_arrive) begin
        pf_wait  <= 1'b0;
        pf_ready <= 1'b1;
        pf_data  <= rxm_rdata;
        if (rxm_rdouble) begin
          rd_damaged <= 1'b1;
        end
      end
      if (rxd_acc) begin
        pf_word  <= pf_word_next;
        pf_ready <= 1'b0;
      end
      if (fetch_rd) begin
        pf_req  <= !rxm_gnt;
        pf_wait <= rxm_gnt;
      end
    end
  end

endmodule
