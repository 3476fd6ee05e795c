// Slot RAM of one direction: 256 rows of two (22,16) SECDED words. The
// port serves the framer or deframer first, then APB, then the engine.
// While zeroize runs only its sweep is served. Read data leaves corrected
// in the cycle after the read, tagged with the user that asked for it.
module kd_kex_mem (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        stop,
    // framer or deframer
    input  wire        line_req,
    input  wire        line_we,
    input  wire [ 7:0] line_row,
    input  wire [31:0] line_wdata,
    output wire        line_gnt,
    // data port
    input  wire        apb_req,
    input  wire        apb_we,
    input  wire [ 7:0] apb_row,
    input  wire [31:0] apb_wdata,
    output wire        apb_gnt,
    // engine
    input  wire        eng_req,
    input  wire        eng_we,
    input  wire [ 7:0] eng_row,
    input  wire [31:0] eng_wdata,
    output wire        eng_gnt,
    // zeroize sweep, zero data and valid check bits
    input  wire        zero_req,
    input  wire [ 7:0] zero_row,
    // error injection into the next word written
    input  wire        inj_single,
    input  wire        inj_double,
    input  wire        inj_clear,
    // read result
    output wire [31:0] rd_data,
    output wire        rd_double,
    output reg         rd_line,
    output reg         rd_apb,
    output reg         rd_eng,
    output wire        ev_corr,
    output wire        ev_uncorr
);

  `include "kd_kex.vh"

  localparam CODE_HALF = KD_KEX_HALF_W + KD_KEX_CHECK_W;

  // priority
  wire zero_gnt = stop && zero_req;
  assign line_gnt = !stop && line_req;
  assign apb_gnt  = !stop && !line_req && apb_req;
  assign eng_gnt  = !stop && !line_req && !apb_req && eng_req;

  reg        ram_we;
  reg [ 7:0] ram_row;
  reg [31:0] ram_wdata;

  always @(*) begin
    ram_we    = 1'b0;
    ram_row   = 8'd0;
    ram_wdata = 32'd0;
    if (zero_gnt) begin
      ram_we  = 1'b1;
      ram_row = zero_row;
    end else if (line_gnt) begin
      ram_we    = line_we;
      ram_row   = line_row;
      ram_wdata = line_wdata;
    end else if (apb_gnt) begin
      ram_we    = apb_we;
      ram_row   = apb_row;
      ram_wdata = apb_wdata;
    end else if (eng_gnt) begin
      ram_we    = eng_we;
      ram_row   = eng_row;
      ram_wdata = eng_wdata;
    end
  end

  wire ram_en = zero_gnt || line_gnt || apb_gnt || eng_gnt;

  // encode, high word holds bytes 0 and 1
  wire [CODE_HALF-1:0] code_hi;
  wire [CODE_HALF-1:0] code_lo;

  kd_secded_enc #(
      .DATA_W (KD_KEX_HALF_W),
      .CHECK_W(KD_KEX_CHECK_W)
  ) u_enc_hi (
      .data(ram_wdata[31:16]),
      .code(code_hi)
  );

  kd_secded_enc #(
      .DATA_W (KD_KEX_HALF_W),
      .CHECK_W(KD_KEX_CHECK_W)
  ) u_enc_lo (
      .data(ram_wdata[15:0]),
      .code(code_lo)
  );

  // Injection goes to the next write of the deframer, data port or engine.
  // Zeroize drops a pending injection, and its sweep never takes one,
  // because its rows must end with valid check bits.
  reg inj_single_q;
  reg inj_double_q;
  wire inj_take = ram_en && ram_we && !zero_gnt;
  wire [1:0] inj_flip = inj_take ? (inj_double_q ? 2'b11 : {1'b0, inj_single_q}) : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_single_q <= 1'b0;
      inj_double_q <= 1'b0;
    end else if (inj_clear) begin
      inj_single_q <= 1'b0;
      inj_double_q <= 1'b0;
    end else begin
      inj_single_q <= (inj_single_q && !inj_take) || inj_single;
      inj_double_q <= (inj_double_q && !inj_take) || inj_double;
    end
  end

  wire [KD_KEX_CODE_W-1:0] ram_code = {code_hi[CODE_HALF-1:2], code_hi[1:0] ^ inj_flip, code_lo};
  wire [KD_KEX_CODE_W-1:0] ram_out;

  kd_ram_1p #(
      .DEPTH (KD_KEX_ROWS),
      .WIDTH (KD_KEX_CODE_W),
      .ADDR_W(KD_KEX_ROW_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (ram_en),
      .we     (ram_we),
      .addr   (ram_row),
      .wr_data(ram_code),
      .rd_data(ram_out)
  );

  // reader of the last cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_line <= 1'b0;
      rd_apb  <= 1'b0;
      rd_eng  <= 1'b0;
    end else begin
      rd_line <= line_gnt && !line_we;
      rd_apb  <= apb_gnt && !apb_we;
      rd_eng  <= eng_gnt && !eng_we;
    end
  end

  // decode
  wire [15:0] data_hi;
  wire [15:0] data_lo;
  wire        single_hi;
  wire        single_lo;
  wire        double_hi;
  wire        double_lo;

  kd_secded_dec #(
      .DATA_W (KD_KEX_HALF_W),
      .CHECK_W(KD_KEX_CHECK_W)
  ) u_dec_hi (
      .code      (ram_out[KD_KEX_CODE_W-1:CODE_HALF]),
      .data      (data_hi),
      .err_single(single_hi),
      .err_double(double_hi)
  );

  kd_secded_dec #(
      .DATA_W (KD_KEX_HALF_W),
      .CHECK_W(KD_KEX_CHECK_W)
  ) u_dec_lo (
      .code      (ram_out[CODE_HALF-1:0]),
      .data      (data_lo),
      .err_single(single_lo),
      .err_double(double_lo)
  );

  // A row read counts once: as uncorrectable if either word is, else as
  // corrected if either word had a single error.
  wire rd_any = rd_line || rd_apb || rd_eng;

  assign rd_data   = {data_hi, data_lo};
  assign rd_double = double_hi || double_lo;
  assign ev_uncorr = rd_any && rd_double;
  assign ev_corr   = rd_any && !rd_double && (single_hi || single_lo);

endmodule
