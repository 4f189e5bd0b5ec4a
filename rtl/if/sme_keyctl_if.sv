// Mode table and key update drain between the key table, the slave port and the tracker
interface sme_keyctl_if #(
    parameter int unsigned NUM_KEYS = 128
);
  import sme_pkg::*;

  sme_mode_e  mode             [NUM_KEYS];
  logic       hold_valid;
  sme_keyid_t hold_keyid;
  // The drain is over and the new key is being written and expanded
  logic       hold_apply;
  logic       in_busy;
  logic       trk_busy;
  // An internal-key commit waits for the metadata cache's walks and MSHRs to go idle, and
  // no prefetch starts while it is pending
  logic       internal_pending;
  logic       meta_busy;

  modport keys(
      output mode,
      output hold_valid,
      output hold_keyid,
      output hold_apply,
      input in_busy,
      input trk_busy,
      output internal_pending,
      input meta_busy
  );
  modport axin(input mode, input hold_valid, input hold_keyid, output in_busy);
  modport trk(input hold_valid, input hold_keyid, output trk_busy);
  modport rekey(input mode, input hold_apply);
  modport cache(input internal_pending, output meta_busy);
endinterface
