// Stand-in for the hash key store in the GHASH proof. A slot drops its ready the cycle after a
// load of its key or a zeroize and may complete its table at any later cycle, which the harness
// picks through the key bus while no key is loaded. The powers are left out with the products.
module kd_ghs_pow (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          zeroize,
    input  wire          hkey_valid,
    input  wire          hkey_slot,
    input  wire [ 127:0] hkey,
    output reg  [   1:0] slot_ready,
    output wire [7167:0] powers
);

  assign powers = 7168'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ready <= 2'b00;
    end else if (zeroize) begin
      slot_ready <= 2'b00;
    end else if (hkey_valid) begin
      slot_ready[hkey_slot] <= 1'b0;
    end else begin
      slot_ready <= slot_ready | hkey[1:0];
    end
  end

endmodule
