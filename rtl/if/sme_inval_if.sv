// Build engine to metadata cache and walker: drain and drop everything before a build
interface sme_inval_if;
  // Held high until done. The cache starts no new eviction walk, waits for the running
  // ones and for every write-back already sent, then drops every way, MSHR and
  // write-back entry without writing it back and clears the on-chip top.
  logic req;
  // Pulse: the cache is empty and the on-chip top is zero
  logic done;

  modport rekey(output req, input done);
  modport cache(input req, output done);
endinterface
