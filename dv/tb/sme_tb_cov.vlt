`verilator_config
// Coverage counts the design only. Cover properties of the checkers are still kept.
coverage_off -file "*rtl/chk/*"
coverage_off -file "*dv/*"

// The round datapath is unrolled per block and column, and its toggle points alone were more
// than half of every run's data file (177,000 of 336,000). It has no branch but the choice
// of the last round and its reset, and the sme_aes unit testbench checks every round result
// against OpenSSL.
coverage_off -file "*rtl/aes/sme_aes_round.sv"
