// Delay buffer on its own, at the depth that the AES pipeline include gives
module tb_sec_dly;

  `include "kd_aes.vh"

  localparam int LAT = KD_AES_DEPTH;
  localparam int LAG = LAT + 1;
  localparam int ENTRIES = 2 ** $clog2(LAT - 1);
  localparam int CYCLES = 6000;
  localparam int SB_W = 70;
  localparam int SB_WIDX = 1;
  localparam int SB_MFAS = 10;
  localparam int SB_FNUM = 18;
  localparam int SB_INF = 26;
  localparam int SB_BREAK = 29;
  localparam int SB_BAD = 30;
  localparam int POS_W = 18;
  localparam logic [437:0] SB_UPSET = 438'b11 << 361;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic in_valid = 0;
  logic [319:0] in_data = '0;
  logic [SB_W-1:0] in_sb = '0;
  logic rd_valid;
  logic [319:0] out_data;
  logic [SB_W-1:0] out_sb;
  logic out_single;
  logic out_double;

  kd_sec_dly #(
      .LAG(LAG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_data       (in_data),
      .in_sb         (in_sb),
      .inj_ecc_single(1'b0),
      .inj_ecc_double(1'b0),
      .rd_valid      (rd_valid),
      .out_data      (out_data),
      .out_sb        (out_sb),
      .out_single    (out_single),
      .out_double    (out_double)
  );

  // the owner's valid line, one cycle short of the lag
  logic [LAG-2:0] valid_line;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) valid_line <= '0;
    else valid_line <= {valid_line[LAG-3:0], in_valid};
  assign rd_valid = valid_line[LAG-2];

  typedef struct {
    bit valid;
    bit upset;
    logic [319:0] data;
    logic [SB_W-1:0] sb;
  } word_t;

  word_t sent[int];
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int upsets = 0;
  logic [7:0] last_fnum = 0;

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  // Expected word: an upset sideband keeps the position and alignment bits,
  // takes the frame number of the previous valid word and flags every byte.
  // Word 0 also gets its FAS, MFAS and zero OTU overhead back.
  task automatic check_word(word_t w);
    logic [SB_W-1:0] want_sb = w.sb;
    logic [319:0] want_data = w.data;
    if (w.upset) begin
      want_sb[SB_FNUM+:8] = last_fnum;
      want_sb[SB_BAD+:40] = '1;
      if (w.sb[SB_WIDX+:9] == 0)
        want_data[319-:112] = {48'hF6F6F6_282828, w.sb[SB_MFAS+:8], 56'h0};
    end
    if (out_sb !== want_sb) fail($sformatf("sideband %h, expected %h", out_sb, want_sb));
    if (out_data !== want_data) fail($sformatf("word %h, expected %h", out_data, want_data));
    if (out_double !== w.upset || out_single !== 1'b0)
      fail($sformatf("single %b double %b, expected 0 and %b", out_single, out_double, w.upset));
    last_fnum = want_sb[SB_FNUM+:8];
    checked++;
  endtask

  initial begin
    bit upset_next;
    bit forced;
    int quiet;
    logic [437:0] upset_code;
    upset_next = 0;
    forced = 0;
    quiet = 0;
    if (u_dut.RAM_DEPTH != ENTRIES)
      fail($sformatf("%0d entries for a keystream latency of %0d, expected %0d", u_dut.RAM_DEPTH, LAT, ENTRIES));
    $display("tb_sec_dly: keystream latency %0d, lag %0d, %0d entries", LAT, LAG, u_dut.RAM_DEPTH);
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (CYCLES) begin
      word_t w;
      @(negedge clk);

      // two flipped bits in the sideband group, on the write port for the one cycle of the write
      if (forced) begin
        release u_dut.u_ram.wr_data;
        forced = 0;
      end
      if (upset_next) begin
        upset_code = u_dut.u_ram.wr_data;
        force u_dut.u_ram.wr_data = upset_code ^ SB_UPSET;
        forced = 1;
      end
      upset_next = 0;

      w.valid = $urandom_range(99) < 85;
      for (int i = 0; i < 10; i++) w.data[319-32*i-:32] = $urandom;
      w.sb = {$urandom, $urandom, $urandom};
      if ($urandom_range(9) == 0) w.sb[SB_WIDX+:9] = 0;
      w.upset = w.valid && quiet == 0 && $urandom_range(19) == 0;
      quiet = w.upset ? 3 : (quiet > 0 ? quiet - 1 : 0);
      upset_next = w.upset;
      if (w.upset) upsets++;
      in_valid = w.valid;
      in_data = w.data;
      in_sb = w.sb;
      sent[cycle] = w;

      // the word that entered LAG cycles before has left
      if (sent.exists(cycle - LAG)) begin
        if (sent[cycle-LAG].valid) check_word(sent[cycle-LAG]);
        sent.delete(cycle - LAG);
      end
    end
    @(negedge clk);
    if (forced) release u_dut.u_ram.wr_data;
    in_valid = 0;
    if (checked < CYCLES / 2 || upsets < 100) fail($sformatf("only %0d words and %0d upsets checked", checked, upsets));
    $display("tb_sec_dly: %0d words checked, %0d with an uncorrectable sideband", checked, upsets);
    if (errors == 0) $display("KD-PASS tb_sec_dly latency %0d", LAT);
    else $display("KD-FAIL tb_sec_dly latency %0d: %0d errors", LAT, errors);
    $finish;
  end

endmodule
