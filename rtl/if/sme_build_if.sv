// Region build command from the registers to the build engine
interface sme_build_if;
  // Pulse: a build was accepted and starts now
  logic start;
  // Pulse: every counter line and node is written and acknowledged
  logic done;
  // With done: a line write got an error response, so the region is not built
  logic failed;

  modport csr(output start, input done, input failed);
  modport rekey(input start, output done, output failed);
endinterface
