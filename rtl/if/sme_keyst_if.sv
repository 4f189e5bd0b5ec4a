// Key table state that the registers need for region builds
interface sme_keyst_if;
  // Internal key committed since the last build started
  logic internal_fresh;
  // Some key ID is in GCM mode
  logic gcm_any;
  // Pulse: COMMIT_INTERNAL took effect, so the region is no longer built
  logic internal_commit;
  // Pulse: a build has started, which uses up the internal key
  logic build_start;

  modport keys(output internal_fresh, output gcm_any, output internal_commit, input build_start);
  modport csr(input internal_fresh, input gcm_any, input internal_commit, output build_start);
endinterface
