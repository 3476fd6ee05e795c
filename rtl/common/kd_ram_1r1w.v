// One write port and one read port, read data one cycle after the read.
// Arrays of up to FLOP_DEPTH words are flops. Deeper ones are split by
// address parity into two one-port banks, where a read always wins its bank
// and a write that meets it waits in a small buffer that reads look into.
// A write that finds its buffer full is dropped and reported on overflow.
module kd_ram_1r1w #(
    parameter DEPTH      = 128,
    parameter WIDTH      = 22,
    parameter ADDR_W     = 7,
    parameter BUFFER     = 1,
    parameter FLOP_DEPTH = 32,
`ifdef KD_RAM_MACROS
    parameter MACRO      = 1
`else
    parameter MACRO      = 0
`endif
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    output wire              overflow
);

  localparam COUNT_W = $clog2(BUFFER + 1);

  // buffer fill of both banks, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*COUNT_W-1:0] bank_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (DEPTH <= FLOP_DEPTH) begin : g_flops
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_rst_n = rst_n;
      /* verilator lint_on UNUSEDSIGNAL */

      reg [WIDTH-1:0] rows[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_r1;

      // a read of the row being written returns the old word
      always @(posedge clk) begin
        if (wr_en) begin
          rows[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_r1 <= rows[rd_addr];
        end
      end

      assign rd_data   = rd_data_r1;
      assign overflow  = 1'b0;
      assign bank_fill = {(2 * COUNT_W) {1'b0}};

    end else begin : g_banks
      localparam ROWS = DEPTH / 2;
      localparam ROW_W = ADDR_W - 1;

      wire [  ROW_W-1:0] wr_row = wr_addr[ADDR_W-1:1];
      wire [  ROW_W-1:0] rd_row = rd_addr[ADDR_W-1:1];

      wire [        1:0] lost;
      wire [        1:0] hit;
      wire [2*WIDTH-1:0] hit_word;
      wire [2*WIDTH-1:0] store_word;

      genvar bank;
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire                    rd_here = rd_en && (rd_addr[0] == bank);
        wire                    wr_here = wr_en && (wr_addr[0] == bank);

        reg  [     COUNT_W-1:0] fill;
        reg  [BUFFER*ROW_W-1:0] queue_rows;
        reg  [BUFFER*WIDTH-1:0] queue_words;

        // one access a cycle, the read first, then the oldest waiting write
        wire                    drain = !rd_here && (fill != {COUNT_W{1'b0}});
        wire                    direct = !rd_here && (fill == {COUNT_W{1'b0}}) && wr_here;
        wire                    full = (fill == BUFFER[COUNT_W-1:0]);
        wire                    append = wr_here && !direct && !(rd_here && full);

        assign lost[bank] = wr_here && rd_here && full;

        wire store_en = rd_here || drain || direct;
        wire store_we = drain || direct;
        wire [ROW_W-1:0] store_row = rd_here ? rd_row : drain ? queue_rows[ROW_W-1:0] : wr_row;
        wire [WIDTH-1:0] store_data = drain ? queue_words[WIDTH-1:0] : wr_data;

        // write buffer, oldest entry at the bottom
        wire [COUNT_W-1:0] tail = fill - {{(COUNT_W - 1) {1'b0}}, drain};
        wire [BUFFER*ROW_W-1:0] kept_rows;
        wire [BUFFER*WIDTH-1:0] kept_words;

        if (BUFFER > 1) begin : g_shift
          assign kept_rows = drain ? {{ROW_W{1'b0}}, queue_rows[BUFFER*ROW_W-1:ROW_W]} : queue_rows;
          assign kept_words = drain ? {{WIDTH{1'b0}}, queue_words[BUFFER*WIDTH-1:WIDTH]} : queue_words;
        end else begin : g_single
          assign kept_rows  = queue_rows;
          assign kept_words = queue_words;
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            fill <= {COUNT_W{1'b0}};
          end else begin
            fill <= tail + {{(COUNT_W - 1) {1'b0}}, append};
          end
        end

        integer slot;

        always @(posedge clk) begin
          if (drain || append) begin
            queue_rows  <= kept_rows;
            queue_words <= kept_words;
            for (slot = 0; slot < BUFFER; slot = slot + 1) begin
              if (append && tail == slot[COUNT_W-1:0]) begin
                queue_rows[ROW_W*slot+:ROW_W]  <= wr_row;
                queue_words[WIDTH*slot+:WIDTH] <= wr_data;
              end
            end
          end
        end

        // newest waiting write to the row being read
        reg                 bypass_hit;
        reg     [WIDTH-1:0] bypass_word;
        integer             entry;

        always @(*) begin
          bypass_hit  = 1'b0;
          bypass_word = queue_words[WIDTH-1:0];
          for (entry = 0; entry < BUFFER; entry = entry + 1) begin
            if (entry < fill && queue_rows[ROW_W*entry+:ROW_W] == rd_row) begin
              bypass_hit  = 1'b1;
              bypass_word = queue_words[WIDTH*entry+:WIDTH];
            end
          end
        end

        assign hit[bank] = rd_here && bypass_hit;
        assign hit_word[WIDTH*bank+:WIDTH] = bypass_word;
        assign bank_fill[COUNT_W*bank+:COUNT_W] = fill;

        // one-port store
        if (MACRO == 0) begin : g_array
          reg [WIDTH-1:0] cells[0:ROWS-1];
          reg [WIDTH-1:0] cells_out;

          always @(posedge clk) begin
            if (store_en) begin
              if (store_we) begin
                cells[store_row] <= store_data;
              end else begin
                cells_out <= cells[store_row];
              end
            end
          end

          assign store_word[WIDTH*bank+:WIDTH] = cells_out;

        end else begin : g_macro
          kd_ram_tile #(
              .DEPTH (ROWS),
              .WIDTH (WIDTH),
              .ADDR_W(ROW_W)
          ) u_tile (
              .clk    (clk),
              .en     (store_en),
              .we     (store_we),
              .addr   (store_row),
              .wr_data(store_data),
              .rd_data(store_word[WIDTH*bank+:WIDTH])
          );
        end
      end

      // The store's read data is taken only in the cycle after a read of
      // its bank. Any other cycle shows the side register, which holds a
      // bypassed word or the last word read.
      reg             rd_valid_r1;
      reg             hit_r1;
      reg             bank_r1;
      reg             overflow_r1;
      reg [WIDTH-1:0] side_r1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_valid_r1 <= 1'b0;
          hit_r1      <= 1'b0;
          bank_r1     <= 1'b0;
          overflow_r1 <= 1'b0;
        end else begin
          rd_valid_r1 <= rd_en;
          hit_r1      <= |hit;
          overflow_r1 <= |lost;
          if (rd_en) begin
            bank_r1 <= rd_addr[0];
          end
        end
      end

      always @(posedge clk) begin
        if (!rd_en) begin
          side_r1 <= rd_data;
        end else if (hit[1]) begin
          side_r1 <= hit_word[WIDTH+:WIDTH];
        end else if (hit[0]) begin
          side_r1 <= hit_word[0+:WIDTH];
        end
      end

      wire [WIDTH-1:0] bank_word = bank_r1 ? store_word[WIDTH+:WIDTH] : store_word[0+:WIDTH];

      assign rd_data  = (rd_valid_r1 && !hit_r1) ? bank_word : side_r1;
      assign overflow = overflow_r1;
    end
  endgenerate

endmodule
