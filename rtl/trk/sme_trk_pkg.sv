// Tracker entry states and read return buffer write kinds
package sme_trk_pkg;

  typedef enum logic [3:0] {
    SME_TST_FREE = 4'd0,
    SME_TST_LINK = 4'd1,
    SME_TST_HAZ  = 4'd2,
    SME_TST_AR   = 4'd3,
    SME_TST_DRAM = 4'd4,
    SME_TST_DEC  = 4'd5,
    SME_TST_PARK = 4'd6,
    SME_TST_DONE = 4'd7,
    SME_TST_RSP  = 4'd8,
    SME_TST_WSEL = 4'd9,
    SME_TST_ENC  = 4'd10,
    SME_TST_OUTQ = 4'd11,
    SME_TST_META = 4'd12
  } sme_trk_st_e;

  typedef enum logic [1:0] {
    SME_RRB_PLAIN = 2'd0,
    SME_RRB_DATA  = 2'd1,
    SME_RRB_PARK  = 2'd2,
    SME_RRB_ERR   = 2'd3
  } sme_rrb_kind_e;

  typedef struct packed {
    sme_pkg::sme_log_class_e log_class;
    sme_pkg::sme_line_t      line;
    sme_pkg::sme_keyid_t     keyid;
  } sme_trk_log_t;

endpackage
