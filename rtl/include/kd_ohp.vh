// BIP-8 and BEI helpers for the SM and PM receivers
/* verilator lint_off UNUSEDPARAM */
localparam KD_BIP_W = 8;
localparam KD_BEI_W = 4;
/* verilator lint_on UNUSEDPARAM */

// violations in a BIP-8 difference, one per bit set
function [KD_BEI_W-1:0] kd_bip_violations;
  input [KD_BIP_W-1:0] difference;
  integer bit_idx;
  begin
    kd_bip_violations = {KD_BEI_W{1'b0}};
    for (bit_idx = 0; bit_idx < KD_BIP_W; bit_idx = bit_idx + 1) begin
      kd_bip_violations = kd_bip_violations + {{(KD_BEI_W - 1) {1'b0}}, difference[bit_idx]};
    end
  end
endfunction

// received BEI, where a value above 8 counts as no error
function [KD_BEI_W-1:0] kd_bei_count;
  input [KD_BEI_W-1:0] bei_field;
  begin
    kd_bei_count = (bei_field > 4'd8) ? {KD_BEI_W{1'b0}} : bei_field;
  end
endfunction
