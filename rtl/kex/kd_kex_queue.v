// Engine job queue, oldest entry at index 0. A receive key change marks the
// receive direction's entries dead, and dead entries leave one a cycle
// before the next job may start, so the order of the rest is kept.
module kd_kex_queue (
    clk,
    rst_n,
    flush,
    kill_rx,
    push,
    push_entry,
    pop,
    head_valid,
    head_entry,
    empty,
    full
);

  `include "kd_kex.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire kill_rx;
  input wire push;
  input wire [KD_KEX_ENTRY_W-1:0] push_entry;
  input wire pop;
  output wire head_valid;
  output wire [KD_KEX_ENTRY_W-1:0] head_entry;
  output wire empty;
  output wire full;

  localparam DEPTH = KD_KEX_QUEUE;
  localparam COUNT_W = $clog2(DEPTH + 1);
  // entry fields: kind, direction, slot
  localparam DIR_BIT = KD_KEX_SLOT_W;

  reg     [KD_KEX_ENTRY_W-1:0] entry      [0:DEPTH-1];
  reg     [         DEPTH-1:0] live;
  reg     [       COUNT_W-1:0] count;

  // first dead entry
  reg                          dead_any;
  reg     [       COUNT_W-1:0] dead_first;
  integer                      scan;

  always @(*) begin
    dead_any   = 1'b0;
    dead_first = {COUNT_W{1'b0}};
    for (scan = DEPTH - 1; scan >= 0; scan = scan - 1) begin
      if ((scan < count) && !live[scan]) begin
        dead_any   = 1'b1;
        dead_first = scan[COUNT_W-1:0];
      end
    end
  end

  assign head_valid = (count != {COUNT_W{1'b0}}) && !dead_any;
  assign head_entry = entry[0];
  assign empty      = (count == {COUNT_W{1'b0}});
  assign full       = (count == DEPTH[COUNT_W-1:0]);

  wire                  remove = dead_any || (pop && head_valid);
  wire    [COUNT_W-1:0] remove_at = dead_any ? dead_first : {COUNT_W{1'b0}};
  wire    [COUNT_W-1:0] count_left = count - {{(COUNT_W - 1) {1'b0}}, remove};
  wire                  push_ok = push && (count_left != DEPTH[COUNT_W-1:0]);

  integer               slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {COUNT_W{1'b0}};
      live  <= {DEPTH{1'b0}};
    end else if (flush) begin
      count <= {COUNT_W{1'b0}};
      live  <= {DEPTH{1'b0}};
    end else begin
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (remove && (slot >= {{(32 - COUNT_W) {1'b0}}, remove_at}) && (slot < DEPTH - 1)) begin
          live[slot] <= live[slot+1] && !(kill_rx && entry[slot+1][DIR_BIT]);
        end else if (kill_rx && entry[slot][DIR_BIT]) begin
          live[slot] <= 1'b0;
        end
        if (push_ok && (slot == {{(32 - COUNT_W) {1'b0}}, count_left})) begin
          live[slot] <= 1'b1;
        end
      end
      count <= count_left + {{(COUNT_W - 1) {1'b0}}, push_ok};
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < DEPTH - 1; slot = slot + 1) begin
      if (remove && (slot >= {{(32 - COUNT_W) {1'b0}}, remove_at})) begin
        entry[slot] <= entry[slot+1];
      end
    end
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (push_ok && (slot == {{(32 - COUNT_W) {1'b0}}, count_left})) begin
        entry[slot] <= push_entry;
      end
    end
  end

endmodule
