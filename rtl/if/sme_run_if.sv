// Engine out of reset and idle
interface sme_run_if;
  logic run;

  modport src(output run);
  modport dst(input run);
endinterface
