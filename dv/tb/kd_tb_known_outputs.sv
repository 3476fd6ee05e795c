// Checked outputs of one instance must never be X or Z once its reset has been asserted
module kd_tb_known_outputs #(
    parameter string NAME = "A",
    parameter int REPORT_LIMIT = 8
) (
    input logic clk,
    input logic pclk,
    input logic rst_n,
    input logic presetn,
    input longint cycle,
    input logic line_tx_valid,
    input logic [319:0] line_tx_data,
    input logic client_rx_valid,
    input logic client_rx_sof,
    input logic [319:0] client_rx_data,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic irq
);

  // Every reset is asynchronous and drives the valids, sof and irq low, so checks start at the
  // first assertion rather than at the release.
  bit clk_started = 0;
  bit pclk_started = 0;
  longint clk_checked = 0;
  longint pclk_checked = 0;
  longint reads_checked = 0;
  int errors = 0;

  always @(negedge rst_n) clk_started = 1;
  always @(negedge presetn) pclk_started = 1;

  function automatic void unknown(input string what, input string value, input string clock,
                                  input longint at);
    errors++;
    if (errors <= REPORT_LIMIT)
      $error("%s: unknown %s %s at %s cycle %0d", NAME, what, value, clock, at);
  endfunction

  // datapath outputs, with the data only where its valid is set
  always @(posedge clk)
    if (clk_started) begin
      clk_checked <= clk_checked + 1;
      if ($isunknown(line_tx_valid))
        unknown("line_tx_valid", $sformatf("%b", line_tx_valid), "clk", cycle);
      else if (line_tx_valid && $isunknown(line_tx_data))
        unknown("line_tx_data", $sformatf("%h", line_tx_data), "clk", cycle);
      if ($isunknown({client_rx_valid, client_rx_sof}))
        unknown("client_rx_valid, client_rx_sof", $sformatf("%b", {client_rx_valid, client_rx_sof}),
                "clk", cycle);
      else if (client_rx_valid && $isunknown(client_rx_data))
        unknown("client_rx_data", $sformatf("%h", client_rx_data), "clk", cycle);
    end

  // management outputs: irq always, the response in the access phase, prdata on a completed read
  always @(posedge pclk)
    if (pclk_started) begin
      pclk_checked <= pclk_checked + 1;
      if ($isunknown(irq)) unknown("irq", $sformatf("%b", irq), "pclk", pclk_checked);
      if (psel === 1'b1 && penable === 1'b1) begin
        if ($isunknown({pready, pslverr}))
          unknown("pready, pslverr", $sformatf("%b", {pready, pslverr}), "pclk", pclk_checked);
        else if (pready && !pwrite) begin
          reads_checked <= reads_checked + 1;
          if ($isunknown(prdata)) unknown("prdata", $sformatf("%h", prdata), "pclk", pclk_checked);
        end
      end
    end

  final begin
    $display(
        "KD-KNOWN %s: outputs checked on %0d clk and %0d pclk cycles and %0d reads, %0d unknown",
        NAME, clk_checked, pclk_checked, reads_checked, errors);
    if (errors > 0) $error("%s: %0d unknown output values", NAME, errors);
  end

endmodule

bind tb_otne kd_tb_known_outputs #(
    .NAME("A")
) u_known_a (
    .clk(clk),
    .pclk(pclk),
    .rst_n(a_rst_n),
    .presetn(a_presetn),
    .cycle(cycle),
    .line_tx_valid(a_line_tx_valid),
    .line_tx_data(a_line_tx_data),
    .client_rx_valid(a_client_rx_valid),
    .client_rx_sof(a_client_rx_sof),
    .client_rx_data(a_client_rx_data),
    .psel(a_psel),
    .penable(a_penable),
    .pwrite(a_pwrite),
    .prdata(a_prdata),
    .pready(a_pready),
    .pslverr(a_pslverr),
    .irq(a_irq)
);

bind tb_otne kd_tb_known_outputs #(
    .NAME("B")
) u_known_b (
    .clk(clk),
    .pclk(pclk),
    .rst_n(b_rst_n),
    .presetn(b_presetn),
    .cycle(cycle),
    .line_tx_valid(b_line_tx_valid),
    .line_tx_data(b_line_tx_data),
    .client_rx_valid(b_client_rx_valid),
    .client_rx_sof(b_client_rx_sof),
    .client_rx_data(b_client_rx_data),
    .psel(b_psel),
    .penable(b_penable),
    .pwrite(b_pwrite),
    .prdata(b_prdata),
    .pready(b_pready),
    .pslverr(b_pslverr),
    .irq(b_irq)
);
