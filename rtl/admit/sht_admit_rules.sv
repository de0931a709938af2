module sht_admit_rules
  import sht_pkg::*;
(
    input  logic         i_lossless,
    input  logic         i_desc_ok,
    input  logic         i_below_min,
    input  logic         i_pool_ok,
    input  logic         i_below_xoff,
    input  logic         i_hdrm_ok,
    input  logic         i_thresh_ok,
    input  logic         i_wred_hit,
    input  logic         i_ecn_mode,
    input  logic         i_ecn_capable,
    output logic         o_admit,
    output decision_e    o_decision,
    output drop_reason_e o_reason,
    output charge_e      o_charge
);

  logic mark_ok;

  assign mark_ok = i_ecn_mode && i_ecn_capable;

  always_comb begin
    o_admit    = 1'b0;
    o_decision = DEC_DROP;
    o_reason   = DROP_NONE;
    o_charge   = CHG_POOL;

    if (!i_desc_ok) begin
      o_reason = DROP_DESC;
    end else if (i_below_min) begin
      o_admit    = 1'b1;
      o_decision = DEC_ADMIT;
      o_charge   = CHG_MIN;
    end else if (i_lossless) begin
      if (i_below_xoff && i_pool_ok) begin
        o_admit  = 1'b1;
        o_charge = CHG_POOL;
      end else if (i_hdrm_ok) begin
        o_admit  = 1'b1;
        o_charge = CHG_HDRM;
      end else begin
        o_reason = DROP_HDRM;
      end

      // lossless copies are marked, never dropped, on a wred hit
      if (o_admit) begin
        o_decision = (i_wred_hit && mark_ok) ? DEC_MARK : DEC_ADMIT;
      end
    end else if (!i_pool_ok) begin
      o_reason = DROP_POOL;
    end else if (!i_thresh_ok) begin
      o_reason = DROP_THRESH;
    end else if (i_wred_hit && !mark_ok) begin
      o_reason = DROP_WRED;
    end else begin
      o_admit    = 1'b1;
      o_decision = i_wred_hit ? DEC_MARK : DEC_ADMIT;
      o_charge   = CHG_POOL;
    end
  end

`ifndef SYNTHESIS
  // inputs are unknown before the first reset, so the checks wait for known values
  always_comb begin
    if (!$isunknown({o_admit, o_decision, o_reason, i_lossless})) begin
      a_admit_matches : assert (o_admit == (o_decision != DEC_DROP));
      a_drop_has_reason : assert ((o_decision == DEC_DROP) == (o_reason != DROP_NONE));
      a_lossless_not_thresholds :
      assert (!i_lossless || !(o_reason inside {DROP_POOL, DROP_THRESH, DROP_WRED}));
    end
  end
`endif

endmodule
