// Environment of the M52 miter, checked in the whole channel

// disable iff reads the reset as a plain signal, which lint takes for a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module kd_pair_env_sva (
    input logic clk,
    input logic rst_n,
    input logic rxm_req,
    input logic rxm_gnt,
    input logic rxm_rvalid,
    input logic job_start,
    input logic rx_job_ok
);

  int job_age;

  always_ff @(posedge clk) begin
    if (job_start) job_age <= 0;
    else job_age <= job_age + 1;
  end

  a_env_rx_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rxm_gnt |-> rxm_req)
  else $error("receive data port granted without a request");

  a_env_rx_data :
  assert property (@(posedge clk) disable iff (!rst_n) rxm_rvalid == $past(rxm_gnt))
  else $error("receive read data not in the cycle after its grant");

  a_env_rx_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rxm_req && !rxm_gnt |=> !rxm_req || rxm_gnt)
  else $error("receive data port read waited two cycles");

  a_env_job_length :
  assert property (@(posedge clk) disable iff (!rst_n) rx_job_ok |-> job_age >= 7)
  else $error("receive job passed %0d cycles after its start", job_age + 1);

endmodule

bind kd_kex_slots kd_pair_env_sva u_pair_env_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .rxm_req   (rxm_req),
    .rxm_gnt   (rxm_gnt),
    .rxm_rvalid(rxm_rvalid),
    .job_start (job_start),
    .rx_job_ok (rx_job_ok)
);
