// kd_kex_eng checks

module kd_kex_eng_sva (
    input logic         pclk,
    input logic         presetn,
    input logic         stop,
    input logic         job_start,
    input logic [  1:0] job_kind,
    input logic [  8:0] job_len,
    input logic [ 63:0] job_seq,
    input logic [255:0] key_tx,
    input logic         job_busy,
    input logic         job_done,
    input logic [  1:0] job_result,
    input logic [127:0] job_out,
    input logic         floor_req,
    input logic         floor_ok,
    input logic         mem_req,
    input logic         mem_we,
    input logic         mem_gnt,
    input logic         mem_rdouble,
    // working registers
    input logic [127:0] aes_state,
    input logic [127:0] aes_key_prev,
    input logic [127:0] aes_key_cur,
    input logic [  3:0] aes_round,
    input logic [127:0] ghs_operand,
    input logic [127:0] ghs_acc,
    input logic [  3:0] ghs_count,
    input logic [127:0] eng_data,
    input logic [127:0] eng_tag,
    input logic [127:0] eng_rx_tag,
    input logic [ 63:0] eng_seq,
    input logic [ 31:0] eng_id,
    input logic [  8:0] eng_len,
    input logic [  7:0] eng_type,
    input logic [  3:0] eng_block,
    input logic         eng_tag_match
);

  `include "kd_kex.vh"

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !presetn;

  wire working_zero = aes_state == '0 && aes_key_prev == '0 && aes_key_cur == '0 &&
      aes_round == '0 && ghs_operand == '0 && ghs_acc == '0 && ghs_count == '0 &&
      eng_data == '0 && eng_tag == '0 && eng_rx_tag == '0 && eng_seq == '0 && eng_id == '0 &&
      eng_len == '0 && eng_type == '0 && eng_block == '0 && !eng_tag_match;

  // job protocol
  a_start_when_idle :
  assert property (@(posedge pclk) disable iff (in_reset) job_start |-> !job_busy);

  a_start_length :
  assert property (@(posedge pclk) disable iff (in_reset)
    job_start && job_kind != KD_KEX_JOB_HKEY |-> job_len >= 1 && job_len <= KD_KEX_MAX_LEN);

  a_done_while_busy :
  assert property (@(posedge pclk) disable iff (in_reset) job_done |-> job_busy);

  a_out_only_at_done :
  assert property (@(posedge pclk) disable iff (in_reset) !job_done |-> job_out == '0);

  // stop
  a_no_request_in_stop :
  assert property (@(posedge pclk) disable iff (in_reset) stop |-> !mem_req);

  a_no_done_in_stop :
  assert property (@(posedge pclk) disable iff (in_reset) stop |-> !job_done && !floor_req);

  a_stop_clears :
  assert property (@(posedge pclk) disable iff (in_reset) stop |=> working_zero && !job_busy);

  // Every job ends by a wipe or a stop, so an idle engine holds no key material either.
  a_idle_clear :
  assert property (@(posedge pclk) disable iff (in_reset) !job_busy |-> working_zero);

  // job kind, tag pass and read data of the running job
  logic [1:0] job_kind_q;
  logic floor_passed;
  logic read_due;
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      job_kind_q <= KD_KEX_JOB_TX;
      floor_passed <= 1'b0;
      read_due <= 1'b0;
    end else begin
      read_due <= mem_req && mem_gnt && !mem_we;
      if (job_start) begin
        job_kind_q   <= job_kind;
        floor_passed <= 1'b0;
      end else if (floor_req && floor_ok) begin
        floor_passed <= 1'b1;
      end
    end
  end

  a_floor_only_rx :
  assert property (@(posedge pclk) disable iff (in_reset)
    floor_req |-> job_busy && job_kind_q == KD_KEX_JOB_RX);

  a_hkey_no_port :
  assert property (@(posedge pclk) disable iff (in_reset)
    job_busy && job_kind_q == KD_KEX_JOB_HKEY |-> !mem_req);

  a_rx_writes_after_floor :
  assert property (@(posedge pclk) disable iff (in_reset)
    mem_req && mem_we && job_kind_q == KD_KEX_JOB_RX |-> floor_passed);

  a_no_write_with_read_due :
  assert property (@(posedge pclk) disable iff (in_reset) read_due |-> !(mem_req && mem_we));

  a_double_ends_job :
  assert property (@(posedge pclk) disable iff (in_reset)
    read_due && mem_rdouble && job_busy && !job_done && !stop |=>
      stop || (job_done && job_result == KD_KEX_RES_ECC));

  // The transmit sequence number rises from job to job under one key, so no IV repeats. A change
  // of key_tx starts the tracking afresh.
  logic tx_seen;
  logic [63:0] tx_last_seq;
  logic [255:0] key_tx_q;
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      tx_seen <= 1'b0;
      tx_last_seq <= '0;
      key_tx_q <= '0;
    end else begin
      key_tx_q <= key_tx;
      if (job_start && job_kind == KD_KEX_JOB_TX) begin
        tx_seen <= 1'b1;
        tx_last_seq <= job_seq;
      end else if (key_tx != key_tx_q) begin
        tx_seen <= 1'b0;
      end
    end
  end

  a_tx_seq_rises :
  assert property (@(posedge pclk) disable iff (in_reset)
    job_start && job_kind == KD_KEX_JOB_TX && tx_seen && key_tx == key_tx_q |->
      job_seq > tx_last_seq);

  a_outputs_known :
  assert property (@(posedge pclk) disable iff (in_reset) !$isunknown(
      {job_busy, job_done, mem_req, mem_we, floor_req}
  ));

endmodule

bind kd_kex_eng kd_kex_eng_sva u_kd_kex_eng_sva (
    .pclk         (pclk),
    .presetn      (presetn),
    .stop         (stop),
    .job_start    (job_start),
    .job_kind     (job_kind),
    .job_len      (job_len),
    .job_seq      (job_seq),
    .key_tx       (key_tx),
    .job_busy     (job_busy),
    .job_done     (job_done),
    .job_result   (job_result),
    .job_out      (job_out),
    .floor_req    (floor_req),
    .floor_ok     (floor_ok),
    .mem_req      (mem_req),
    .mem_we       (mem_we),
    .mem_gnt      (mem_gnt),
    .mem_rdouble  (mem_rdouble),
    .aes_state    (u_aes.aes_state),
    .aes_key_prev (u_aes.aes_key_prev),
    .aes_key_cur  (u_aes.aes_key_cur),
    .aes_round    (u_aes.aes_round),
    .ghs_operand  (u_ghash.ghs_operand),
    .ghs_acc      (u_ghash.ghs_acc),
    .ghs_count    (u_ghash.ghs_count),
    .eng_data     (eng_data),
    .eng_tag      (eng_tag),
    .eng_rx_tag   (eng_rx_tag),
    .eng_seq      (eng_seq),
    .eng_id       (eng_id),
    .eng_len      (eng_len),
    .eng_type     (eng_type),
    .eng_block    (eng_block),
    .eng_tag_match(eng_tag_match)
);
