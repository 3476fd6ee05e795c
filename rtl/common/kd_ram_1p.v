// One-port RAM: a read or a write each cycle, read data in the cycle after a
// read and undefined in any other cycle. Arrays of up to FLOP_DEPTH words are
// flops. With KD_RAM_MACROS deeper ones are tiled from fakeram7_256x32, else
// they are a behavioural array.
module kd_ram_1p #(
    parameter DEPTH      = 256,
    parameter WIDTH      = 32,
    parameter ADDR_W     = 8,
    parameter FLOP_DEPTH = 32,
`ifdef KD_RAM_MACROS
    parameter MACRO      = 1
`else
    parameter MACRO      = 0
`endif
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  // the store keeps no control state, rst_n is there for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rst_n = rst_n;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (DEPTH <= FLOP_DEPTH || MACRO == 0) begin : g_array
      // The model keeps every address, so a read past DEPTH, which the
      // checker refuses, still reads a defined word.
      localparam STORE_DEPTH = (DEPTH <= FLOP_DEPTH) ? DEPTH : (1 << ADDR_W);

      reg [WIDTH-1:0] cells[0:STORE_DEPTH-1];
      reg [WIDTH-1:0] cells_out;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            cells[addr] <= wr_data;
          end else begin
            cells_out <= cells[addr];
          end
        end
      end

      assign rd_data = cells_out;

    end else begin : g_macro
      kd_ram_tile #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tile (
          .clk    (clk),
          .en     (en),
          .we     (we),
          .addr   (addr),
          .wr_data(wr_data),
          .rd_data(rd_data)
      );
    end
  endgenerate

endmodule
