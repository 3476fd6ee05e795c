// Formal harness for the engine job queue against a plain list of the live jobs
module kd_fv_kex_queue (
    input wire       clk,
    input wire       rst_n_in,
    input wire       flush,
    input wire       kill_rx,
    input wire       push,
    input wire [4:0] push_entry,
    input wire       pop
);

  `include "kd_kex.vh"

  localparam DEPTH = KD_KEX_QUEUE;
  localparam EW = KD_KEX_ENTRY_W;
  localparam DIR_BIT = KD_KEX_SLOT_W;

  // reset first, then free
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  wire          rst_n = started_q && rst_n_in;

  wire          head_valid;
  wire [EW-1:0] head_entry;
  wire          empty;
  wire          full;

  kd_kex_queue u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .kill_rx   (kill_rx),
      .push      (push),
      .push_entry(push_entry),
      .pop       (pop),
      .head_valid(head_valid),
      .head_entry(head_entry),
      .empty     (empty),
      .full      (full)
  );

  // The slots never push into a full queue, and a push of a receive job never meets a receive
  // key load.
  always @* begin
    assume (!(push && full));
    assume (!(push && kill_rx && push_entry[DIR_BIT]));
  end

  // Reference list: the jobs requested and not yet started, flushed or dropped by a receive
  // load, oldest first. A start takes the head, then a receive load drops the receive jobs, then
  // the request of the cycle joins at the end.
  reg     [EW-1:0] list_q     [0:DEPTH-1];
  reg     [   3:0] list_count_q;
  reg     [EW-1:0] list_next  [0:DEPTH-1];
  reg     [   3:0] list_count;
  integer          index;
  integer          kept;

  always @* begin
    for (index = 0; index < DEPTH; index = index + 1) list_next[index] = {EW{1'b0}};
    kept = 0;
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (index < list_count_q && !(index == 0 && pop && head_valid) &&
          !(kill_rx && list_q[index][DIR_BIT])) begin
        list_next[kept] = list_q[index];
        kept = kept + 1;
      end
    end
    list_count = kept[3:0];
    if (push && list_count < DEPTH) begin
      list_next[list_count] = push_entry;
      list_count = list_count + 4'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_count_q <= 4'd0;
    end else if (flush) begin
      list_count_q <= 4'd0;
    end else begin
      list_count_q <= list_count;
      for (index = 0; index < DEPTH; index = index + 1) list_q[index] <= list_next[index];
    end
  end

  // live entries of the queue in order
  reg [EW-1:0] live_entry[0:DEPTH-1];
  reg [   3:0] live_count;
  reg [   3:0] dead_count;
  reg          same;

  always @* begin
    live_count = 4'd0;
    dead_count = 4'd0;
    for (index = 0; index < DEPTH; index = index + 1) live_entry[index] = {EW{1'b0}};
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (index < u_dut.count && u_dut.live[index]) begin
        live_entry[live_count] = u_dut.entry[index];
        live_count = live_count + 4'd1;
      end
      if (index < u_dut.count && !u_dut.live[index]) dead_count = dead_count + 4'd1;
    end
    same = live_count == list_count_q;
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (index < list_count_q && live_entry[index] != list_q[index]) same = 1'b0;
    end
  end

  always @* begin
    if (rst_n) begin
      a_head_in_order : assert (!head_valid || (list_count_q != 4'd0 && head_entry == list_q[0]));
      a_push_taken : assert (!push || flush || u_dut.push_ok);
      a_head_waits_for_dead : assert (head_valid || list_count_q == 4'd0 || dead_count != 4'd0);
      a_empty : assert (empty == (u_dut.count == 0) && (!empty || list_count_q == 4'd0));
      a_same_jobs : assert (same);
    end
  end

  // Helper invariants for the induction, each proved with the rest. Only receive entries are dead.
  // The live bit past the count is left stale by a removal from a full queue, and a push sets it
  // again, so it is not checked.
  reg entries_ok;

  always @* begin
    entries_ok = 1'b1;
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (index < u_dut.count && !u_dut.live[index] && !u_dut.entry[index][DIR_BIT]) entries_ok = 1'b0;
    end
  end

  always @* begin
    if (rst_n) begin
      h_count : assert (u_dut.count <= DEPTH);
      h_entries : assert (entries_ok);
    end
  end

  always @(posedge clk) begin
    c_drop_then_start : cover (rst_n && dead_count == 4'd2 && list_count_q == 4'd2);
  end

endmodule
