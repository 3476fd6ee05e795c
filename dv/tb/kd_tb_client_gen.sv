// Client ODU4 source at the OTU4 rate
module kd_tb_client_gen #(
    parameter int STREAM = 0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  longint         cycle,
    output logic           valid,
    output logic           sof,
    output logic   [319:0] data
);
  import kd_tb_pkg::*;

  // 349.4 M words/s against 425 MHz
  localparam int RATE_DEN = 2125;
  int rate_num = 1747;

  bit running = 0;
  kd_client_source source;
  kd_frame current;

  // the frame in progress ends early at this word, so the next sof lands off the grid
  int cut_at_word = -1;

  // a lone sof on this word of a frame, whose words stay on their grid
  int extra_sof_at_word = -1;

  // stop before this word of a frame (0 is the next frame start, also one moved by cut_at_word)
  // until set back to -1
  int hold_at_word = -1;
  bit holding = 0;

  task automatic start(input byte unsigned first_mfas);
    source.mfas = first_mfas;
    running = 1;
  endtask

  initial begin
    int acc;
    int widx;
    source = new(STREAM);
    valid = 0;
    sof = 0;
    data = '0;
    acc = $urandom_range(RATE_DEN - 1);
    widx = 0;
    forever begin
      @(posedge clk);
      acc += rate_num;
      holding = hold_at_word >= 0 && widx == hold_at_word;
      if (acc >= RATE_DEN && rst_n && (running || widx != 0) && !holding) begin
        acc -= RATE_DEN;
        if (widx == 0) current = source.next();
        if (widx % ROW_WORDS == 0) current.t_in[widx/ROW_WORDS] = cycle + 1;
        valid <= 1'b1;
        sof   <= (widx == 0) || (widx == extra_sof_at_word);
        if (widx == extra_sof_at_word) extra_sof_at_word = -1;
        data  <= get_word(current.b, widx);
        widx++;
        if (widx == FRAME_WORDS) widx = 0;
        if (widx == cut_at_word) begin
          widx = 0;
          cut_at_word = -1;
        end
      end else begin
        if (acc >= RATE_DEN) acc -= RATE_DEN;
        valid <= 1'b0;
        sof   <= 1'b0;
      end
    end
  end

endmodule
