// Tracker to rekey unit: overflowing writes, held pages and their release
interface sme_rekey_if #(
    parameter int unsigned PAGES = 4
);
  import sme_pkg::*;

  localparam int unsigned PAGE_W = SME_LINE_W - SME_PAGE_LINES_LOG2;

  // A write whose minor would pass 63, one per clock
  logic                      ovf_valid;
  logic                      ovf_ready;
  sme_line_t                 ovf_line;
  sme_keyid_t                ovf_keyid;
  sme_trk_idx_t              ovf_entry;

  // Pages waiting for re-encryption or under it. Requests to these pages that have not
  // started are held.
  logic         [ PAGES-1:0] page_valid;
  logic         [PAGE_W-1:0] page_num      [PAGES];

  // Page being drained, and the tracker's answer that nothing started on it is left
  logic                      drain_valid;
  logic         [PAGE_W-1:0] drain_page;
  logic                      quiet;

  // Pulse: the page is re-encrypted. The write that queued it goes again and takes
  // minor 0 under the new major without an increment.
  logic                      release_valid;
  sme_trk_idx_t              release_entry;

  modport trk(
      output ovf_valid,
      output ovf_line,
      output ovf_keyid,
      output ovf_entry,
      input ovf_ready,
      input page_valid,
      input page_num,
      input drain_valid,
      input drain_page,
      output quiet,
      input release_valid,
      input release_entry
  );
  modport rekey(
      input ovf_valid,
      input ovf_line,
      input ovf_keyid,
      input ovf_entry,
      output ovf_ready,
      output page_valid,
      output page_num,
      output drain_valid,
      output drain_page,
      input quiet,
      output release_valid,
      output release_entry
  );
endinterface
