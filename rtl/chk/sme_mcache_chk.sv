// Checks of sme_mcache
module sme_mcache_chk;
endmodule
