// Data ports of the slot RAMs. A transmit data write waits in a register
// until the port is free, which is at most one framer read away. A receive
// data read returns the prefetch register and starts the next prefetch in
// the same cycle, so the word is there by the next access two cycles on.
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
    take,
    take_slot,
    rd_len_all,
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
  // receive data reads from the read slot
  input wire rxd_acc;
  input wire release_acc;
  input wire take;
  input wire [KD_KEX_SLOT_W-1:0] take_slot;
  input wire [KD_KEX_LEN_W-1:0] rd_len_all;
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

  // receive data port: the prefetch register holds the next word

  reg [KD_KEX_WORD_W:0] pf_word;
  reg pf_req;
  reg pf_wait;
  reg pf_ready;
  reg [31:0] pf_data;

  wire [KD_KEX_WORD_W:0] rd_words = rd_len_all[KD_KEX_LEN_W-1:2] + {6'd0, |rd_len_all[1:0]};
  wire [KD_KEX_WORD_W:0] pf_word_next = pf_word + {{KD_KEX_WORD_W{1'b0}}, !pf_word[KD_KEX_WORD_W]};
  wire pf_more = (pf_word_next < rd_words);
  wire pf_now = rxd_acc && pf_more;

  assign rxm_req = (pf_req || pf_now) && rd_valid && !stop;
  assign rxm_row = {rd_slot, pf_now ? pf_word_next[KD_KEX_WORD_W-1:0] : pf_word[KD_KEX_WORD_W-1:0]};
  wire pf_arrive = pf_wait && rxm_rvalid;

  // the engine leaves the bytes past the length of the last row undefined
  reg [KD_KEX_WORD_W:0] pf_fetch;
  wire pf_fetch_last = (pf_fetch == rd_words - 1'b1);
  reg [31:0] pf_mask;

  always @(*) begin
    pf_mask = 32'hFFFF_FFFF;
    if (pf_fetch_last) begin
      case (rd_len_all[1:0])
        2'd1: pf_mask = 32'hFF00_0000;
        2'd2: pf_mask = 32'hFFFF_0000;
        2'd3: pf_mask = 32'hFFFF_FF00;
        default: pf_mask = 32'hFFFF_FFFF;
      endcase
    end
  end

  wire [31:0] pf_arrive_data = rxm_rdata & pf_mask;

  assign rd_word  = pf_ready ? pf_data : pf_arrive ? pf_arrive_data : 32'd0;
  assign rd_ready = pf_ready || pf_arrive;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid   <= 1'b0;
      rd_slot    <= {SW{1'b0}};
      rd_damaged <= 1'b0;
      pf_word    <= {(KD_KEX_WORD_W + 1) {1'b0}};
      pf_req     <= 1'b0;
      pf_wait    <= 1'b0;
      pf_ready   <= 1'b0;
      pf_data    <= 32'd0;
      pf_fetch   <= {(KD_KEX_WORD_W + 1) {1'b0}};
    end else if (stop) begin
      rd_valid   <= 1'b0;
      rd_damaged <= 1'b0;
      pf_req     <= 1'b0;
      pf_wait    <= 1'b0;
      pf_ready   <= 1'b0;
      pf_data    <= 32'd0;
    end else if (release_acc) begin
      rd_valid   <= 1'b0;
      rd_damaged <= 1'b0;
      pf_req     <= 1'b0;
      pf_wait    <= 1'b0;
      pf_ready   <= 1'b0;
      pf_data    <= 32'd0;
    end else if (take) begin
      rd_valid <= 1'b1;
      rd_slot  <= take_slot;
      pf_word  <= {(KD_KEX_WORD_W + 1) {1'b0}};
      pf_req   <= 1'b1;
      pf_wait  <= 1'b0;
      pf_ready <= 1'b0;
    end else begin
      if (pf_arrive) begin
        pf_wait  <= 1'b0;
        pf_ready <= 1'b1;
        pf_data  <= pf_arrive_data;
        if (rxm_rdouble) begin
          rd_damaged <= 1'b1;
        end
      end
      if (rxd_acc) begin
        pf_word <= pf_word_next;
        if (pf_more) begin
          pf_ready <= 1'b0;
        end else begin
          // reads past the message end read zero
          pf_ready <= 1'b1;
          pf_data  <= 32'd0;
        end
      end
      if (rxm_req) begin
        pf_req  <= !rxm_gnt;
        pf_wait <= rxm_gnt;
        if (rxm_gnt) begin
          pf_fetch <= {1'b0, rxm_row[KD_KEX_WORD_W-1:0]};
        end
      end
    end
  end

endmodule
