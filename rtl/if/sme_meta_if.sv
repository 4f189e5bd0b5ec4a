// Tracker to metadata cache: counters and MAC slots of integrity lines
//
// Requests carry the tracker entry, and every response names it again. Responses
// are always accepted. A read asks for its counter and its MAC slot together, and the
// two answers may come in either order; the slot of a zero counter is dropped. A write
// takes its next minor with an increment and later stores its tag and key ID with a
// MAC write. The cache answers a MAC write once the slot has merged (its slot and fail
// mean nothing), and the write counts as taken only then. The rekey unit uses a second
// port of the same kind.
//
// Each kind of answer has two channels: the bank's pipeline (rsp) and the wait lists
// that a fill answers from its own copy (ans). Both can carry an answer in one clock,
// for different entries. An answer with again set answers nothing: the request goes
// back to its client, which sends it again when it may.
interface sme_meta_if #(
    parameter int unsigned ENTRY_W = 7
);
  import sme_pkg::*;

  // Counter request: read it, or take the next minor. A roll (with inc) moves the
  // page to major + 1 with every minor 0.
  logic                            ctr_req_valid;
  logic                            ctr_req_ready;
  logic                            ctr_req_inc;
  logic                            ctr_req_roll;
  sme_line_t                       ctr_req_line;
  sme_keyid_t                      ctr_req_keyid;
  logic       [       ENTRY_W-1:0] ctr_req_entry;

  // Counter response. For an increment the minor is the new one. Overflow means the
  // minor was 63 and nothing changed. Fail means the counter line or an ancestor
  // failed its check or came back poisoned; the metadata side logs it.
  logic                            ctr_rsp_valid;
  logic       [       ENTRY_W-1:0] ctr_rsp_entry;
  logic       [   SME_MAJOR_W-1:0] ctr_rsp_major;
  logic       [   SME_MINOR_W-1:0] ctr_rsp_minor;
  logic                            ctr_rsp_overflow;
  logic                            ctr_rsp_fail;
  // The whole counter line as it was before the request
  sme_data_t                       ctr_rsp_line;
  logic                            ctr_rsp_again;

  // Counter answer from a wait list
  logic                            ctr_ans_valid;
  logic       [       ENTRY_W-1:0] ctr_ans_entry;
  logic       [   SME_MAJOR_W-1:0] ctr_ans_major;
  logic       [   SME_MINOR_W-1:0] ctr_ans_minor;
  logic                            ctr_ans_overflow;
  logic                            ctr_ans_fail;
  sme_data_t                       ctr_ans_line;
  logic                            ctr_ans_again;

  // MAC slot request: read the line's slot, or write tag and key ID into it
  logic                            mac_req_valid;
  logic                            mac_req_ready;
  logic                            mac_req_write;
  sme_line_t                       mac_req_line;
  logic       [     SME_TAG_W-1:0] mac_req_tag;
  sme_keyid_t                      mac_req_keyid;
  logic       [       ENTRY_W-1:0] mac_req_entry;

  // MAC slot response to a read, the whole 64-bit slot. Fail means the MAC line's
  // fill came back poisoned; the metadata side logs it.
  logic                            mac_rsp_valid;
  logic       [       ENTRY_W-1:0] mac_rsp_entry;
  logic       [SME_MAC_SLOT_W-1:0] mac_rsp_slot;
  logic                            mac_rsp_fail;
  logic                            mac_rsp_again;

  // MAC slot answer from a wait list
  logic                            mac_ans_valid;
  logic       [       ENTRY_W-1:0] mac_ans_entry;
  logic       [SME_MAC_SLOT_W-1:0] mac_ans_slot;
  logic                            mac_ans_fail;
  logic                            mac_ans_again;

  modport trk(
      output ctr_req_valid,
      output ctr_req_inc,
      output ctr_req_roll,
      output ctr_req_line,
      output ctr_req_keyid,
      output ctr_req_entry,
      input ctr_req_ready,
      input ctr_rsp_valid,
      input ctr_rsp_entry,
      input ctr_rsp_major,
      input ctr_rsp_minor,
      input ctr_rsp_overflow,
      input ctr_rsp_fail,
      input ctr_rsp_line,
      input ctr_rsp_again,
      input ctr_ans_valid,
      input ctr_ans_entry,
      input ctr_ans_major,
      input ctr_ans_minor,
      input ctr_ans_overflow,
      input ctr_ans_fail,
      input ctr_ans_line,
      input ctr_ans_again,
      output mac_req_valid,
      output mac_req_write,
      output mac_req_line,
      output mac_req_tag,
      output mac_req_keyid,
      output mac_req_entry,
      input mac_req_ready,
      input mac_rsp_valid,
      input mac_rsp_entry,
      input mac_rsp_slot,
      input mac_rsp_fail,
      input mac_rsp_again,
      input mac_ans_valid,
      input mac_ans_entry,
      input mac_ans_slot,
      input mac_ans_fail,
      input mac_ans_again
  );
  modport cache(
      input ctr_req_valid,
      input ctr_req_inc,
      input ctr_req_roll,
      input ctr_req_line,
      input ctr_req_keyid,
      input ctr_req_entry,
      output ctr_req_ready,
      output ctr_rsp_valid,
      output ctr_rsp_entry,
      output ctr_rsp_major,
      output ctr_rsp_minor,
      output ctr_rsp_overflow,
      output ctr_rsp_fail,
      output ctr_rsp_line,
      output ctr_rsp_again,
      output ctr_ans_valid,
      output ctr_ans_entry,
      output ctr_ans_major,
      output ctr_ans_minor,
      output ctr_ans_overflow,
      output ctr_ans_fail,
      output ctr_ans_line,
      output ctr_ans_again,
      input mac_req_valid,
      input mac_req_write,
      input mac_req_line,
      input mac_req_tag,
      input mac_req_keyid,
      input mac_req_entry,
      output mac_req_ready,
      output mac_rsp_valid,
      output mac_rsp_entry,
      output mac_rsp_slot,
      output mac_rsp_fail,
      output mac_rsp_again,
      output mac_ans_valid,
      output mac_ans_entry,
      output mac_ans_slot,
      output mac_ans_fail,
      output mac_ans_again
  );
endinterface
