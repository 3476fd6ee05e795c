// Defect integration with a clear, the level follows a bit after FRAMES consecutive samples agree
module kd_tcm_persist #(
    parameter FRAMES = 5
) (
    input  wire clk,
    input  wire rst_n,
    input  wire clear,
    input  wire sample,
    input  wire value,
    output reg  level
);

  localparam RUN_W = 3;

  reg [RUN_W-1:0] run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= {RUN_W{1'b0}};
      level <= 1'b0;
    end else if (clear) begin
      run_q <= {RUN_W{1'b0}};
      level <= 1'b0;
    end else if (sample) begin
      if (value == level) begin
        run_q <= {RUN_W{1'b0}};
      end else if (run_q == FRAMES[RUN_W-1:0] - 1'b1) begin
        run_q <= {RUN_W{1'b0}};
        level <= value;
      end else begin
        run_q <= run_q + 1'b1;
      end
    end
  end

endmodule
