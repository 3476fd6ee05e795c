// Delay measurement of one TCM level. A start inverts the originated DMti value from the next
// transmitted frame, and the count of transmitted word 102s since that frame's own is taken when
// each received word 102 passes. The count of the first received frame with the new value
// becomes the result once the value has held for three qualified frames. The received DMti of
// every qualified frame is also kept for loopback.
module kd_tcm_dm (
    clk,
    rst_n,
    dm_mode,
    start,
    tx_frame_start,
    tx_dm_word,
    rx_dm_word,
    rec_valid,
    rec_qualified,
    rec_dm,
    lof,
    lom,
    lane_align,
    dm_value,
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
  input wire tx_frame_start;
  input wire tx_dm_word;
  input wire rx_dm_word;
  input wire rec_valid;
  input wire rec_qualified;
  input wire rec_dm;
  input wire lof;
  input wire lom;
  input wire lane_align;
  output reg dm_value;
  output reg dm_loop;
  output reg running;
  output reg done;
  output reg failed;
  output reg [KD_TCM_DM_W-1:0] result;
  output reg ev_done;
  output reg ev_failed;

  localparam RUN_W = 2;

  wire accept = start && !running && (dm_mode == KD_TCM_DM_ORIGINATE);

  reg flip_q;
  reg counting_q;
  reg [KD_TCM_DM_W-1:0] count_q;
  reg [KD_TCM_DM_W-1:0] snap_q;
  reg [KD_TCM_DM_W-1:0] first_q;
  reg [RUN_W-1:0] run_q;

  // end conditions
  wire line_fail = lof || lom || !lane_align;
  wire mode_fail = (dm_mode != KD_TCM_DM_ORIGINATE);
  wire frame_fail = rec_valid && !rec_qualified;
  wire limit_fail = tx_dm_word && !flip_q && counting_q && (count_q == KD_TCM_DM_LIMIT - 1'b1);
  wire fail = running && (line_fail || mode_fail || frame_fail || limit_fail);

  wire new_value = rec_valid && rec_qualified && !flip_q && (rec_dm == dm_value);
  wire held = new_value && (run_q == KD_TCM_DM_FRAMES[RUN_W-1:0] - 1'b1);
  wire finish = running && held && !fail;
  wire [KD_TCM_DM_W-1:0] first_count = (run_q == {RUN_W{1'b0}}) ? snap_q : first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      done       <= 1'b0;
      failed     <= 1'b0;
      flip_q     <= 1'b0;
      counting_q <= 1'b0;
      count_q    <= {KD_TCM_DM_W{1'b0}};
      snap_q     <= {KD_TCM_DM_W{1'b0}};
      first_q    <= {KD_TCM_DM_W{1'b0}};
      run_q      <= {RUN_W{1'b0}};
      dm_value   <= 1'b0;
      result     <= {KD_TCM_DM_W{1'b0}};
      ev_done    <= 1'b0;
      ev_failed  <= 1'b0;
    end else begin
      ev_done   <= finish;
      ev_failed <= fail;

      if (accept) begin
        running    <= 1'b1;
        done       <= 1'b0;
        failed     <= 1'b0;
        flip_q     <= 1'b1;
        counting_q <= 1'b0;
        count_q    <= {KD_TCM_DM_W{1'b0}};
        run_q      <= {RUN_W{1'b0}};
      end else if (fail) begin
        running <= 1'b0;
        failed  <= 1'b1;
        flip_q  <= 1'b0;
      end else if (finish) begin
        running <= 1'b0;
        done    <= 1'b1;
        result  <= first_count;
      end else if (running) begin
        // first frame with the new value
        if (flip_q && tx_frame_start) begin
          flip_q   <= 1'b0;
          dm_value <= !dm_value;
        end

        // frame count, from the word 102 of that frame on
        if (!flip_q && tx_dm_word) begin
          if (!counting_q) begin
            counting_q <= 1'b1;
          end else begin
            count_q <= count_q + 1'b1;
          end
        end

        // received value and its persistence
        if (new_value) begin
          run_q <= run_q + 1'b1;
          if (run_q == {RUN_W{1'b0}}) begin
            first_q <= snap_q;
          end
        end else if (rec_valid) begin
          run_q <= {RUN_W{1'b0}};
        end
      end

      if (rx_dm_word) begin
        snap_q <= count_q;
      end
    end
  end

  // looped-back bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_loop <= 1'b0;
    end else if (rec_valid && rec_qualified) begin
      dm_loop <= rec_dm;
    end
  end

endmodule
