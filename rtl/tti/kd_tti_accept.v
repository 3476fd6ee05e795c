// Acceptance of received trail traces and their TIM flags. Each layer's
// bytes are compared with the previous multiframe as they arrive, and a
// trace is accepted after three identical complete multiframes by swapping
// the candidate and accepted copies. The SAPI and DAPI of the multiframe that
// is accepted are compared with the expected table on the way, so TIM needs
// no second pass over the RAM.
module kd_tti_accept (
    clk,
    rst_n,
    res_valid,
    res_kind,
    res_layer,
    res_byte_index,
    res_contig,
    res_byte,
    res_stored,
    res_double,
    exp_valid,
    exp_clear,
    cand_copy,
    prev_in_acc,
    rx_valid,
    tim_sapi,
    tim_dapi,
    tim_known
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_tti.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LAYERS = KD_TTI_RX_LAYERS;
  localparam [1:0] RUN_ACCEPT = 2'd3;

  input wire clk;
  input wire rst_n;
  // decoded read of a compare or expected access
  input wire res_valid;
  input wire [KD_TTI_OP_W-1:0] res_kind;
  input wire [KD_TTI_LAYER_W-1:0] res_layer;
  input wire [KD_TTI_BYTE_W-1:0] res_byte_index;
  input wire res_contig;
  input wire [7:0] res_byte;
  input wire [7:0] res_stored;
  input wire res_double;
  // expected tables
  input wire [LAYERS-1:0] exp_valid;
  input wire [LAYERS-1:0] exp_clear;
  // per layer state
  output reg [LAYERS-1:0] cand_copy;
  output reg [LAYERS-1:0] prev_in_acc;
  output reg [LAYERS-1:0] rx_valid;
  output reg [LAYERS-1:0] tim_sapi;
  output reg [LAYERS-1:0] tim_dapi;
  output reg [LAYERS-1:0] tim_known;

  wire is_cmp = res_valid && (res_kind == KD_TTI_OP_CMP);
  wire is_exp = res_valid && (res_kind == KD_TTI_OP_EXP);
  wire first_byte = (res_byte_index == {KD_TTI_BYTE_W{1'b0}});
  wire last_byte = (res_byte_index == KD_TTI_BYTES[KD_TTI_BYTE_W-1:0] - 1'b1);
  wire in_sapi = (res_byte_index < KD_TTI_DAPI_FIRST[KD_TTI_BYTE_W-1:0]);
  wire byte_equal = (res_byte == res_stored) && !res_double;

  // multiframe in progress per layer
  reg [LAYERS-1:0] mf_whole;
  reg [LAYERS-1:0] mf_chain;
  reg [LAYERS-1:0] mf_same;
  reg [LAYERS-1:0] mf_sapi_miss;
  reg [LAYERS-1:0] mf_dapi_miss;
  reg [LAYERS-1:0] mf_bad;
  reg [LAYERS-1:0] mf_exp_seen;
  // identical complete multiframes up to the last one, saturating
  reg [2*LAYERS-1:0] run;

  // outcome of a last byte
  reg [1:0] run_now;
  reg [1:0] run_next;
  reg whole_now;
  integer slot;

  always @(*) begin
    run_now   = 2'd0;
    whole_now = 1'b0;
    run_next  = 2'd0;
    for (slot = 0; slot < LAYERS; slot = slot + 1) begin
      if (res_layer == slot[KD_TTI_LAYER_W-1:0]) begin
        run_now   = run[2*slot+:2];
        whole_now = mf_whole[slot] && res_contig;
        if (!whole_now) begin
          run_next = 2'd0;
        end else if (mf_chain[slot] && mf_same[slot] && byte_equal && !mf_bad[slot] && !res_double) begin
          run_next = (run_now == RUN_ACCEPT) ? RUN_ACCEPT : run_now + 2'd1;
        end else begin
          run_next = 2'd1;
        end
      end
    end
  end

  integer layer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_copy    <= {LAYERS{1'b0}};
      prev_in_acc  <= {LAYERS{1'b0}};
      rx_valid     <= {LAYERS{1'b0}};
      tim_sapi     <= {LAYERS{1'b0}};
      tim_dapi     <= {LAYERS{1'b0}};
      tim_known    <= {LAYERS{1'b0}};
      mf_whole     <= {LAYERS{1'b0}};
      mf_chain     <= {LAYERS{1'b0}};
      mf_same      <= {LAYERS{1'b0}};
      mf_sapi_miss <= {LAYERS{1'b0}};
      mf_dapi_miss <= {LAYERS{1'b0}};
      mf_bad       <= {LAYERS{1'b0}};
      mf_exp_seen  <= {LAYERS{1'b0}};
      run          <= {(2 * LAYERS) {1'b0}};
    end else begin
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin
        if (exp_clear[layer]) begin
          tim_known[layer] <= 1'b0;
        end

        // compare with the previous multiframe
        if (is_cmp && res_layer == layer[KD_TTI_LAYER_W-1:0]) begin
          if (first_byte) begin
            mf_whole[layer]     <= 1'b1;
            mf_chain[layer]     <= res_contig && (run[2*layer+:2] != 2'd0);
            mf_same[layer]      <= byte_equal;
            mf_bad[layer]       <= res_double;
            mf_sapi_miss[layer] <= 1'b0;
            mf_dapi_miss[layer] <= 1'b0;
            mf_exp_seen[layer]  <= 1'b1;
          end else begin
            mf_whole[layer] <= mf_whole[layer] && res_contig && !last_byte;
            mf_same[layer]  <= mf_same[layer] && byte_equal;
            mf_bad[layer]   <= mf_bad[layer] || res_double;
          end

          // end of the multiframe
          if (last_byte) begin
            run[2*layer+:2] <= run_next;

            // Swap on acceptance, after which the accepted copy holds the
            // latest multiframe and the next one is compared against it.
            if (run_next == RUN_ACCEPT) begin
              cand_copy[layer]   <= !cand_copy[layer];
              prev_in_acc[layer] <= 1'b1;
              rx_valid[layer]    <= 1'b1;
              tim_sapi[layer]    <= mf_sapi_miss[layer];
              tim_dapi[layer]    <= mf_dapi_miss[layer];
              tim_known[layer]   <= mf_exp_seen[layer] && !exp_clear[layer];
            end else begin
              prev_in_acc[layer] <= 1'b0;
            end
          end
        end

        // compare with the expected SAPI and DAPI
        if (is_exp && res_layer == layer[KD_TTI_LAYER_W-1:0]) begin
          if (in_sapi) begin
            mf_sapi_miss[layer] <= mf_sapi_miss[layer] || (res_byte != res_stored);
          end else begin
            mf_dapi_miss[layer] <= mf_dapi_miss[layer] || (res_byte != res_stored);
          end
          mf_bad[layer]      <= mf_bad[layer] || res_double;
          mf_exp_seen[layer] <= mf_exp_seen[layer] && exp_valid[layer];
        end

        if (exp_clear[layer]) begin
          mf_exp_seen[layer] <= 1'b0;
        end
      end
    end
  end

endmodule
