// Statistics events into the registers, each a pulse in the clock it happens
interface sme_stat_if;
  import sme_pkg::*;

  // Lines of accepted bursts entering the tracker, with their burst's mode
  logic      rd_line;
  sme_mode_e rd_mode;
  logic      wr_line;
  sme_mode_e wr_mode;

  // Slave port responses
  logic      r_poison;
  logic      r_slverr;
  logic      b_slverr;

  // Tracker requests to the metadata cache, by the outcome of their first lookup
  logic      ctr_hit;
  logic      ctr_miss;
  logic      mac_hit;
  logic      mac_miss;

  // Demand walks granted and write-backs sent to DRAM
  logic      walk_start;
  logic      writeback;

  // Counter-line prefetches started, dropped for lack of room, and lines first used
  logic      pf_issued;
  logic      pf_dropped;
  logic      pf_used;

  // Page re-encryption finished
  logic      rekey_done;

  modport port(
      output rd_line,
      output rd_mode,
      output wr_line,
      output wr_mode,
      output r_poison,
      output r_slverr,
      output b_slverr
  );
  modport cache(
      output ctr_hit,
      output ctr_miss,
      output mac_hit,
      output mac_miss,
      output walk_start,
      output writeback,
      output pf_issued,
      output pf_dropped,
      output pf_used
  );
  modport rekey(output rekey_done);
  modport csr(
      input rd_line,
      input rd_mode,
      input wr_line,
      input wr_mode,
      input r_poison,
      input r_slverr,
      input b_slverr,
      input ctr_hit,
      input ctr_miss,
      input mac_hit,
      input mac_miss,
      input walk_start,
      input writeback,
      input pf_issued,
      input pf_dropped,
      input pf_used,
      input rekey_done
  );
endinterface
