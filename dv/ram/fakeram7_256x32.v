// Simulation model of the ASAP7 platform's 256 x 32 one-port fakeram7_256x32
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  reg [31:0] mem[0:255];
  integer index;

  // The views say nothing of rd_out after a write or an idle cycle, so the
  // model makes it unknown there. Whoever uses the macro must take rd_out
  // only in the cycle after a read.
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 32'bx;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
      rd_out <= 32'bx;
    end else begin
      // unknown control or address: any word may have been written
      rd_out <= 32'bx;
      if (we_in !== 1'b0) begin
        if (^addr_in !== 1'bx) begin
          mem[addr_in] <= 32'bx;
        end else begin
          for (index = 0; index < 256; index = index + 1) begin
            mem[index] <= 32'bx;
          end
        end
      end
    end
  end

endmodule
