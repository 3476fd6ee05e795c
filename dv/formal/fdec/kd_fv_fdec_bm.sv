// Solver for the decoder proof: it keeps the tag of the syndromes it loaded and gives it out as
// coefficient 0 of the locator only on its 16th iteration, zero (no tag) on any other
module kd_fdec_bm (
    clk,
    step,
    load,
    synd,
    lam_next,
    omega_next,
    k_next
);

  localparam SYM_W = 8;
  localparam T = 8;
  localparam NSYN = 2 * T;
  localparam K_W = 6;

  input wire clk;
  input wire step;
  input wire load;
  input wire [NSYN*SYM_W-1:0] synd;
  output wire [(T+1)*SYM_W-1:0] lam_next;
  output wire [T*SYM_W-1:0] omega_next;
  output wire [K_W-1:0] k_next;

  reg [SYM_W-1:0] tag;
  reg [4:0] iterations;

  always @(posedge clk) begin
    if (load) begin
      tag        <= synd[SYM_W-1:0];
      iterations <= 5'd0;
    end else if (step && iterations != 5'd31) begin
      iterations <= iterations + 5'd1;
    end
  end

  wire last = (iterations == NSYN - 1);

  assign lam_next   = {{(T * SYM_W) {1'b0}}, last ? tag : {SYM_W{1'b0}}};
  assign omega_next = {(T * SYM_W) {1'b0}};
  assign k_next     = {K_W{1'b0}};

endmodule
