// Delay measurement of one TCM level. A start inverts the originated DMti bit from the next word
// 102 that enters the transmit stage, and the level then counts the later words 102 that leave it.
// The count taken by the first received frame with the new value after one with the old value
// becomes the result once three qualified frames in a row carry the new value. The DMti of every
// qualified frame is also kept for loopback.
module kd_tcm_dm (
    clk,
    rst_n,
    dm_mode,
    start,
    tx_dm_word,
    rx_dm_word,
    rec_valid,
    rec_qualified,
    rec_dm,
    lof,
    lom,
    lane_align,
    dm_send,
    dm_loop,
    running,
    done,
    failed,
    result,
    ev_done,
    ev_failed
);

  `include "kd_tcm.vh"

  input wire clk;
  input wire rst_n;
  input wire [KD_TCM_MODE_W-1:0] dm_mode;
  input wire start;
  input wire tx_dm_word;
  input wire rx_dm_word;
  input wire rec_valid;
  input wire rec_qualified;
  input wire rec_dm;
  input wire lof;
  input wire lom;
  input wire lane_align;
  output wire dm_send;
  output reg dm_loop;
  output reg running;
  output reg done;
  output reg failed;
  output reg [KD_TCM_DM_W-1:0] result;
  output reg ev_done;
  output reg ev_failed;

  localparam RUN_W = 2;

  wire accept = start && !running && (dm_mode == KD_TCM_DM_ORIGINATE);

  // The inversion waits for a word 102 that has not yet taken the bit. tx_dm_word comes a cycle
  // after its word took the bit, so flip_seen_q tells whether that word went out inverted.
  reg dm_value_q;
  reg flip_q;
  reg flip_seen_q;
  reg counting_q;
  reg [KD_TCM_DM_W-1:0] count_q;
  reg [KD_TCM_DM_W-1:0] snap_q;
  reg [KD_TCM_DM_W-1:0] first_q;
  reg [RUN_W-1:0] run_q;

  assign dm_send = dm_value_q ^ flip_q;

  wire frame0 = tx_dm_word && flip_seen_q;
  wire count_up = tx_dm_word && counting_q;
  wire [KD_TCM_DM_W-1:0] count_next = count_up ? count_q + 1'b1 : count_q;

  // end conditions
  wire line_fail = lof || lom || !lane_align;
  wire mode_fail = (dm_mode != KD_TCM_DM_ORIGINATE);
  wire frame_fail = rec_valid && !rec_qualified;
  wire limit_fail = count_up && (count_q == KD_TCM_DM_LIMIT);
  wire fail = running && (line_fail || mode_fail || frame_fail || limit_fail);

  // received bit against the new value, after the old one in the qualified frame before
  wire taken = rec_valid && rec_qualified && !flip_q;
  wire new_value = (rec_dm == dm_value_q);
  wire candidate = taken && new_value && (dm_loop != dm_value_q);
  wire confirm = taken && new_value && (run_q != {RUN_W{1'b0}});
  wire finish = running && confirm && (run_q == KD_TCM_DM_FRAMES[RUN_W-1:0] - 1'b1) && !fail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running     <= 1'b0;
      done        <= 1'b0;
      failed      <= 1'b0;
      result      <= {KD_TCM_DM_W{1'b0}};
      dm_value_q  <= 1'b0;
      flip_q      <= 1'b0;
      flip_seen_q <= 1'b0;
      counting_q  <= 1'b0;
      count_q     <= {KD_TCM_DM_W{1'b0}};
      snap_q      <= {KD_TCM_DM_W{1'b0}};
      first_q     <= {KD_TCM_DM_W{1'b0}};
      run_q       <= {RUN_W{1'b0}};
      ev_done     <= 1'b0;
      ev_failed   <= 1'b0;
    end else begin
      ev_done     <= finish;
      ev_failed   <= fail;
      flip_seen_q <= flip_q && !frame0;

      if (rx_dm_word) begin
        snap_q <= count_next;
      end

      if (accept) begin
        running    <= 1'b1;
        done       <= 1'b0;
        failed     <= 1'b0;
        result     <= {KD_TCM_DM_W{1'b0}};
        flip_q     <= 1'b1;
        counting_q <= 1'b0;
        count_q    <= {KD_TCM_DM_W{1'b0}};
        run_q      <= {RUN_W{1'b0}};
      end else if (fail) begin
        running    <= 1'b0;
        failed     <= 1'b1;
        flip_q     <= 1'b0;
        counting_q <= 1'b0;
      end else if (finish) begin
        running    <= 1'b0;
        done       <= 1'b1;
        result     <= first_q;
        counting_q <= 1'b0;
      end else if (running) begin
        // frame 0 leaves with the new value
        if (frame0) begin
          dm_value_q <= !dm_value_q;
          flip_q     <= 1'b0;
          counting_q <= 1'b1;
        end
        count_q <= count_next;

        // candidate and its persistence
        if (candidate) begin
          first_q <= snap_q;
          run_q   <= 2'd1;
        end else if (confirm) begin
          run_q <= run_q + 1'b1;
        end else if (taken) begin
          run_q <= {RUN_W{1'b0}};
        end
      end
    end
  end

  // looped-back bit, also the old value a candidate must follow
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_loop <= 1'b0;
    end else if (rec_valid && rec_qualified) begin
      dm_loop <= rec_dm;
    end
  end

endmodule
