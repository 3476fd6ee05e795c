// Formal harness for the trail trace sequencer at two layers each way
module kd_fv_tti_seq (
    input wire clk,
    input wire rst_n,
    input wire fetch_req,
    input wire rx_push,
    input wire rx_need_exp,
    input wire rx_need_wr,
    input wire win_rd_req,
    input wire win_wr_req
);

  localparam RX_LAYERS = 2;
  localparam TX_LAYERS = 2;
  localparam QUEUE = 2;
  localparam SPACING = 12;

  wire       fetch_busy;
  wire [0:0] head_payload;
  wire       rx_busy;
  wire       rx_lost;
  wire       op_valid;
  wire [2:0] op_kind;
  wire [0:0] op_layer;
  wire       grant_fetch;
  wire       grant_rx;
  wire       grant_win;

  kd_tti_seq #(
      .RX_LAYERS(RX_LAYERS),
      .TX_LAYERS(TX_LAYERS),
      .LAYER_W  (1),
      .QUEUE    (QUEUE),
      .PAYLOAD_W(1),
      .DRAIN    (4)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .fetch_req   (fetch_req),
      .fetch_busy  (fetch_busy),
      .rx_push     (rx_push),
      .rx_need_exp (rx_need_exp),
      .rx_need_wr  (rx_need_wr),
      .rx_payload  (1'b0),
      .head_payload(head_payload),
      .rx_busy     (rx_busy),
      .rx_lost     (rx_lost),
      .win_rd_req  (win_rd_req),
      .win_wr_req  (win_wr_req),
      .op_valid    (op_valid),
      .op_kind     (op_kind),
      .op_layer    (op_layer),
      .grant_fetch (grant_fetch),
      .grant_rx    (grant_rx),
      .grant_win   (grant_win)
  );

  // reset first, then free
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Inputs as the unit gives them: fetches and received frames at least SPACING cycles apart
  // (a frame is 408), and one window access at a time, its write-back only after its read.
  reg [4:0] fetch_gap_q;
  reg [4:0] rx_gap_q;
  reg win_read_q;
  reg win_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_gap_q <= SPACING;
      rx_gap_q    <= SPACING;
      win_read_q  <= 1'b0;
      win_write_q <= 1'b0;
    end else begin
      fetch_gap_q <= fetch_req ? 5'd1 : (fetch_gap_q == SPACING ? fetch_gap_q : fetch_gap_q + 5'd1);
      rx_gap_q <= rx_push ? 5'd1 : (rx_gap_q == SPACING ? rx_gap_q : rx_gap_q + 5'd1);
      if (win_rd_req) win_read_q <= 1'b1;
      else if (grant_win && op_kind == 3'd4) win_read_q <= 1'b0;
      if (win_wr_req) win_write_q <= 1'b1;
      else if (grant_win && op_kind == 3'd5) win_write_q <= 1'b0;
    end
  end

  always @* begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (!fetch_req || fetch_gap_q == SPACING);
    assume (!rx_push || rx_gap_q == SPACING);
    assume (!(win_rd_req || win_wr_req) || (!win_read_q && !win_write_q));
    assume (!(win_rd_req && win_wr_req));
  end

  // reference: bytes queued and not yet given their compare step, and the age of a fetch
  reg [3:0] queued_q;
  reg [3:0] fetch_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q    <= 4'd0;
      fetch_age_q <= 4'd0;
    end else begin
      queued_q <= queued_q + ((rx_push && !rx_lost) ? RX_LAYERS : 0) -
          (grant_rx && op_kind == 3'd1);
      if (fetch_req) fetch_age_q <= 4'd1;
      else if (fetch_busy) fetch_age_q <= fetch_age_q + 4'd1;
      else fetch_age_q <= 4'd0;
    end
  end

  always @(posedge clk) begin
    if (started_q && rst_n) begin
      a_one_access :
      assert (!(grant_fetch && grant_rx) && !(grant_fetch && grant_win) &&
                             !(grant_rx && grant_win));
      a_access_is_grant : assert (op_valid == (grant_fetch || grant_rx || grant_win));
      a_no_byte_lost : assert (!rx_lost);
      a_queue_accounted : assert (rx_busy || queued_q == 0);
      a_queue_bound : assert (queued_q <= QUEUE * RX_LAYERS);
      a_fetch_in_time : assert (fetch_age_q <= TX_LAYERS + 1);
    end
    c_frame_queued : cover (started_q && rst_n && queued_q == RX_LAYERS);
    c_fetch_first : cover (started_q && rst_n && grant_fetch && rx_busy && win_read_q);
    c_window_write : cover (started_q && rst_n && grant_win && op_kind == 3'd5);
  end

endmodule
