// Management window onto the trail trace tables. A read or byte write takes
// one RAM read through the sequencer, and a write then merges its byte into
// the word read and writes the word back. Validate and invalidate, and any
// access that reaches no word, complete at once.
module kd_tti_win (
    clk,
    rst_n,
    win_wr,
    win_rd,
    win_validate,
    win_invalidate,
    win_table,
    win_layer,
    win_byte,
    win_word,
    win_lane,
    win_wdata,
    tx_valid,
    exp_valid,
    rx_valid,
    cand_copy,
    read_done,
    read_data,
    read_double,
    write_granted,
    rd_req,
    wr_req,
    addr,
    merge,
    win_done,
    win_rdata,
    win_rvalid,
    win_runcorr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_tti.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TX_LAYERS = KD_TTI_TX_LAYERS;
  localparam LAYERS = KD_TTI_RX_LAYERS;
  localparam LAYER_W = KD_TTI_LAYER_W;
  localparam WORD_W = KD_TTI_WORD_W;
  localparam DATA_W = KD_TTI_DATA_W;
  localparam ROW_W = KD_TTI_ADDR_W - LAYER_W;
  localparam integer TX_ROW_FULL = KD_TTI_TX_BASE / 8;
  localparam integer EXP_ROW_FULL = KD_TTI_EXP_BASE / 8;
  localparam [ROW_W-1:0] TX_ROW = TX_ROW_FULL[ROW_W-1:0];
  localparam [ROW_W-1:0] EXP_ROW = EXP_ROW_FULL[ROW_W-1:0];

  input wire clk;
  input wire rst_n;
  // command, fields held with the pulse
  input wire win_wr;
  input wire win_rd;
  input wire win_validate;
  input wire win_invalidate;
  input wire [KD_TTI_TABLE_W-1:0] win_table;
  input wire [LAYER_W-1:0] win_layer;
  input wire [KD_TTI_BYTE_W-1:0] win_byte;
  input wire [WORD_W-1:0] win_word;
  input wire [1:0] win_lane;
  input wire [7:0] win_wdata;
  // table state
  input wire [TX_LAYERS-1:0] tx_valid;
  input wire [LAYERS-1:0] exp_valid;
  input wire [LAYERS-1:0] rx_valid;
  input wire [LAYERS-1:0] cand_copy;
  // RAM side
  input wire read_done;
  input wire [DATA_W-1:0] read_data;
  input wire read_double;
  input wire write_granted;
  output wire rd_req;
  output wire wr_req;
  output reg [KD_TTI_ADDR_W-1:0] addr;
  output reg [DATA_W-1:0] merge;
  // result
  output wire win_done;
  output wire [7:0] win_rdata;
  output wire win_rvalid;
  output wire win_runcorr;

  reg win_busy;
  reg win_write;
  reg [KD_TTI_TABLE_W-1:0] table_q;
  reg [LAYER_W-1:0] layer_q;
  reg [WORD_W-1:0] word_q;
  reg [1:0] lane_q;
  reg [7:0] wdata_q;

  wire access = win_rd || win_wr;
  wire start = access && !win_busy;
  wire [LAYER_W-1:0] tx_layer_q = (layer_q == 3'd0) ? 3'd0 : layer_q - 3'd1;

  // Reads and writes of the transmit and expected tables, and reads of an
  // accepted trace that is valid, reach the RAM. Anything else completes at
  // once and reads as 00 and not valid.
  reg target_ok;

  always @(*) begin
    case (win_table)
      KD_TTI_TABLE_TX: target_ok = (win_layer != 3'd1);
      KD_TTI_TABLE_EXP: target_ok = (win_byte < KD_TTI_EXP_BYTES[KD_TTI_BYTE_W-1:0]);
      KD_TTI_TABLE_ACC: target_ok = win_rd && rx_valid[win_layer];
      default: target_ok = 1'b0;
    endcase
  end

  assign rd_req = start && target_ok;
  assign wr_req = read_done && win_write;

  // word of the command, the accepted copy taken at the access
  always @(*) begin
    case (table_q)
      KD_TTI_TABLE_TX: addr = {TX_ROW + {{(ROW_W - WORD_W) {1'b0}}, word_q}, tx_layer_q};
      KD_TTI_TABLE_EXP: addr = {EXP_ROW + {{(ROW_W - WORD_W) {1'b0}}, word_q}, layer_q};
      default: addr = {1'b0, word_q, layer_q, !cand_copy[layer_q]};
    endcase
  end

  // one bit per layer index, so no read passes the end
  wire [LAYERS-1:0] tx_valid_all = {1'b0, tx_valid};
  reg table_valid;

  always @(*) begin
    case (table_q)
      KD_TTI_TABLE_TX: table_valid = tx_valid_all[tx_layer_q];
      KD_TTI_TABLE_EXP: table_valid = exp_valid[layer_q];
      default: table_valid = rx_valid[layer_q];
    endcase
  end

  reg [7:0] read_byte;

  always @(*) begin
    case (lane_q)
      2'd1: read_byte = read_data[15:8];
      2'd2: read_byte = read_data[23:16];
      default: read_byte = read_data[7:0];
    endcase
  end

  // completion
  reg done_q;
  reg [7:0] rdata_q;
  reg rvalid_q;
  reg runcorr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_busy  <= 1'b0;
      win_write <= 1'b0;
      done_q    <= 1'b0;
      rdata_q   <= 8'h00;
      rvalid_q  <= 1'b0;
      runcorr_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start) begin
        win_write <= win_wr;
        if (target_ok) begin
          win_busy <= 1'b1;
        end else begin
          done_q <= 1'b1;
          if (win_rd) begin
            rdata_q   <= 8'h00;
            rvalid_q  <= 1'b0;
            runcorr_q <= 1'b0;
          end
        end
      end else if ((win_validate || win_invalidate) && !win_busy) begin
        done_q <= 1'b1;
      end

      if (read_done && !win_write) begin
        win_busy  <= 1'b0;
        done_q    <= 1'b1;
        rdata_q   <= read_double ? 8'h00 : read_byte;
        rvalid_q  <= table_valid;
        runcorr_q <= read_double;
      end

      if (write_granted) begin
        win_busy <= 1'b0;
        done_q   <= 1'b1;
      end
    end
  end

  // the byte merged into the word as read, corrected or not
  always @(posedge clk) begin
    if (start) begin
      table_q <= win_table;
      layer_q <= win_layer;
      word_q  <= win_word;
      lane_q  <= win_lane;
      wdata_q <= win_wdata;
    end
    if (read_done) begin
      case (lane_q)
        2'd1: merge <= {read_data[23:16], wdata_q, read_data[7:0]};
        2'd2: merge <= {wdata_q, read_data[15:0]};
        default: merge <= {read_data[23:8], wdata_q};
      endcase
    end
  end

  assign win_done    = done_q;
  assign win_rdata   = rdata_q;
  assign win_rvalid  = rvalid_q;
  assign win_runcorr = runcorr_q;

endmodule
