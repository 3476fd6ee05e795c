// Macro tiling shared by the RAM wrappers: fakeram7_256x32 tiles in rows of
// 256 words and columns of 32 bits, with the tile row of the last read kept
// to pick its data in the next cycle.
module kd_ram_tile #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  localparam TILE_DEPTH = 256;
  localparam TILE_WIDTH = 32;
  localparam TILE_ADDR_W = 8;
  localparam TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam PAD_W = COLUMNS * TILE_WIDTH;
  localparam SEL_W = (TILE_ROWS > 1) ? ADDR_W - TILE_ADDR_W : 1;

  wire [TILE_ADDR_W-1:0] tile_addr;
  wire [      SEL_W-1:0] tile_sel;

  generate
    if (ADDR_W >= TILE_ADDR_W) begin : g_addr_cut
      assign tile_addr = addr[TILE_ADDR_W-1:0];
    end else begin : g_addr_pad
      assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
    end

    if (TILE_ROWS > 1) begin : g_sel
      assign tile_sel = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_sel = 1'b0;
    end
  endgenerate

  // unused columns of the last tile are written with zero
  wire [PAD_W-1:0] tile_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TILE_ROWS*PAD_W-1:0] tile_out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tile_data[WIDTH-1:0] = wr_data;

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign tile_data[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
    end

    genvar row;
    genvar column;
    for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        fakeram7_256x32 u_tile (
            .clk    (clk),
            .ce_in  (en && (tile_sel == row)),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_data[TILE_WIDTH*column+:TILE_WIDTH]),
            .rd_out (tile_out[PAD_W*row+TILE_WIDTH*column+:TILE_WIDTH])
        );
      end
    end
  endgenerate

  // tile row of the last read
  reg [SEL_W-1:0] tile_sel_r1;

  always @(posedge clk) begin
    if (en && !we) begin
      tile_sel_r1 <= tile_sel;
    end
  end

  reg     [WIDTH-1:0] tile_word;
  integer             index;

  always @(*) begin
    tile_word = tile_out[WIDTH-1:0];
    for (index = 1; index < TILE_ROWS; index = index + 1) begin
      if (tile_sel_r1 == index[SEL_W-1:0]) begin
        tile_word = tile_out[PAD_W*index+:WIDTH];
      end
    end
  end

  assign rd_data = tile_word;

endmodule
