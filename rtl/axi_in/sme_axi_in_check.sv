// Refusal of a burst from its key ID's mode and its decoded shape and area
module sme_axi_in_check
  import sme_pkg::*;
  import sme_axi_in_pkg::*;
(
    input  sme_axi_in_addr_t  decoded,
    input  sme_mode_e         mode,
    output sme_axi_in_burst_t burst
);

  logic        area_bad;
  sme_reject_e reason;

  assign area_bad = (decoded.area == SME_AREA_META)
      || ((mode == SME_MODE_GCM) != (decoded.area == SME_AREA_PROT));

  // Precedence: key ID, shape, area, lockdown
  always_comb begin
    if (mode == SME_MODE_OFF) begin
      reason = SME_REJ_KEYID;
    end else if (decoded.shape_bad) begin
      reason = SME_REJ_SHAPE;
    end else if (area_bad) begin
      reason = SME_REJ_AREA;
    end else if (decoded.lockdown && (mode == SME_MODE_GCM)) begin
      reason = SME_REJ_LOCKDOWN;
    end else begin
      reason = SME_REJ_NONE;
    end
  end

  assign burst.id        = decoded.id;
  assign burst.line      = decoded.line;
  assign burst.len       = decoded.len;
  assign burst.wrap_mask = decoded.wrap_mask;
  assign burst.keyid     = decoded.keyid;
  assign burst.mode      = mode;
  assign burst.reject    = (reason != SME_REJ_NONE);

endmodule
