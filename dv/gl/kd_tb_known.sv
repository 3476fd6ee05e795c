// Control outputs of both instances must be known once the resets are released
module kd_tb_known #(
    parameter int SETTLE_CYCLES = 4,
    parameter int REPORT_LIMIT  = 20
) (
    input logic clk,
    input logic pclk,
    input logic rst_n,
    input logic presetn,
    input logic [5:0] clk_outputs,
    input logic [5:0] pclk_outputs
);

  int clk_settle = 0;
  int pclk_settle = 0;
  longint clk_checked = 0;
  longint pclk_checked = 0;
  longint clk_unknown = 0;
  longint pclk_unknown = 0;

  // datapath outputs, every clk cycle
  always @(posedge clk) begin
    if (!rst_n || !presetn) clk_settle <= 0;
    else if (clk_settle < SETTLE_CYCLES) clk_settle <= clk_settle + 1;
    else begin
      clk_checked <= clk_checked + 1;
      if ($isunknown(clk_outputs)) begin
        clk_unknown <= clk_unknown + 1;
        if (clk_unknown < REPORT_LIMIT)
          $error(
              "unknown datapath output %b (A line_tx_valid client_rx_valid client_rx_sof, then B)",
              clk_outputs
          );
      end
    end
  end

  // management outputs, every pclk cycle
  always @(posedge pclk) begin
    if (!rst_n || !presetn) pclk_settle <= 0;
    else if (pclk_settle < SETTLE_CYCLES) pclk_settle <= pclk_settle + 1;
    else begin
      pclk_checked <= pclk_checked + 1;
      if ($isunknown(pclk_outputs)) begin
        pclk_unknown <= pclk_unknown + 1;
        if (pclk_unknown < REPORT_LIMIT)
          $error("unknown management output %b (A pready pslverr irq, then B)", pclk_outputs);
      end
    end
  end

  // progress in clk cycles, for comparing the speed of runs
  longint progress_every = 0;
  longint clk_seen = 0;

  initial void'($value$plusargs("PROGRESS=%d", progress_every));

  always @(posedge clk) begin
    clk_seen <= clk_seen + 1;
    if (progress_every > 0 && clk_seen % progress_every == 0)
      $display("KD-PROGRESS clk cycle %0d", clk_seen);
  end

  final
    $display(
        "KD-KNOWN control outputs checked on %0d clk and %0d pclk cycles, %0d unknown",
        clk_checked,
        pclk_checked,
        clk_unknown + pclk_unknown
    );

endmodule

bind tb_otne kd_tb_known u_known (
    .clk(clk),
    .pclk(pclk),
    .rst_n(rst_n),
    .presetn(presetn),
    .clk_outputs({
      a_line_tx_valid,
      a_client_rx_valid,
      a_client_rx_sof,
      b_line_tx_valid,
      b_client_rx_valid,
      b_client_rx_sof
    }),
    .pclk_outputs({a_pready, a_pslverr, a_irq, b_pready, b_pslverr, b_irq})
);
