// Transmit framer. It takes the oldest ready message, builds its frame from
// the slot's header and tag registers and the slot's rows, stuffs it one
// byte a cycle and packs the bytes into line words. Flags fill the line when
// there is nothing to send. A message is on the wire from the first word
// built with its bytes until the crossing takes the word with its closing
// flag. A line stop loses the message on the wire, and the first word after
// the restart then opens with an abort. Zeroize withdraws the word not yet
// taken and ends the message with an abort at once, and so does a double
// error read from the slot.
module kd_kex_txf (
    clk,
    rst_n,
    tx_en,
    line_ready,
    stop,
    zero_start,
    next_valid,
    next_slot,
    cur_slot,
    cur_type,
    cur_len,
    cur_seq,
    cur_tag,
    msg_wire,
    msg_ecc,
    msg_lost,
    msg_sent,
    close_slot,
    close_lost,
    on_wire,
    mem_req,
    mem_row,
    mem_gnt,
    mem_rvalid,
    mem_rdata,
    mem_rdouble,
    line_tx_word,
    line_tx_valid,
    line_tx_take
);

  `include "kd_kex.vh"

  input wire clk;
  input wire rst_n;
  input wire tx_en;
  input wire line_ready;
  input wire stop;
  input wire zero_start;
  // oldest message in READY
  input wire next_valid;
  input wire [KD_KEX_SLOT_W-1:0] next_slot;
  // registers of the slot being framed
  output reg [KD_KEX_SLOT_W-1:0] cur_slot;
  input wire [7:0] cur_type;
  input wire [KD_KEX_LEN_W-1:0] cur_len;
  input wire [KD_KEX_SEQ_W-1:0] cur_seq;
  input wire [KD_KEX_BLK_W-1:0] cur_tag;
  // slot events
  output wire msg_wire;
  output wire msg_ecc;
  output wire msg_lost;
  output wire msg_sent;
  output reg [KD_KEX_SLOT_W-1:0] close_slot;
  output wire close_lost;
  output wire on_wire;
  // slot RAM
  output wire mem_req;
  output wire [KD_KEX_ROW_W-1:0] mem_row;
  input wire mem_gnt;
  input wire mem_rvalid;
  input wire [31:0] mem_rdata;
  input wire mem_rdouble;
  // line
  output reg [31:0] line_tx_word;
  output reg line_tx_valid;
  input wire line_tx_take;

  localparam [1:0] PART_HDR = 2'd0;
  localparam [1:0] PART_PAY = 2'd1;
  localparam [1:0] PART_TAG = 2'd2;
  localparam [1:0] PART_FCS = 2'd3;

  localparam [1:0] ABORT_NONE = 2'd0;
  localparam [1:0] ABORT_ESC = 2'd1;
  localparam [1:0] ABORT_FLAG = 2'd2;

  wire run = tx_en && line_ready;

  // message being framed, and whether a word of it was built
  reg active;
  reg cur_wire;
  reg closing;
  reg [1:0] part;
  reg [KD_KEX_LEN_W-1:0] index;
  reg [31:0] fcs;

  // closing flag of the last message, in the assembly or the output word
  reg close_asm;
  reg close_out;

  // stuffing and line state
  reg esc_pend;
  reg [7:0] esc_byte;
  reg [1:0] abort_step;
  reg last_flag;

  // row of payload bytes
  reg row_valid;
  reg row_wait;
  reg [31:0] row_data;

  // word assembly, with a byte of the current message in it
  reg [31:0] asm_word;
  reg [2:0] asm_count;
  reg asm_cur;
  reg asm_msg;
  reg out_msg;

  wire asm_room = (asm_count != 3'd4);
  wire out_free = !line_tx_valid || line_tx_take;
  wire asm_move = (asm_count == 3'd4) && out_free;

  // unstuffed byte of the frame at the current position
  wire [KD_KEX_LEN_W-1:0] last_pay = cur_len - 1'b1;
  wire [7:0] len_hi = {{(16 - KD_KEX_LEN_W) {1'b0}}, cur_len[KD_KEX_LEN_W-1:8]};
  // header bytes 4 to 11 are the sequence number, most significant first
  wire [2:0] seq_byte = 3'd3 - index[2:0];
  reg [7:0] src_byte;
  reg src_ready;

  always @(*) begin
    src_ready = 1'b1;
    src_byte  = 8'h00;
    case (part)
      PART_HDR: begin
        case (index[3:0])
          4'd0: src_byte = cur_type;
          4'd1: src_byte = 8'h00;
          4'd2: src_byte = len_hi;
          4'd3: src_byte = cur_len[7:0];
          default: src_byte = cur_seq[{seq_byte, 3'd0}+:8];
        endcase
      end
      PART_PAY: begin
        src_ready = row_valid;
        src_byte  = row_data[{2'd3-index[1:0], 3'd0}+:8];
      end
      PART_TAG: src_byte = cur_tag[8*(15-index[3:0])+:8];
      default:  src_byte = ~fcs[8*index[1:0]+:8];
    endcase
  end

  wire src_special = (src_byte == KD_KEX_FLAG) || (src_byte == KD_KEX_ESC);
  wire src_last = (part == PART_FCS) && (index[1:0] == 2'd3);

  wire [31:0] fcs_next;

  kd_kex_fcs u_fcs (
      .fcs_in (fcs),
      .data   (src_byte),
      .fcs_out(fcs_next)
  );

  // ends of a message
  wire taken_close = line_tx_take && close_out;
  wire run_fall = !run && (active || close_asm || close_out || (abort_step != ABORT_NONE));
  wire cut_cur = run_fall && active && cur_wire;
  wire cut_close = run_fall && (close_asm || (close_out && !line_tx_take));
  wire ecc_hit = run && !stop && active && mem_rvalid && mem_rdouble;
  // Zeroize withdraws the word not yet taken, so no byte of a message leaves
  // after it but the abort.
  wire stop_hit = run && zero_start;

  // A 0x7D last given to the crossing already opens the abort on the line.
  reg taken_esc;
  wire line_esc = line_tx_take ? (line_tx_word[7:0] == KD_KEX_ESC) : taken_esc;
  wire stop_cut = active || close_asm || asm_msg || (out_msg && !line_tx_take) ||
      (abort_step != ABORT_NONE) || esc_pend;

  assign msg_sent   = taken_close;
  assign msg_lost   = cut_cur;
  assign close_lost = cut_close;
  assign msg_ecc    = ecc_hit;
  assign on_wire    = (active && cur_wire) || close_asm || close_out;

  // one byte a cycle into the word assembly
  reg emit;
  reg [7:0] emit_byte;
  reg emit_cur;
  reg step_src;
  reg start_now;

  always @(*) begin
    emit      = 1'b0;
    emit_byte = KD_KEX_FLAG;
    emit_cur  = 1'b0;
    step_src  = 1'b0;
    start_now = 1'b0;
    if (run && asm_room && !ecc_hit && !stop_hit) begin
      if (abort_step == ABORT_ESC) begin
        emit      = 1'b1;
        emit_byte = KD_KEX_ESC;
      end else if (abort_step == ABORT_FLAG) begin
        emit = 1'b1;
      end else if (esc_pend) begin
        emit      = 1'b1;
        emit_byte = esc_byte;
        emit_cur  = 1'b1;
      end else if (closing) begin
        emit     = 1'b1;
        emit_cur = 1'b1;
      end else if (active) begin
        if (src_ready) begin
          emit      = 1'b1;
          emit_byte = src_special ? KD_KEX_ESC : src_byte;
          emit_cur  = 1'b1;
          step_src  = 1'b1;
        end
      end else if (next_valid && last_flag && !stop) begin
        start_now = 1'b1;
      end else begin
        emit = 1'b1;
      end
    end
  end

  // the first word with a byte of the message puts it on the wire
  assign msg_wire = run && !stop && asm_move && asm_cur && active && !cur_wire;

  // payload rows: a row is read when its first byte is due
  assign mem_req  = run && active && (part == PART_PAY) && !row_valid && !row_wait && !stop;
  assign mem_row  = {cur_slot, index[KD_KEX_WORD_W+1:2]};

  wire row_used = step_src && (part == PART_PAY) && ((index[1:0] == 2'd3) || (index == last_pay));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      cur_wire   <= 1'b0;
      closing    <= 1'b0;
      part       <= PART_HDR;
      index      <= {KD_KEX_LEN_W{1'b0}};
      fcs        <= KD_KEX_FCS_INIT;
      cur_slot   <= {KD_KEX_SLOT_W{1'b0}};
      close_slot <= {KD_KEX_SLOT_W{1'b0}};
      close_asm  <= 1'b0;
      close_out  <= 1'b0;
      esc_pend   <= 1'b0;
      esc_byte   <= 8'h00;
      abort_step <= ABORT_NONE;
      last_flag  <= 1'b0;
      row_valid  <= 1'b0;
      row_wait   <= 1'b0;
      row_data   <= 32'd0;
    end else if (!run) begin
      // A message not yet on the wire stays READY and starts again later.
      // The far end hears an abort first if a message was cut.
      active    <= 1'b0;
      cur_wire  <= 1'b0;
      closing   <= 1'b0;
      close_asm <= 1'b0;
      close_out <= 1'b0;
      esc_pend  <= 1'b0;
      last_flag <= 1'b0;
      row_valid <= 1'b0;
      row_wait  <= 1'b0;
      if (cut_cur || cut_close) begin
        abort_step <= ABORT_ESC;
      end
    end else if (stop_hit) begin
      active     <= 1'b0;
      cur_wire   <= 1'b0;
      closing    <= 1'b0;
      close_asm  <= 1'b0;
      close_out  <= 1'b0;
      esc_pend   <= 1'b0;
      last_flag  <= 1'b0;
      abort_step <= !stop_cut ? ABORT_NONE : line_esc ? ABORT_FLAG : ABORT_ESC;
      row_valid  <= 1'b0;
      row_wait   <= 1'b0;
    end else if (ecc_hit) begin
      // a 0x7D already sent turns the abort's own 0x7D into that one
      active     <= 1'b0;
      cur_wire   <= 1'b0;
      closing    <= 1'b0;
      esc_pend   <= 1'b0;
      abort_step <= esc_pend ? ABORT_FLAG : ABORT_ESC;
      row_valid  <= 1'b0;
      row_wait   <= 1'b0;
    end else begin
      row_wait <= mem_req && mem_gnt;
      if (mem_rvalid && row_wait) begin
        row_valid <= 1'b1;
        row_data  <= mem_rdata;
      end

      if (start_now) begin
        active   <= 1'b1;
        cur_wire <= 1'b0;
        cur_slot <= next_slot;
        part     <= PART_HDR;
        index    <= {KD_KEX_LEN_W{1'b0}};
        fcs      <= KD_KEX_FCS_INIT;
      end

      if (msg_wire) begin
        cur_wire <= 1'b1;
      end

      // closing flag: into the output word, then taken
      if (stop) begin
        close_out <= 1'b0;
      end else if (asm_move) begin
        close_out <= close_asm;
        close_asm <= 1'b0;
      end else if (line_tx_take) begin
        close_out <= 1'b0;
      end

      if (emit) begin
        last_flag <= (emit_byte == KD_KEX_FLAG) && !esc_pend;
        if (abort_step == ABORT_ESC) begin
          abort_step <= ABORT_FLAG;
        end else if (abort_step == ABORT_FLAG) begin
          abort_step <= ABORT_NONE;
        end else if (esc_pend) begin
          esc_pend <= 1'b0;
        end else if (closing) begin
          closing    <= 1'b0;
          active     <= 1'b0;
          cur_wire   <= 1'b0;
          close_asm  <= 1'b1;
          close_slot <= cur_slot;
        end
      end

      if (step_src) begin
        esc_pend <= src_special;
        esc_byte <= src_byte ^ KD_KEX_ESC_XOR;
        if (part != PART_FCS) begin
          fcs <= fcs_next;
        end
        if (row_used) begin
          row_valid <= 1'b0;
        end

        // next part
        case (part)
          PART_HDR: begin
            if (index == KD_KEX_HDR_BYTES - 1) begin
              part  <= PART_PAY;
              index <= {KD_KEX_LEN_W{1'b0}};
            end else begin
              index <= index + 1'b1;
            end
          end
          PART_PAY: begin
            if (index == last_pay) begin
              part  <= PART_TAG;
              index <= {KD_KEX_LEN_W{1'b0}};
            end else begin
              index <= index + 1'b1;
            end
          end
          PART_TAG: begin
            if (index == KD_KEX_TAG_BYTES - 1) begin
              part  <= PART_FCS;
              index <= {KD_KEX_LEN_W{1'b0}};
            end else begin
              index <= index + 1'b1;
            end
          end
          default: begin
            index <= index + 1'b1;
          end
        endcase
        if (src_last) begin
          closing <= 1'b1;
        end
      end
    end
  end

  // word assembly and output word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_word      <= 32'd0;
      asm_count     <= 3'd0;
      asm_cur       <= 1'b0;
      line_tx_word  <= KD_KEX_IDLE_WORD;
      line_tx_valid <= 1'b0;
      asm_msg       <= 1'b0;
      out_msg       <= 1'b0;
      taken_esc     <= 1'b0;
    end else if (!run) begin
      taken_esc     <= 1'b0;
      asm_count     <= 3'd0;
      asm_cur       <= 1'b0;
      asm_msg       <= 1'b0;
      out_msg       <= 1'b0;
      line_tx_valid <= 1'b0;
    end else if (stop_hit) begin
      taken_esc     <= line_esc;
      asm_count     <= 3'd0;
      asm_cur       <= 1'b0;
      asm_msg       <= 1'b0;
      out_msg       <= 1'b0;
      line_tx_valid <= 1'b0;
    end else begin
      if (line_tx_take) begin
        taken_esc <= (line_tx_word[7:0] == KD_KEX_ESC);
      end
      if (asm_move) begin
        line_tx_word  <= asm_word;
        line_tx_valid <= 1'b1;
        out_msg       <= asm_msg;
      end else if (line_tx_take) begin
        line_tx_valid <= 1'b0;
        out_msg       <= 1'b0;
      end

      if (asm_move) begin
        asm_count <= 3'd0;
        asm_cur   <= 1'b0;
        asm_msg   <= 1'b0;
      end else if (emit) begin
        asm_word  <= {asm_word[23:0], emit_byte};
        asm_count <= asm_count + 3'd1;
        asm_cur   <= asm_cur || emit_cur;
        asm_msg   <= asm_msg || emit_cur;
      end
    end
  end

endmodule
