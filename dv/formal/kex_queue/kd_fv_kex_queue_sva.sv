// Engine job queue properties as concurrent assertions, against a plain list of the live jobs

// disable iff reads the reset as a plain signal, which lint takes for a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module kd_fv_kex_queue_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       kill_rx,
    input logic       push_ok,
    input logic       push,
    input logic [4:0] push_entry,
    input logic       pop,
    input logic       head_valid,
    input logic [4:0] head_entry,
    input logic       dead_any,
    input logic       empty,
    input logic [3:0] count,
    input logic [9:0] live,
    input logic [49:0] entries
);

  `include "kd_kex.vh"

  localparam DIR_BIT = KD_KEX_SLOT_W;

  // A start takes the head, then a receive load drops the receive jobs, then the request of the
  // cycle joins at the end.
  logic [4:0] list[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || flush) begin
      list.delete();
    end else begin
      automatic logic [4:0] kept[$];
      for (int index = 0; index < list.size(); index++) begin
        if (!(index == 0 && pop && head_valid) && !(kill_rx && list[index][DIR_BIT]))
          kept.push_back(list[index]);
      end
      if (push) kept.push_back(push_entry);
      list = kept;
    end
  end

  // live entries of the queue in order
  logic [4:0] live_list[$];

  always_comb begin
    live_list.delete();
    for (int index = 0; index < 10; index++) begin
      if (index < count && live[index]) live_list.push_back(entries[5*index+:5]);
    end
  end

  a_same_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) live_list == list)
  else $error("the live queue entries are not the jobs requested and not started");

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == 0) && (!empty || list.size() == 0))
  else $error("queue empty flag disagrees with its jobs");

  a_head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |->
      list.size() != 0 && head_entry == list[0])
  else $error("queue head %h is not the oldest live job", head_entry);

  a_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) push && !flush |-> push_ok)
  else $error("job request dropped by the queue");

  a_head_waits_for_dead :
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid && list.size() != 0 |-> dead_any)
  else $error("queue holds a live job but shows no head");

endmodule

bind kd_kex_queue kd_fv_kex_queue_sva u_fv_queue_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .kill_rx   (kill_rx),
    .push_ok   (push_ok),
    .push      (push),
    .push_entry(push_entry),
    .pop       (pop),
    .head_valid(head_valid),
    .head_entry(head_entry),
    .dead_any  (dead_any),
    .empty     (empty),
    .count     (count),
    .live      (live),
    .entries   ({entry[9], entry[8], entry[7], entry[6], entry[5], entry[4], entry[3], entry[2], entry[1],
                 entry[0]})
);
