// Digit-serial GHASH step for the key-exchange engine: acc = (acc ^ block) * H in GF(2^128).
// Bit 127 of a block is the coefficient of x^0, as in GCM. The operand is consumed one byte a
// cycle from its highest-degree end (bits 7:0) by Horner's rule, so a block takes 16 cycles, and
// the hash key is read from the input for the whole step.
module kd_kex_ghash (
    pclk,
    presetn,
    clear,
    start,
    block_in,
    hkey,
    busy,
    hash
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_kex.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire pclk;
  input wire presetn;
  input wire clear;
  input wire start;
  input wire [KD_KEX_BLK_W-1:0] block_in;
  input wire [KD_KEX_BLK_W-1:0] hkey;
  output reg busy;
  output wire [KD_KEX_BLK_W-1:0] hash;

  localparam BLK_W = KD_KEX_BLK_W;
  localparam DIGIT_W = 8;
  localparam STEPS = BLK_W / DIGIT_W;
  localparam COUNT_W = 4;
  localparam integer LAST_STEP = STEPS - 1;
  localparam [BLK_W-1:0] REDUCE = {8'hE1, 120'd0};

  reg [  BLK_W-1:0] ghs_operand;
  reg [  BLK_W-1:0] ghs_acc;
  reg [COUNT_W-1:0] ghs_count;

  function automatic [BLK_W-1:0] times_x;
    input [BLK_W-1:0] value;
    begin
      times_x = (value >> 1) ^ (value[0] ? REDUCE : {BLK_W{1'b0}});
    end
  endfunction

  // acc * x^8 + digit * H, with H * x^j for bit j of the digit
  reg [BLK_W-1:0] ghs_next;
  reg [BLK_W-1:0] ghs_power;
  integer step;
  always @(*) begin
    ghs_next = ghs_acc;
    for (step = 0; step < DIGIT_W; step = step + 1) begin
      ghs_next = times_x(ghs_next);
    end
    ghs_power = hkey;
    for (step = 0; step < DIGIT_W; step = step + 1) begin
      if (ghs_operand[DIGIT_W-1-step]) begin
        ghs_next = ghs_next ^ ghs_power;
      end
      ghs_power = times_x(ghs_power);
    end
  end

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      busy <= 1'b0;
      ghs_count <= {COUNT_W{1'b0}};
      ghs_operand <= {BLK_W{1'b0}};
      ghs_acc <= {BLK_W{1'b0}};
    end else if (clear) begin
      busy <= 1'b0;
      ghs_count <= {COUNT_W{1'b0}};
      ghs_operand <= {BLK_W{1'b0}};
      ghs_acc <= {BLK_W{1'b0}};
    end else if (start) begin
      busy <= 1'b1;
      ghs_count <= {COUNT_W{1'b0}};
      ghs_operand <= ghs_acc ^ block_in;
      ghs_acc <= {BLK_W{1'b0}};
    end else if (busy) begin
      busy <= ghs_count != LAST_STEP[COUNT_W-1:0];
      ghs_count <= ghs_count + 4'd1;
      ghs_operand <= ghs_operand >> DIGIT_W;
      ghs_acc <= ghs_next;
    end
  end

  assign hash = ghs_acc;

endmodule
