// Receive deframer. It takes the four bytes of each channel word one a
// cycle, removes the stuffing, captures the header and tag into registers
// and writes the payload into the slot it got at the frame's first byte,
// never past the header's length. At the closing flag it checks length,
// FCS, the key and the early replay filter, in that order, and hands the
// frame on. Every frame with a byte is counted once, at whatever ends it.
module kd_kex_rxf (
    clk,
    rst_n,
    rx_en,
    line_ready,
    stop,
    kill,
    line_rx_valid,
    line_rx_word,
    line_rx_gap,
    slot_free,
    slot_pick,
    filter_max,
    key_usable,
    store_start,
    store_slot,
    store_drop,
    close_ok,
    hdr_type,
    hdr_len,
    hdr_seq,
    hdr_tag,
    bytes_left,
    mem_req,
    mem_row,
    mem_wdata,
    ev_fcs,
    ev_len,
    ev_replay,
    ev_abort,
    ev_overrun,
    ev_key
);

  `include "kd_kex.vh"

  input wire clk;
  input wire rst_n;
  input wire rx_en;
  input wire line_ready;
  input wire stop;
  input wire kill;
  // line
  input wire line_rx_valid;
  input wire [31:0] line_rx_word;
  input wire line_rx_gap;
  // slots and checks
  input wire slot_free;
  input wire [KD_KEX_SLOT_W-1:0] slot_pick;
  input wire [KD_KEX_SEQ_W-1:0] filter_max;
  input wire key_usable;
  output wire store_start;
  output reg [KD_KEX_SLOT_W-1:0] store_slot;
  output wire store_drop;
  output wire close_ok;
  output reg [7:0] hdr_type;
  output reg [KD_KEX_LEN_W-1:0] hdr_len;
  output reg [KD_KEX_SEQ_W-1:0] hdr_seq;
  output reg [KD_KEX_BLK_W-1:0] hdr_tag;
  output wire bytes_left;
  // slot RAM writes
  output reg mem_req;
  output reg [KD_KEX_ROW_W-1:0] mem_row;
  output reg [31:0] mem_wdata;
  // drops
  output reg ev_fcs;
  output reg ev_len;
  output reg ev_replay;
  output reg ev_abort;
  output reg ev_overrun;
  output reg ev_key;

  localparam [1:0] ST_HUNT = 2'd0;
  localparam [1:0] ST_IDLE = 2'd1;
  localparam [1:0] ST_FRAME = 2'd2;

  localparam [2:0] PART_HDR = 3'd0;
  localparam [2:0] PART_PAY = 3'd1;
  localparam [2:0] PART_TAG = 3'd2;
  localparam [2:0] PART_FCS = 3'd3;
  localparam [2:0] PART_END = 3'd4;

  localparam [KD_KEX_LEN_W-1:0] HDR_LAST = KD_KEX_HDR_BYTES - 1;
  localparam [KD_KEX_LEN_W-1:0] TAG_LAST = KD_KEX_TAG_BYTES - 1;
  localparam [KD_KEX_LEN_W-1:0] FCS_LAST = KD_KEX_FCS_BYTES - 1;
  localparam [15:0] LEN_MAX = KD_KEX_MAX_LEN;

  wire run = rx_en && line_ready;
  wire word_in = line_rx_valid && run;

  // bytes of the last word
  reg [31:0] byte_buf;
  reg [2:0] byte_count;
  wire [7:0] rx_byte = byte_buf[31:24];

  // frame state. A frame without a slot (overrun) or begun during zeroize
  // (keyless) runs to its end and is counted there.
  reg [1:0] state;
  reg overrun;
  reg keyless;
  reg esc;
  reg [2:0] part;
  reg [KD_KEX_LEN_W-1:0] index;
  reg [7:0] len_hi;
  reg [31:0] fcs;
  reg [31:0] row_buf;

  // The last row of a payload can follow a full row at once. It waits a
  // cycle, so the deframer never takes the port in two cycles in a row and
  // a data port prefetch held up by it still arrives in time.
  reg tail_pend;
  reg [KD_KEX_ROW_W-1:0] tail_row;
  reg [31:0] tail_data;

  wire [7:0] data_byte = esc ? rx_byte ^ KD_KEX_ESC_XOR : rx_byte;
  wire [31:0] fcs_next;

  kd_kex_fcs u_fcs (
      .fcs_in (fcs),
      .data   (data_byte),
      .fcs_out(fcs_next)
  );

  // byte classes
  wire byte_step = (byte_count != 3'd0) && !word_in;
  wire is_flag = byte_step && (rx_byte == KD_KEX_FLAG);
  wire is_esc = byte_step && !esc && (rx_byte == KD_KEX_ESC);
  wire is_data = byte_step && !is_flag && !is_esc;
  wire framing = (state == ST_FRAME);
  wire slotted = framing && !overrun && !keyless;

  // the length field completes at byte 3
  wire [15:0] len_field = {len_hi, data_byte};
  wire len_bad = (len_field == 16'd0) || (len_field > LEN_MAX);
  wire [KD_KEX_LEN_W-1:0] last_pay = hdr_len - 1'b1;
  wire row_last = (index[1:0] == 2'd3) || (index == last_pay);
  wire [31:0] row_merged = row_buf | ({24'd0, data_byte} << {2'd3 - index[1:0], 3'd0});

  // ends of a frame; after the last FCS byte any byte but a flag is too long
  wire end_line = !run || (word_in && line_rx_gap);
  wire end_abort = is_flag && esc;
  wire end_close = is_flag && !esc;
  wire cut_len = is_data && (part == PART_HDR) && (index == 9'd3) && len_bad;
  wire cut_long = (is_data || is_esc) && (part == PART_END);
  wire frame_end = framing && (end_line || end_abort || end_close || kill || cut_len || cut_long);
  wire start = !end_line && is_data && (state == ST_IDLE);

  wire close_good = (part == PART_END) && (fcs == KD_KEX_FCS_GOOD) && key_usable &&
      (hdr_seq > filter_max);

  assign store_start = start && slot_free && !stop;
  assign close_ok = slotted && end_close && !end_line && !kill && close_good;
  assign store_drop = slotted && frame_end && !close_ok;
  assign bytes_left = (byte_count != 3'd0);

  // drop counts, the first rule that meets the frame
  always @(*) begin
    ev_fcs     = 1'b0;
    ev_len     = 1'b0;
    ev_replay  = 1'b0;
    ev_abort   = 1'b0;
    ev_overrun = 1'b0;
    ev_key     = 1'b0;
    if (frame_end) begin
      if (overrun) begin
        ev_overrun = 1'b1;
      end else if (keyless) begin
        ev_key = 1'b1;
      end else if (end_line || end_abort) begin
        ev_abort = 1'b1;
      end else if (kill) begin
        ev_key = 1'b1;
      end else if (cut_len || cut_long || (part != PART_END)) begin
        ev_len = 1'b1;
      end else if (fcs != KD_KEX_FCS_GOOD) begin
        ev_fcs = 1'b1;
      end else if (!key_usable) begin
        ev_key = 1'b1;
      end else if (hdr_seq <= filter_max) begin
        ev_replay = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_buf   <= 32'd0;
      byte_count <= 3'd0;
      state      <= ST_HUNT;
      overrun    <= 1'b0;
      keyless    <= 1'b0;
      esc        <= 1'b0;
      part       <= PART_HDR;
      index      <= {KD_KEX_LEN_W{1'b0}};
      len_hi     <= 8'd0;
      fcs        <= KD_KEX_FCS_INIT;
      row_buf    <= 32'd0;
      store_slot <= {KD_KEX_SLOT_W{1'b0}};
      hdr_type   <= 8'd0;
      hdr_len    <= {KD_KEX_LEN_W{1'b0}};
      hdr_seq    <= {KD_KEX_SEQ_W{1'b0}};
      hdr_tag    <= {KD_KEX_BLK_W{1'b0}};
      mem_req    <= 1'b0;
      mem_row    <= {KD_KEX_ROW_W{1'b0}};
      mem_wdata  <= 32'd0;
      tail_pend  <= 1'b0;
      tail_row   <= {KD_KEX_ROW_W{1'b0}};
      tail_data  <= 32'd0;
    end else begin
      mem_req   <= 1'b0;
      tail_pend <= 1'b0;
      if (tail_pend && framing && !frame_end) begin
        mem_req   <= 1'b1;
        mem_row   <= tail_row;
        mem_wdata <= tail_data;
      end

      // words, one at a time
      if (word_in && !line_rx_gap) begin
        byte_buf   <= line_rx_word;
        byte_count <= 3'd4;
      end else if (end_line) begin
        byte_count <= 3'd0;
      end else if (byte_step) begin
        byte_buf   <= {byte_buf[23:0], 8'h00};
        byte_count <= byte_count - 3'd1;
      end

      if (end_line) begin
        state <= ST_HUNT;
        esc   <= 1'b0;
      end else if (is_flag) begin
        // a closing flag, or the flag of an abort, opens the next frame
        state <= ST_IDLE;
        esc   <= 1'b0;
        fcs   <= KD_KEX_FCS_INIT;
      end else if (framing && (kill || cut_len || cut_long)) begin
        state <= ST_HUNT;
        esc   <= 1'b0;
      end else if (is_esc) begin
        esc <= (state != ST_HUNT);
      end else if (is_data && (state != ST_HUNT)) begin
        esc <= 1'b0;
        fcs <= fcs_next;
        if (start) begin
          state      <= ST_FRAME;
          overrun    <= !slot_free;
          keyless    <= slot_free && stop;
          store_slot <= slot_pick;
          part       <= PART_HDR;
          index      <= 9'd1;
          hdr_type   <= data_byte;
          row_buf    <= 32'd0;
        end else begin
          index <= index + 1'b1;
          case (part)
            PART_HDR: begin
              if (index == 9'd2) begin
                len_hi <= data_byte;
              end
              if (index == 9'd3) begin
                hdr_len <= len_field[KD_KEX_LEN_W-1:0];
              end
              if (index >= 9'd4) begin
                hdr_seq <= {hdr_seq[KD_KEX_SEQ_W-9:0], data_byte};
              end
              if (index == HDR_LAST) begin
                part  <= PART_PAY;
                index <= {KD_KEX_LEN_W{1'b0}};
              end
            end
            PART_PAY: begin
              if (row_last && (index[1:0] == 2'd3)) begin
                mem_req   <= slotted && !kill;
                mem_row   <= {store_slot, index[KD_KEX_WORD_W+1:2]};
                mem_wdata <= row_merged;
                row_buf   <= 32'd0;
              end else if (row_last) begin
                tail_pend <= slotted && !kill;
                tail_row  <= {store_slot, index[KD_KEX_WORD_W+1:2]};
                tail_data <= row_merged;
                row_buf   <= 32'd0;
              end else begin
                row_buf <= row_merged;
              end
              if (index == last_pay) begin
                part  <= PART_TAG;
                index <= {KD_KEX_LEN_W{1'b0}};
              end
            end
            PART_TAG: begin
              hdr_tag <= {hdr_tag[KD_KEX_BLK_W-9:0], data_byte};
              if (index == TAG_LAST) begin
                part  <= PART_FCS;
                index <= {KD_KEX_LEN_W{1'b0}};
              end
            end
            PART_FCS: begin
              if (index == FCS_LAST) begin
                part <= PART_END;
              end
            end
            default: begin
              index <= index;
            end
          endcase
        end
      end
    end
  end

endmodule
