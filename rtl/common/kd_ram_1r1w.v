// One-read one-write RAM wrapper with a registered read port.
// The behavioural array is what simulation and elaboration see. With
// MACRO set (synthesis defines KD_RAM_MACROS) the array is tiled from
// 128 x 64 1R1W register-file macros instead, with the same port timing
// (read data one cycle after the read enable, no write-through).
module kd_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 22,
    parameter ADDR_W = 7,
`ifdef KD_RAM_MACROS
    parameter MACRO  = 1
`else
    parameter MACRO  = 0
`endif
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

  // no write buffer yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rst_n = rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  assign overflow = 1'b0;

  generate
    if (MACRO == 0) begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // a read of the address being written returns the old word
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
      end

    end else begin : g_macro
      localparam TILE_DEPTH = 128;
      localparam TILE_WIDTH = 64;
      localparam TILE_ADDR_W = 7;
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam PAD_W = COLUMNS * TILE_WIDTH;
      localparam ROW_W = (ROWS > 1) ? ADDR_W - TILE_ADDR_W : 1;

      // tile address and row select
      wire [TILE_ADDR_W-1:0] tile_wr_addr;
      wire [TILE_ADDR_W-1:0] tile_rd_addr;
      wire [      ROW_W-1:0] wr_row;
      wire [      ROW_W-1:0] rd_row;

      if (ADDR_W >= TILE_ADDR_W) begin : g_addr_cut
        assign tile_wr_addr = wr_addr[TILE_ADDR_W-1:0];
        assign tile_rd_addr = rd_addr[TILE_ADDR_W-1:0];
      end else begin : g_addr_pad
        assign tile_wr_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign tile_rd_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      end

      if (ROWS > 1) begin : g_rows
        assign wr_row = wr_addr[ADDR_W-1:TILE_ADDR_W];
        assign rd_row = rd_addr[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end

      // unused columns of the last tile are written with zero
      wire [PAD_W-1:0] wr_data_pad;
      wire [ROWS*PAD_W-1:0] row_data;

      assign wr_data_pad[WIDTH-1:0] = wr_data;

      if (PAD_W > WIDTH) begin : g_pad
        assign wr_data_pad[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      // tiles
      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeregfile_128x64 u_tile (
              .wclk     (clk),
              .wen_in   (wr_en && (wr_row == row)),
              .waddr_in (tile_wr_addr),
              .wdata_in (wr_data_pad[TILE_WIDTH*column+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (rd_en && (rd_row == row)),
              .raddr_in (tile_rd_addr),
              .rdata_out(row_data[PAD_W*row+TILE_WIDTH*column+:TILE_WIDTH])
          );
        end
      end

      // Only the addressed row is read, and the others hold their last word,
      // so the output select follows the row of the last read.
      reg [ROW_W-1:0] rd_row_r1;

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_r1 <= rd_row;
        end
      end

      integer index;

      always @(*) begin
        rd_data = row_data[WIDTH-1:0];
        for (index = 1; index < ROWS; index = index + 1) begin
          if (rd_row_r1 == index[ROW_W-1:0]) begin
            rd_data = row_data[PAD_W*index+:WIDTH];
          end
        end
      end
    end
  endgenerate

endmodule
