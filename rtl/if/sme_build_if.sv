// Region build command from the registers to the build engine
interface sme_build_if;
  // Pulse: a build was accepted and starts now
  logic start;
  // Pulse: every counter line and node is written and acknowledged, the region is built
  logic done;

  modport csr(output start, input done);
  modport rekey(input start, output done);
endinterface
