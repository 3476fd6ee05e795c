// Channel keys, hash keys, the transmit sequence number and the receive
// floor, with the two key loads and the zeroize sequencer. A receive load
// waits until the engine is between jobs and is then applied in one cycle.
// Zeroize holds stop high from its command to the end of the row sweep.
module kd_kex_keys (
    clk,
    rst_n,
    zero_cmd,
    key_ld_tx,
    key_ld_rx,
    key_ld_key,
    key_ld_seq,
    key_ld_refuse,
    send_acc,
    tx_busy,
    engine_idle,
    hkey_done_tx,
    hkey_done_rx,
    job_out,
    floor_req,
    floor_seq,
    floor_ok,
    stop,
    zero_start,
    zero_busy,
    zero_row,
    tx_load,
    rx_apply,
    rx_load_pend,
    key_tx,
    key_rx,
    hkey_tx,
    hkey_rx,
    tx_key_valid,
    rx_key_valid,
    tx_key_busy,
    rx_key_busy,
    key_usable,
    tx_seq,
    rx_floor
);

  `include "kd_kex.vh"

  input wire clk;
  input wire rst_n;
  // commands
  input wire zero_cmd;
  input wire key_ld_tx;
  input wire key_ld_rx;
  input wire [KD_KEX_KEY_W-1:0] key_ld_key;
  input wire [KD_KEX_SEQ_W-1:0] key_ld_seq;
  output wire key_ld_refuse;
  input wire send_acc;
  // slots and engine
  input wire tx_busy;
  input wire engine_idle;
  input wire hkey_done_tx;
  input wire hkey_done_rx;
  input wire [KD_KEX_BLK_W-1:0] job_out;
  input wire floor_req;
  input wire [KD_KEX_SEQ_W-1:0] floor_seq;
  output wire floor_ok;
  // zeroize
  output wire stop;
  output wire zero_start;
  output reg zero_busy;
  output reg [KD_KEX_ROW_W-1:0] zero_row;
  // loads
  output wire tx_load;
  output wire rx_apply;
  output reg rx_load_pend;
  // installed values
  output reg [KD_KEX_KEY_W-1:0] key_tx;
  output reg [KD_KEX_KEY_W-1:0] key_rx;
  output reg [KD_KEX_BLK_W-1:0] hkey_tx;
  output reg [KD_KEX_BLK_W-1:0] hkey_rx;
  output reg tx_key_valid;
  output reg rx_key_valid;
  output reg tx_key_busy;
  output wire rx_key_busy;
  output wire key_usable;
  output reg [KD_KEX_SEQ_W-1:0] tx_seq;
  output reg [KD_KEX_SEQ_W-1:0] rx_floor;

  localparam [KD_KEX_ROW_W-1:0] ROW_LAST = {KD_KEX_ROW_W{1'b1}};

  // zeroize
  // a further zeroize while one runs starts the overwrite again
  assign zero_start = zero_cmd;
  assign stop = zero_busy || zero_cmd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_busy <= 1'b0;
      zero_row  <= {KD_KEX_ROW_W{1'b0}};
    end else if (zero_start) begin
      zero_busy <= 1'b1;
      zero_row  <= {KD_KEX_ROW_W{1'b0}};
    end else if (zero_busy) begin
      zero_row <= zero_row + 1'b1;
      if (zero_row == ROW_LAST) begin
        zero_busy <= 1'b0;
      end
    end
  end

  // loads
  reg rx_hkey_pend;
  reg [KD_KEX_KEY_W-1:0] key_rx_next;
  reg [KD_KEX_SEQ_W-1:0] floor_next;

  // zero_busy, not stop: the command input must not reach the refusal that gates it
  assign key_ld_refuse = tx_busy || tx_key_busy || zero_busy;
  assign tx_load = key_ld_tx && !key_ld_refuse;
  assign rx_apply = rx_load_pend && engine_idle && !stop;
  assign rx_key_busy = rx_load_pend || rx_hkey_pend;
  assign key_usable = rx_key_valid || rx_hkey_pend;
  assign floor_ok = (floor_seq > rx_floor);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_tx       <= {KD_KEX_KEY_W{1'b0}};
      key_rx       <= {KD_KEX_KEY_W{1'b0}};
      hkey_tx      <= {KD_KEX_BLK_W{1'b0}};
      hkey_rx      <= {KD_KEX_BLK_W{1'b0}};
      tx_key_valid <= 1'b0;
      rx_key_valid <= 1'b0;
      tx_key_busy  <= 1'b0;
      rx_hkey_pend <= 1'b0;
      tx_seq       <= {KD_KEX_SEQ_W{1'b0}};
      rx_floor     <= {KD_KEX_SEQ_W{1'b0}};
    end else if (stop) begin
      key_tx       <= {KD_KEX_KEY_W{1'b0}};
      key_rx       <= {KD_KEX_KEY_W{1'b0}};
      hkey_tx      <= {KD_KEX_BLK_W{1'b0}};
      hkey_rx      <= {KD_KEX_BLK_W{1'b0}};
      tx_key_valid <= 1'b0;
      rx_key_valid <= 1'b0;
      tx_key_busy  <= 1'b0;
      rx_hkey_pend <= 1'b0;
      tx_seq       <= {KD_KEX_SEQ_W{1'b0}};
      rx_floor     <= {KD_KEX_SEQ_W{1'b0}};
    end else begin
      // transmit
      if (tx_load) begin
        key_tx       <= key_ld_key;
        tx_seq       <= key_ld_seq;
        hkey_tx      <= {KD_KEX_BLK_W{1'b0}};
        tx_key_valid <= 1'b0;
        tx_key_busy  <= 1'b1;
      end else if (send_acc) begin
        tx_seq <= tx_seq + 1'b1;
      end
      if (hkey_done_tx) begin
        hkey_tx      <= job_out;
        tx_key_valid <= 1'b1;
        tx_key_busy  <= 1'b0;
      end

      // receive
      if (rx_apply) begin
        key_rx       <= key_rx_next;
        rx_floor     <= floor_next;
        hkey_rx      <= {KD_KEX_BLK_W{1'b0}};
        rx_key_valid <= 1'b0;
        rx_hkey_pend <= 1'b1;
      end else if (floor_req && floor_ok) begin
        rx_floor <= floor_seq;
      end
      if (hkey_done_rx) begin
        hkey_rx      <= job_out;
        rx_key_valid <= 1'b1;
        rx_hkey_pend <= 1'b0;
      end
    end
  end

  // A receive load during zeroize waits for its end. One given before the
  // zeroize command is wiped with the other keys.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_load_pend <= 1'b0;
      key_rx_next  <= {KD_KEX_KEY_W{1'b0}};
      floor_next   <= {KD_KEX_SEQ_W{1'b0}};
    end else if (key_ld_rx) begin
      rx_load_pend <= 1'b1;
      key_rx_next  <= key_ld_key;
      floor_next   <= key_ld_seq;
    end else if (zero_start || rx_apply) begin
      rx_load_pend <= 1'b0;
      key_rx_next  <= {KD_KEX_KEY_W{1'b0}};
      floor_next   <= {KD_KEX_SEQ_W{1'b0}};
    end
  end

endmodule
