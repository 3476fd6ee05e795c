// Acceptance of received trail traces and TIM. Each layer's bytes are
// compared with the previous multiframe as they arrive, and every complete
// multiframe that makes a run of three identical ones becomes the accepted
// trace by a swap of the candidate and accepted copies. The SAPI and DAPI of
// each multiframe are compared with the expected table on the way, so TIM is
// evaluated at acceptance without a second pass over the RAM.
module kd_tti_accept (
    clk,
    rst_n,
    cfg_tim_mode,
    res_valid,
    res_kind,
    res_layer,
    res_byte_index,
    res_byte,
    res_stored,
    res_double,
    res_contig,
    exp_valid,
    cand_copy,
    prev_in_acc,
    run_live,
    rx_valid,
    tim
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_tti.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LAYERS = KD_TTI_RX_LAYERS;
  localparam [1:0] RUN_ACCEPT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [LAYERS*KD_TTI_TIM_MODE_W-1:0] cfg_tim_mode;
  // decoded read of a compare or expected access
  input wire res_valid;
  input wire [KD_TTI_OP_W-1:0] res_kind;
  input wire [KD_TTI_LAYER_W-1:0] res_layer;
  input wire [KD_TTI_BYTE_W-1:0] res_byte_index;
  input wire [7:0] res_byte;
  input wire [7:0] res_stored;
  input wire res_double;
  input wire res_contig;
  input wire [LAYERS-1:0] exp_valid;
  // per layer state
  output reg [LAYERS-1:0] cand_copy;
  output reg [LAYERS-1:0] prev_in_acc;
  output wire [LAYERS-1:0] run_live;
  output reg [LAYERS-1:0] rx_valid;
  output reg [LAYERS-1:0] tim;

  wire is_cmp = res_valid && (res_kind == KD_TTI_OP_CMP);
  wire is_exp = res_valid && (res_kind == KD_TTI_OP_EXP);
  wire first_byte = (res_byte_index == {KD_TTI_BYTE_W{1'b0}});
  wire last_byte = (res_byte_index == KD_TTI_BYTES[KD_TTI_BYTE_W-1:0] - 1'b1);
  wire in_sapi = (res_byte_index < KD_TTI_DAPI_FIRST[KD_TTI_BYTE_W-1:0]);
  wire in_dapi = !in_sapi && (res_byte_index < KD_TTI_EXP_BYTES[KD_TTI_BYTE_W-1:0]);
  wire byte_equal = (res_byte == res_stored);
  wire byte_zero = (res_byte == 8'h00);

  // multiframe in progress per layer
  reg [LAYERS-1:0] mf_whole;
  reg [LAYERS-1:0] mf_same;
  reg [LAYERS-1:0] mf_sapi_miss;
  reg [LAYERS-1:0] mf_dapi_miss;
  reg [LAYERS-1:0] mf_sapi_zero;
  reg [LAYERS-1:0] mf_dapi_zero;
  reg [LAYERS-1:0] mf_exp_good;
  // identical complete multiframes up to the last one, saturating at three
  reg [2*LAYERS-1:0] run;

  genvar live;
  generate
    for (live = 0; live < LAYERS; live = live + 1) begin : g_live
      assign run_live[live] = (run[2*live+:2] != 2'd0);
    end
  endgenerate

  // outcome of the last byte of the result's layer
  reg [1:0] run_next;
  reg [1:0] mode_now;
  reg sapi_miss_now;
  reg dapi_miss_now;
  reg zero_now;
  reg exp_good_now;
  integer slot;

  always @(*) begin
    run_next = 2'd0;
    mode_now = 2'd0;
    sapi_miss_now = 1'b0;
    dapi_miss_now = 1'b0;
    zero_now = 1'b0;
    exp_good_now = 1'b0;
    for (slot = 0; slot < LAYERS; slot = slot + 1) begin
      if (res_layer == slot[KD_TTI_LAYER_W-1:0]) begin
        if (!mf_whole[slot] || !res_contig || res_double) begin
          run_next = 2'd0;
        end else if (run[2*slot+:2] != 2'd0 && mf_same[slot] && byte_equal) begin
          run_next = (run[2*slot+:2] == RUN_ACCEPT) ? RUN_ACCEPT : run[2*slot+:2] + 2'd1;
        end else begin
          run_next = 2'd1;
        end
        mode_now = cfg_tim_mode[2*slot+:2];
        sapi_miss_now = mf_sapi_miss[slot];
        dapi_miss_now = mf_dapi_miss[slot];
        zero_now = (!mode_now[0] || mf_sapi_zero[slot]) && (!mode_now[1] || mf_dapi_zero[slot]);
        exp_good_now = mf_exp_good[slot] && exp_valid[slot];
      end
    end
  end

  wire accept_now = is_cmp && last_byte && (run_next == RUN_ACCEPT);
  wire tim_now = !zero_now && ((mode_now[0] && sapi_miss_now) || (mode_now[1] && dapi_miss_now));

  integer layer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_copy    <= {LAYERS{1'b0}};
      prev_in_acc  <= {LAYERS{1'b0}};
      rx_valid     <= {LAYERS{1'b0}};
      tim          <= {LAYERS{1'b0}};
      mf_whole     <= {LAYERS{1'b0}};
      mf_same      <= {LAYERS{1'b0}};
      mf_sapi_miss <= {LAYERS{1'b0}};
      mf_dapi_miss <= {LAYERS{1'b0}};
      mf_sapi_zero <= {LAYERS{1'b0}};
      mf_dapi_zero <= {LAYERS{1'b0}};
      mf_exp_good  <= {LAYERS{1'b0}};
      run          <= {(2 * LAYERS) {1'b0}};
    end else begin
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin
        // received byte against the previous multiframe
        if (is_cmp && res_layer == layer[KD_TTI_LAYER_W-1:0]) begin
          if (first_byte) begin
            mf_whole[layer]     <= !res_double;
            mf_same[layer]      <= byte_equal;
            mf_sapi_miss[layer] <= 1'b0;
            mf_dapi_miss[layer] <= 1'b0;
            mf_sapi_zero[layer] <= byte_zero;
            mf_dapi_zero[layer] <= 1'b1;
            mf_exp_good[layer]  <= 1'b1;
          end else begin
            mf_whole[layer] <= mf_whole[layer] && res_contig && !res_double && !last_byte;
            mf_same[layer]  <= mf_same[layer] && byte_equal;
            if (in_sapi) begin
              mf_sapi_zero[layer] <= mf_sapi_zero[layer] && byte_zero;
            end
            if (in_dapi) begin
              mf_dapi_zero[layer] <= mf_dapi_zero[layer] && byte_zero;
            end
          end

          // a gap ends the run at once, so no copy left half written is read
          if (last_byte) begin
            run[2*layer+:2] <= run_next;
          end else if (!res_contig) begin
            run[2*layer+:2] <= 2'd0;
          end

          // Swap on acceptance. The accepted copy then holds the latest
          // multiframe, and the next one is compared against it.
          if (last_byte && accept_now) begin
            cand_copy[layer]   <= !cand_copy[layer];
            prev_in_acc[layer] <= 1'b1;
            rx_valid[layer]    <= 1'b1;
          end else if (last_byte) begin
            prev_in_acc[layer] <= 1'b0;
          end
        end

        // received byte against the expected SAPI or DAPI
        if (is_exp && res_layer == layer[KD_TTI_LAYER_W-1:0]) begin
          if (in_sapi) begin
            mf_sapi_miss[layer] <= mf_sapi_miss[layer] || !byte_equal;
          end else begin
            mf_dapi_miss[layer] <= mf_dapi_miss[layer] || !byte_equal;
          end
          mf_exp_good[layer] <= mf_exp_good[layer] && exp_valid[layer] && !res_double;
        end

        // TIM at acceptance, kept when the expected reads were not all good
        if (!exp_valid[layer] || cfg_tim_mode[2*layer+:2] == KD_TTI_TIM_OFF ||
            !(rx_valid[layer] || (accept_now && res_layer == layer[KD_TTI_LAYER_W-1:0]))) begin
          tim[layer] <= 1'b0;
        end else if (accept_now && res_layer == layer[KD_TTI_LAYER_W-1:0] && exp_good_now) begin
          tim[layer] <= tim_now;
        end
      end
    end
  end

endmodule
