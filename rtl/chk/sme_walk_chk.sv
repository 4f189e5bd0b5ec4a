// Checks of sme_walk
module sme_walk_chk;
endmodule
