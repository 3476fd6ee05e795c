// Crypto engine of the key-exchange channel, AES-256-GCM over one message slot at a time.
// A job hashes the header while E(J0) is computed, then walks the slot one block (four rows) at
// a time, with the AES core working on the next keystream block while the port and GHASH handle
// the current one. Transmit encrypts in place and hashes the ciphertext. Receive hashes the
// stored ciphertext, compares the tag and asks for the floor step before it decrypts in place.
module kd_kex_eng (
    pclk,
    presetn,
    stop,
    job_start,
    job_kind,
    job_dir,
    job_slot,
    job_type,
    job_len,
    job_seq,
    job_tag,
    key_tx,
    key_rx,
    hkey_tx,
    hkey_rx,
    id_tx,
    id_rx,
    job_busy,
    job_done,
    job_result,
    job_out,
    floor_req,
    floor_seq,
    floor_ok,
    mem_req,
    mem_dir,
    mem_we,
    mem_row,
    mem_wdata,
    mem_gnt,
    mem_rdata,
    mem_rdouble
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_kex.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire pclk;
  input wire presetn;
  input wire stop;
  input wire job_start;
  input wire [KD_KEX_JOB_W-1:0] job_kind;
  input wire job_dir;
  input wire [KD_KEX_SLOT_W-1:0] job_slot;
  input wire [7:0] job_type;
  input wire [KD_KEX_LEN_W-1:0] job_len;
  input wire [KD_KEX_SEQ_W-1:0] job_seq;
  input wire [KD_KEX_BLK_W-1:0] job_tag;
  input wire [KD_KEX_KEY_W-1:0] key_tx;
  input wire [KD_KEX_KEY_W-1:0] key_rx;
  input wire [KD_KEX_BLK_W-1:0] hkey_tx;
  input wire [KD_KEX_BLK_W-1:0] hkey_rx;
  input wire [KD_KEX_ID_W-1:0] id_tx;
  input wire [KD_KEX_ID_W-1:0] id_rx;
  output wire job_busy;
  output wire job_done;
  output wire [KD_KEX_RES_W-1:0] job_result;
  output wire [KD_KEX_BLK_W-1:0] job_out;
  output wire floor_req;
  output wire [KD_KEX_SEQ_W-1:0] floor_seq;
  input wire floor_ok;
  output wire mem_req;
  output wire mem_dir;
  output wire mem_we;
  output wire [KD_KEX_ROW_W-1:0] mem_row;
  output wire [KD_KEX_DATA_W-1:0] mem_wdata;
  input wire mem_gnt;
  input wire [KD_KEX_DATA_W-1:0] mem_rdata;
  input wire mem_rdouble;

  localparam BLK_W = KD_KEX_BLK_W;
  localparam DATA_W = KD_KEX_DATA_W;
  localparam BLOCK_W = 4;
  localparam ROWS_W = 3;
  localparam CTR_W = 32;
  localparam [ROWS_W-1:0] BLOCK_ROWS = 3'd4;
  localparam [63:0] AAD_BITS = KD_KEX_HDR_BYTES * 8;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_HEAD = 3'd1;
  localparam [STATE_W-1:0] ST_HKEY = 3'd2;
  localparam [STATE_W-1:0] ST_BLOCK = 3'd3;
  localparam [STATE_W-1:0] ST_LENGTH = 3'd4;
  localparam [STATE_W-1:0] ST_FINAL = 3'd5;
  localparam [STATE_W-1:0] ST_FLOOR = 3'd6;
  localparam [STATE_W-1:0] ST_DONE = 3'd7;

  reg [STATE_W-1:0] eng_state;
  reg [KD_KEX_JOB_W-1:0] eng_kind;
  reg eng_dir;
  reg [KD_KEX_SLOT_W-1:0] eng_slot;
  reg [7:0] eng_type;
  reg [KD_KEX_LEN_W-1:0] eng_len;
  reg [KD_KEX_SEQ_W-1:0] eng_seq;
  reg [KD_KEX_ID_W-1:0] eng_id;
  reg [BLK_W-1:0] eng_rx_tag;
  reg [KD_KEX_RES_W-1:0] eng_result;

  reg eng_decrypt;
  reg eng_j0_wait;
  reg eng_ks_ready;
  reg [BLOCK_W-1:0] eng_block;
  reg eng_writing;
  reg [ROWS_W-1:0] eng_rd_row;
  reg [ROWS_W-1:0] eng_rd_got;
  reg eng_rd_pending;
  reg [ROWS_W-1:0] eng_wr_row;
  reg [BLK_W-1:0] eng_data;
  reg [BLK_W-1:0] eng_tag;
  reg eng_tag_match;

  // message geometry
  wire [KD_KEX_WORD_W-1:0] eng_last_row = eng_len[KD_KEX_WORD_W+1:2] - {
    {KD_KEX_WORD_W - 1{1'b0}}, eng_len[1:0] == 2'd0
  };
  wire [BLOCK_W-1:0] eng_last_block = eng_last_row[KD_KEX_WORD_W-1:2];
  wire eng_at_last = eng_block == eng_last_block;
  wire [ROWS_W-1:0] eng_rows = eng_at_last ? {1'b0, eng_last_row[1:0]} + 3'd1 : BLOCK_ROWS;

  // bytes of the block beyond the length are zero in the hash
  wire [KD_KEX_LEN_W-1:0] eng_block_base = {1'b0, eng_block, 4'd0};
  wire [KD_KEX_LEN_W-1:0] eng_block_left = eng_len - eng_block_base;
  reg [BLK_W-1:0] eng_mask;
  integer byte_index;
  always @(*) begin
    for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1) begin
      eng_mask[127-8*byte_index-:8] = (byte_index < eng_block_left) ? 8'hFF : 8'h00;
    end
  end

  // fixed blocks
  wire [BLK_W-1:0] eng_aad_block = {
    eng_type, 8'h00, {16 - KD_KEX_LEN_W{1'b0}}, eng_len, eng_seq, 32'd0
  };
  wire [BLK_W-1:0] eng_length_block = {AAD_BITS, {61 - KD_KEX_LEN_W{1'b0}}, eng_len, 3'd0};

  // AES and GHASH cores
  wire eng_wipe = eng_state == ST_DONE;
  wire core_clear = stop || eng_wipe;
  reg aes_start;
  reg [CTR_W-1:0] aes_ctr;
  wire aes_done;
  wire [BLK_W-1:0] aes_out;
  wire [BLK_W-1:0] aes_in = (eng_kind == KD_KEX_JOB_HKEY) ? {BLK_W{1'b0}} :
      {eng_id, eng_seq, aes_ctr};
  reg ghs_start;
  reg [BLK_W-1:0] ghs_in;
  wire ghs_busy;
  wire [BLK_W-1:0] ghs_hash;

  kd_kex_aes u_aes (
      .pclk     (pclk),
      .presetn  (presetn),
      .clear    (core_clear),
      .start    (aes_start),
      .key      (eng_dir ? key_rx : key_tx),
      .block_in (aes_in),
      .done     (aes_done),
      .block_out(aes_out)
  );

  kd_kex_ghash u_ghash (
      .pclk    (pclk),
      .presetn (presetn),
      .clear   (core_clear),
      .start   (ghs_start),
      .block_in(ghs_in),
      .hkey    (eng_dir ? hkey_rx : hkey_tx),
      .busy    (ghs_busy),
      .hash    (ghs_hash)
  );

  // port
  wire eng_in_block = eng_state == ST_BLOCK;
  wire eng_rd_want = eng_in_block && !eng_writing && eng_rd_row != eng_rows;
  wire eng_wr_want = eng_in_block && eng_writing && eng_wr_row != eng_rows;
  wire eng_rd_go = eng_rd_want && mem_gnt && !stop;
  wire eng_wr_go = eng_wr_want && mem_gnt && !stop;
  wire [1:0] eng_port_row = eng_writing ? eng_wr_row[1:0] : eng_rd_row[1:0];
  wire eng_ecc = eng_rd_pending && mem_rdouble;

  assign mem_req = (eng_rd_want || eng_wr_want) && !stop;
  assign mem_dir = eng_dir;
  assign mem_we = eng_writing;
  assign mem_row = {eng_slot, eng_block, eng_port_row};
  assign mem_wdata = eng_data[BLK_W-1-DATA_W*eng_wr_row[1:0]-:DATA_W];

  // block step
  // Transmit needs the keystream and a free GHASH, the hash pass of a receive job only GHASH,
  // and its decrypt pass only the keystream.
  wire eng_need_ks = eng_kind == KD_KEX_JOB_TX || eng_decrypt;
  wire eng_need_hash = !eng_decrypt;
  wire eng_have_rows = eng_in_block && !eng_writing && eng_rd_got == eng_rows;
  wire eng_combine = eng_have_rows && (!eng_need_ks || eng_ks_ready) &&
      (!eng_need_hash || !ghs_busy);
  wire [BLK_W-1:0] eng_combined = (eng_data ^ (eng_need_ks ? aes_out : {BLK_W{1'b0}})) & eng_mask;
  wire eng_wr_last = eng_wr_go && eng_wr_row + 3'd1 == eng_rows;
  wire eng_hash_next = eng_combine && !eng_need_ks;
  wire eng_block_end = eng_wr_last || eng_hash_next;

  always @(*) begin
    aes_start = 1'b0;
    aes_ctr = {CTR_W{1'b0}};
    ghs_start = 1'b0;
    ghs_in = eng_combined;
    if (eng_j0_wait && aes_done && eng_kind != KD_KEX_JOB_HKEY) begin
      aes_start = 1'b1;
      aes_ctr   = 32'd2;
    end
    case (eng_state)
      ST_HEAD: begin
        aes_start = 1'b1;
        aes_ctr = 32'd1;
        ghs_start = eng_kind != KD_KEX_JOB_HKEY;
        ghs_in = eng_aad_block;
      end
      ST_BLOCK: begin
        if (eng_combine && eng_need_ks && !eng_at_last) begin
          aes_start = 1'b1;
          aes_ctr   = {{CTR_W - BLOCK_W{1'b0}}, eng_block} + 32'd3;
        end
        ghs_start = eng_combine && eng_need_hash;
      end
      ST_LENGTH: begin
        ghs_start = !ghs_busy;
        ghs_in = eng_length_block;
      end
      default: ;
    endcase
  end

  // job control
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      eng_state <= ST_IDLE;
      eng_result <= KD_KEX_RES_OK;
      eng_decrypt <= 1'b0;
      eng_j0_wait <= 1'b0;
      eng_ks_ready <= 1'b0;
      eng_block <= {BLOCK_W{1'b0}};
      eng_writing <= 1'b0;
      eng_rd_row <= {ROWS_W{1'b0}};
      eng_rd_got <= {ROWS_W{1'b0}};
      eng_rd_pending <= 1'b0;
      eng_wr_row <= {ROWS_W{1'b0}};
      eng_tag_match <= 1'b0;
    end else if (stop) begin
      eng_state <= ST_IDLE;
      eng_result <= KD_KEX_RES_OK;
      eng_decrypt <= 1'b0;
      eng_j0_wait <= 1'b0;
      eng_ks_ready <= 1'b0;
      eng_block <= {BLOCK_W{1'b0}};
      eng_writing <= 1'b0;
      eng_rd_row <= {ROWS_W{1'b0}};
      eng_rd_got <= {ROWS_W{1'b0}};
      eng_rd_pending <= 1'b0;
      eng_wr_row <= {ROWS_W{1'b0}};
      eng_tag_match <= 1'b0;
    end else begin
      eng_rd_pending <= eng_rd_go;

      // E(J0) comes first, every later block result is keystream
      if (eng_j0_wait && aes_done) begin
        eng_j0_wait <= 1'b0;
      end else if (aes_done) begin
        eng_ks_ready <= 1'b1;
      end
      if (eng_combine && eng_need_ks) begin
        eng_ks_ready <= 1'b0;
      end

      case (eng_state)
        ST_IDLE: begin
          if (job_start) begin
            eng_state  <= ST_HEAD;
            eng_result <= KD_KEX_RES_OK;
          end
        end

        ST_HEAD: begin
          eng_state   <= (eng_kind == KD_KEX_JOB_HKEY) ? ST_HKEY : ST_BLOCK;
          eng_j0_wait <= 1'b1;
        end

        ST_HKEY: begin
          if (aes_done) begin
            eng_state <= ST_DONE;
          end
        end

        ST_BLOCK: begin
          if (eng_rd_go) begin
            eng_rd_row <= eng_rd_row + 3'd1;
          end
          if (eng_rd_pending) begin
            eng_rd_got <= eng_rd_got + 3'd1;
          end
          if (eng_combine && eng_need_ks) begin
            eng_writing <= 1'b1;
            eng_wr_row  <= {ROWS_W{1'b0}};
          end
          if (eng_wr_go) begin
            eng_wr_row <= eng_wr_row + 3'd1;
          end

          if (eng_block_end) begin
            eng_writing <= 1'b0;
            eng_rd_row  <= {ROWS_W{1'b0}};
            eng_rd_got  <= {ROWS_W{1'b0}};
            eng_wr_row  <= {ROWS_W{1'b0}};
            if (eng_at_last) begin
              eng_block <= {BLOCK_W{1'b0}};
              eng_state <= eng_decrypt ? ST_DONE : ST_LENGTH;
            end else begin
              eng_block <= eng_block + 4'd1;
            end
          end

          if (eng_ecc) begin
            eng_state  <= ST_DONE;
            eng_result <= KD_KEX_RES_ECC;
          end
        end

        ST_LENGTH: begin
          if (!ghs_busy) begin
            eng_state <= ST_FINAL;
          end
        end

        ST_FINAL: begin
          if (!ghs_busy) begin
            eng_state <= (eng_kind == KD_KEX_JOB_RX) ? ST_FLOOR : ST_DONE;
            eng_tag_match <= (eng_tag ^ ghs_hash) == eng_rx_tag;
          end
        end

        ST_FLOOR: begin
          eng_tag_match <= 1'b0;
          if (!eng_tag_match) begin
            eng_state  <= ST_DONE;
            eng_result <= KD_KEX_RES_TAG;
          end else if (!floor_ok) begin
            eng_state  <= ST_DONE;
            eng_result <= KD_KEX_RES_REPLAY;
          end else begin
            eng_state   <= ST_BLOCK;
            eng_decrypt <= 1'b1;
          end
        end

        default: begin
          eng_state <= ST_IDLE;
          eng_decrypt <= 1'b0;
          eng_ks_ready <= 1'b0;
          eng_block <= {BLOCK_W{1'b0}};
          eng_writing <= 1'b0;
          eng_rd_row <= {ROWS_W{1'b0}};
          eng_rd_got <= {ROWS_W{1'b0}};
          eng_wr_row <= {ROWS_W{1'b0}};
        end
      endcase
    end
  end

  // job parameters
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      eng_kind <= KD_KEX_JOB_TX;
      eng_dir <= 1'b0;
      eng_slot <= {KD_KEX_SLOT_W{1'b0}};
      eng_type <= 8'd0;
      eng_len <= {KD_KEX_LEN_W{1'b0}};
      eng_seq <= {KD_KEX_SEQ_W{1'b0}};
      eng_id <= {KD_KEX_ID_W{1'b0}};
      eng_rx_tag <= {BLK_W{1'b0}};
    end else if (stop || eng_wipe) begin
      eng_kind <= KD_KEX_JOB_TX;
      eng_dir <= 1'b0;
      eng_slot <= {KD_KEX_SLOT_W{1'b0}};
      eng_type <= 8'd0;
      eng_len <= {KD_KEX_LEN_W{1'b0}};
      eng_seq <= {KD_KEX_SEQ_W{1'b0}};
      eng_id <= {KD_KEX_ID_W{1'b0}};
      eng_rx_tag <= {BLK_W{1'b0}};
    end else if (eng_state == ST_IDLE && job_start) begin
      eng_kind <= job_kind;
      eng_dir <= job_dir;
      eng_slot <= job_slot;
      eng_type <= job_type;
      eng_len <= job_len;
      eng_seq <= job_seq;
      eng_id <= job_dir ? id_rx : id_tx;
      eng_rx_tag <= job_tag;
    end
  end

  // block data and tag
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      eng_data <= {BLK_W{1'b0}};
      eng_tag  <= {BLK_W{1'b0}};
    end else if (stop || eng_wipe) begin
      eng_data <= {BLK_W{1'b0}};
      eng_tag  <= {BLK_W{1'b0}};
    end else begin
      if (eng_rd_pending) begin
        eng_data[BLK_W-1-DATA_W*eng_rd_got[1:0]-:DATA_W] <= mem_rdata;
      end else if (eng_combine && eng_need_ks) begin
        eng_data <= eng_combined;
      end

      if ((eng_state == ST_HKEY || eng_j0_wait) && aes_done) begin
        eng_tag <= aes_out;
      end else if (eng_state == ST_FINAL && !ghs_busy && eng_kind == KD_KEX_JOB_TX) begin
        eng_tag <= eng_tag ^ ghs_hash;
      end
    end
  end

  // outputs
  assign job_busy = eng_state != ST_IDLE;
  assign job_done = eng_state == ST_DONE && !stop;
  assign job_result = eng_result;
  assign job_out = (job_done && eng_kind != KD_KEX_JOB_RX && eng_result == KD_KEX_RES_OK) ?
      eng_tag : {BLK_W{1'b0}};
  assign floor_req = eng_state == ST_FLOOR && eng_tag_match && !stop;
  assign floor_seq = eng_seq;

endmodule
