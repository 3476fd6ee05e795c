// RAM wrapper for the deskew proof: it keeps only the entry at one address, which the proof script
// makes a free constant, and returns free data from every other address
module kd_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 22,
    parameter ADDR_W = 7,
    parameter MACRO  = 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data,
    output wire              overflow
);

  assign overflow = 1'b0;

  wire [ADDR_W-1:0] watch;
  reg  [ WIDTH-1:0] kept;
  wire [ WIDTH-1:0] other;

  always @(posedge clk) begin
    if (wr_en && wr_addr == watch) begin
      kept <= wr_data;
    end
  end

  // a read of the address being written returns the old word
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= (rd_addr == watch) ? kept : other;
    end
  end

endmodule
