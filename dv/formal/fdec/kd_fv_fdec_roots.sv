// Tag twin of the root check's datapath, stepped by the check's own control. It tells which
// locator the root count now on the check's output belongs to, and only when the count took all
// four windows of that locator once each, in a register scaled for each window.
module kd_fv_fdec_roots (
    input  wire       clk,
    input  wire       step,
    input  wire       load_fresh,
    input  wire [7:0] tag_fresh,
    input  wire       load_held,
    input  wire [7:0] tag_held,
    input  wire       eval_en,
    input  wire [1:0] eval_sub,
    input  wire       valid_s1,
    input  wire       first_s1,
    output wire [7:0] count_tag
);

  // locator register and how often it was scaled since its load
  reg [7:0] lam_tag;
  reg [2:0] scaled;

  always @(posedge clk) begin
    if (load_fresh) begin
      lam_tag <= tag_fresh;
      scaled  <= 3'd0;
    end else if (step && load_held) begin
      lam_tag <= tag_held;
      scaled  <= 3'd0;
    end else if (step && eval_en && scaled != 3'd7) begin
      scaled <= scaled + 3'd1;
    end
  end

  // zero flags of a step
  reg [7:0] flags_tag_s1;
  reg       flags_ok_s1;
  reg [1:0] flags_sub_s1;

  always @(posedge clk) begin
    if (step) begin
      flags_tag_s1 <= lam_tag;
      flags_ok_s1  <= (scaled == {1'b0, eval_sub});
      flags_sub_s1 <= eval_sub;
    end
  end

  // sum over the windows
  reg  [7:0] sum_tag;
  reg  [3:0] sum_windows;
  wire [3:0] window = 4'b0001 << flags_sub_s1;

  always @(posedge clk) begin
    if (step && valid_s1) begin
      if (first_s1) begin
        sum_tag     <= flags_ok_s1 ? flags_tag_s1 : 8'h00;
        sum_windows <= window;
      end else begin
        sum_tag <= (flags_ok_s1 && flags_tag_s1 == sum_tag && (sum_windows & window) == 4'd0) ?
            sum_tag : 8'h00;
        sum_windows <= sum_windows | window;
      end
    end
  end

  assign count_tag = (sum_windows == 4'hf) ? sum_tag : 8'h00;

endmodule
