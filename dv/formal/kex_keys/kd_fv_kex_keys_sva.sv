// Channel sequence number and floor properties as concurrent assertions

// disable iff reads the reset as a plain signal, which lint takes for a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module kd_fv_kex_keys_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        stop,
    input logic        zero_start,
    input logic        send_acc,
    input logic        tx_load,
    input logic [63:0] tx_seq,
    input logic        key_ld_rx,
    input logic [63:0] key_ld_seq,
    input logic        rx_apply,
    input logic        floor_req,
    input logic [63:0] floor_seq,
    input logic [63:0] rx_floor
);

  // last number taken by a send under the current key
  logic        sent;
  logic [63:0] sent_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent     <= 1'b0;
      sent_seq <= '0;
    end else if (stop || tx_load) begin
      sent <= 1'b0;
    end else if (send_acc) begin
      sent     <= 1'b1;
      sent_seq <= tx_seq;
    end
  end

  // the floor given with the last receive load, which waits through a zeroize sweep
  logic        loaded;
  logic [63:0] load_floor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded     <= 1'b0;
      load_floor <= '0;
    end else if (key_ld_rx) begin
      loaded     <= 1'b1;
      load_floor <= key_ld_seq;
    end else if (rx_apply || zero_start) begin
      loaded <= 1'b0;
    end
  end

  a_send_below_ones :
  assert property (@(posedge clk) disable iff (!rst_n) send_acc |-> tx_seq != '1)
  else $error("send accepted with the sequence number at all ones");

  a_send_seq_rises :
  assert property (@(posedge clk) disable iff (!rst_n) send_acc && sent |-> tx_seq > sent_seq)
  else $error("send took %h after %h under one key", tx_seq, sent_seq);

  a_apply_has_load :
  assert property (@(posedge clk) disable iff (!rst_n) rx_apply |-> loaded)
  else $error("receive key installed with no load waiting");

  a_floor_rises :
  assert property (@(posedge clk) disable iff (!rst_n) !stop && !rx_apply |=> rx_floor >= $past(rx_floor))
  else $error("receive floor fell without a key load or zeroize");

  a_floor_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !stop && !rx_apply && !(floor_req && floor_seq > rx_floor)
      |=> rx_floor == $past(rx_floor))
  else $error("receive floor moved without a passing tag");

  a_floor_to_seq :
  assert property (@(posedge clk) disable iff (!rst_n) !stop && !rx_apply && floor_req && floor_seq > rx_floor
      |=> rx_floor == $past(floor_seq))
  else $error("receive floor did not take the number of the passing tag");

  a_floor_by_load :
  assert property (@(posedge clk) disable iff (!rst_n) !stop && rx_apply |=> rx_floor == $past(load_floor))
  else $error("receive floor did not take the loaded value");

  a_floor_zeroized :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> rx_floor == '0)
  else $error("receive floor kept through a zeroize");

endmodule

bind kd_kex_keys kd_fv_kex_keys_sva u_fv_keys_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .stop      (stop),
    .zero_start(zero_start),
    .send_acc  (send_acc),
    .tx_load   (tx_load),
    .tx_seq    (tx_seq),
    .key_ld_rx (key_ld_rx),
    .key_ld_seq(key_ld_seq),
    .rx_apply  (rx_apply),
    .floor_req (floor_req),
    .floor_seq (floor_seq),
    .rx_floor  (rx_floor)
);
