// Access sequencer of the trail trace tables. Each cycle it grants at most
// one table access: the transmit fetches of a frame first, then the bytes of
// the oldest queued receive frame, then the window. A receive frame gives
// each layer a compare read, an expected read while the byte is in SAPI or
// DAPI, and a write once its word is complete.
module kd_tti_seq #(
    parameter RX_LAYERS = 8,
    parameter TX_LAYERS = 7,
    parameter LAYER_W   = 3,
    parameter QUEUE     = 2,
    parameter PAYLOAD_W = 8,
    parameter DRAIN     = 4
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // transmit fetch of one frame
    input  wire                 fetch_req,
    output wire                 fetch_busy,
    // receive queue
    input  wire                 rx_push,
    input  wire                 rx_need_exp,
    input  wire                 rx_need_wr,
    input  wire [PAYLOAD_W-1:0] rx_payload,
    output wire [PAYLOAD_W-1:0] head_payload,
    output wire                 rx_busy,
    output wire                 rx_lost,
    // window read and write-back, each held until granted
    input  wire                 win_rd_req,
    input  wire                 win_wr_req,
    // granted access
    output wire                 op_valid,
    output reg  [          2:0] op_kind,
    output wire [  LAYER_W-1:0] op_layer,
    output wire                 grant_fetch,
    output wire                 grant_rx,
    output wire                 grant_win
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_tti.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam QUEUE_W = (QUEUE > 1) ? $clog2(QUEUE) : 1;
  localparam COUNT_W = $clog2(QUEUE + 1);
  localparam DRAIN_W = $clog2(DRAIN + 1);
  localparam ENTRY_W = PAYLOAD_W + 2;

  localparam [1:0] PHASE_CMP = 2'd0;
  localparam [1:0] PHASE_EXP = 2'd1;
  localparam [1:0] PHASE_WR = 2'd2;

  // transmit fetch
  reg fetch_pend;
  reg [LAYER_W-1:0] fetch_layer;
  wire fetch_last = (fetch_layer == TX_LAYERS[LAYER_W-1:0] - 1'b1);

  // receive queue, oldest entry at head
  reg [ENTRY_W*QUEUE-1:0] queue_entries;
  reg [QUEUE_W-1:0] queue_head;
  reg [COUNT_W-1:0] queue_count;
  reg [DRAIN_W-1:0] drain_count;
  reg [LAYER_W-1:0] rx_layer;
  reg [1:0] rx_phase;

  wire [ENTRY_W-1:0] head_entry = queue_entries[ENTRY_W*queue_head+:ENTRY_W];
  wire head_need_exp = head_entry[PAYLOAD_W+1];
  wire head_need_wr = head_entry[PAYLOAD_W];
  wire rx_ready = (queue_count != {COUNT_W{1'b0}}) && (drain_count == {DRAIN_W{1'b0}});
  wire rx_layer_last = (rx_layer == RX_LAYERS[LAYER_W-1:0] - 1'b1);

  // window
  reg win_rd_pend;
  reg win_wr_pend;
  wire win_pend = win_rd_pend || win_wr_pend;

  // priority
  assign grant_fetch = fetch_pend;
  assign grant_rx = rx_ready && !fetch_pend;
  assign grant_win = win_pend && !fetch_pend && !rx_ready;
  assign op_valid = grant_fetch || grant_rx || grant_win;
  assign op_layer = grant_fetch ? fetch_layer : rx_layer;

  always @(*) begin
    if (grant_fetch) begin
      op_kind = KD_TTI_OP_FETCH;
    end else if (grant_rx) begin
      case (rx_phase)
        PHASE_EXP: op_kind = KD_TTI_OP_EXP;
        PHASE_WR:  op_kind = KD_TTI_OP_WR;
        default:   op_kind = KD_TTI_OP_CMP;
      endcase
    end else if (win_wr_pend) begin
      op_kind = KD_TTI_OP_WIN_WR;
    end else begin
      op_kind = KD_TTI_OP_WIN_RD;
    end
  end

  // next receive step of the head frame
  wire layer_done = (rx_phase == PHASE_WR) ||
      (rx_phase == PHASE_EXP && !head_need_wr) ||
      (rx_phase == PHASE_CMP && !head_need_exp && !head_need_wr);
  wire frame_done = grant_rx && layer_done && rx_layer_last;
  wire queue_full = (queue_count == QUEUE[COUNT_W-1:0]);
  wire push_taken = rx_push && (!queue_full || frame_done);

  assign rx_lost = rx_push && !push_taken;
  assign fetch_busy = fetch_pend;
  assign rx_busy = (queue_count != {COUNT_W{1'b0}});
  assign head_payload = head_entry[PAYLOAD_W-1:0];

  wire [QUEUE_W-1:0] queue_tail_sum = queue_head + queue_count[QUEUE_W-1:0] -
      {{(QUEUE_W - 1) {1'b0}}, frame_done};
  reg [QUEUE_W-1:0] queue_tail;

  always @(*) begin
    if (QUEUE == 1) begin
      queue_tail = {QUEUE_W{1'b0}};
    end else if ({1'b0, queue_tail_sum} >= QUEUE) begin
      queue_tail = queue_tail_sum - QUEUE[QUEUE_W-1:0];
    end else begin
      queue_tail = queue_tail_sum;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pend  <= 1'b0;
      fetch_layer <= {LAYER_W{1'b0}};
      queue_head  <= {QUEUE_W{1'b0}};
      queue_count <= {COUNT_W{1'b0}};
      drain_count <= {DRAIN_W{1'b0}};
      rx_layer    <= {LAYER_W{1'b0}};
      rx_phase    <= PHASE_CMP;
      win_rd_pend <= 1'b0;
      win_wr_pend <= 1'b0;
    end else begin
      // fetch, restarted by a new request
      if (fetch_req) begin
        fetch_pend  <= 1'b1;
        fetch_layer <= {LAYER_W{1'b0}};
      end else if (grant_fetch) begin
        fetch_pend  <= !fetch_last;
        fetch_layer <= fetch_last ? {LAYER_W{1'b0}} : fetch_layer + 1'b1;
      end

      // receive steps
      if (grant_rx) begin
        if (layer_done) begin
          rx_phase <= PHASE_CMP;
          rx_layer <= rx_layer_last ? {LAYER_W{1'b0}} : rx_layer + 1'b1;
        end else if (rx_phase == PHASE_CMP && head_need_exp) begin
          rx_phase <= PHASE_EXP;
        end else begin
          rx_phase <= PHASE_WR;
        end
      end

      // Results of the last frame must reach the acceptance state before
      // the next frame's addresses are formed, so frames start DRAIN apart.
      if (frame_done) begin
        drain_count <= DRAIN[DRAIN_W-1:0];
      end else if (drain_count != {DRAIN_W{1'b0}}) begin
        drain_count <= drain_count - 1'b1;
      end

      if (frame_done) begin
        queue_head <= (queue_head == QUEUE[QUEUE_W-1:0] - 1'b1) ? {QUEUE_W{1'b0}} : queue_head + 1'b1;
      end
      queue_count <= queue_count + {{(COUNT_W - 1) {1'b0}}, push_taken} -
          {{(COUNT_W - 1) {1'b0}}, frame_done};

      // window
      win_rd_pend <= win_rd_req || (win_rd_pend && !(grant_win && !win_wr_pend));
      win_wr_pend <= win_wr_req || (win_wr_pend && !grant_win);
    end
  end

  always @(posedge clk) begin
    if (push_taken) begin
      queue_entries[ENTRY_W*queue_tail+:ENTRY_W] <= {rx_need_exp, rx_need_wr, rx_payload};
    end
  end

endmodule
