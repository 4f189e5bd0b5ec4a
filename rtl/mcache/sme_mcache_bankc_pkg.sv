// Pass kinds of bank C's pipeline
package sme_mcache_bankc_pkg;

  // Source of a pass, picked in P
  typedef enum logic [2:0] {
    SME_CIN_TRK     = 3'd0,
    SME_CIN_PF      = 3'd1,
    SME_CIN_INSTALL = 3'd2,
    SME_CIN_BUMP    = 3'd3,
    SME_CIN_SEARCH  = 3'd4,
    SME_CIN_UNPIN   = 3'd5
  } sme_cin_e;

  // Work of a pass after D
  typedef enum logic [2:0] {
    SME_COP_NONE    = 3'd0,
    SME_COP_RSP     = 3'd1,
    SME_COP_FAIL    = 3'd2,
    SME_COP_START   = 3'd3,
    SME_COP_INSTALL = 3'd4,
    SME_COP_BUMP    = 3'd5,
    SME_COP_BUMPRSP = 3'd6,
    SME_COP_AGAIN   = 3'd7
  } sme_cop_e;

  // Where a bump's new version is read after D
  typedef enum logic [1:0] {
    SME_CSRC_RAM  = 2'd0,
    SME_CSRC_MSHR = 2'd1,
    SME_CSRC_WB   = 2'd2
  } sme_csrc_e;

endpackage
