// GHASH of one line per clock, with the tag mask and the 56-bit compare. A data line
// is six blocks (AAD, four ciphertext blocks, length), and block i is multiplied by
// H^(7-i), so the six products add up to the whole GHASH. A metadata line leads with a
// zero block and puts its four AAD blocks where the ciphertext goes. The sum is reduced
// once, masked with E(K, J0) and compared on its first 56 bits. Four clients share the
// datapath, and each result goes back to the client that was granted, LATENCY cycles
// after the grant.
//
// The readies are flops, so one client is offered the datapath a cycle ahead. The offer
// stays with a client that has shown a request until it is taken or has gone unused for
// HOLD cycles, because a client may drop its valid for a cycle (the tracker's read side
// does so around decryption results). It then moves round robin to the next client with a
// request, and with no request anywhere it stays where it is.
module sme_ghash
  import sme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sme_ghash_if.unit  trk_rd,
    sme_ghash_if.unit  trk_wr,
    sme_ghash_if.unit  meta,
    sme_ghash_if.unit  rekey,
    sme_hpow_if.reader hpow
);

  localparam int unsigned CLIENTS = 4;
  localparam int unsigned CLIENT_W = $clog2(CLIENTS);
  localparam int unsigned HOLD = 2;
  localparam int unsigned HOLD_W = $clog2(HOLD + 1);
  localparam int unsigned ENTRY_W = trk_rd.ENTRY_W;
  localparam int unsigned SLOTS = SME_HPOW_N;
  localparam int unsigned PRODUCT_W = 2 * SME_BLOCK_W - 1;
  localparam int unsigned HIGH_W = PRODUCT_W - SME_BLOCK_W;
  localparam int unsigned FOLD_W = HIGH_W + 7;

  localparam int unsigned AAD_SLOT = 0;
  localparam int unsigned LINE_SLOT = 1;
  localparam int unsigned LENGTH_SLOT = SLOTS - 1;

  localparam logic [63:0] DATA_AAD_BITS = 64'(SME_BLOCK_W);
  localparam logic [63:0] DATA_TEXT_BITS = 64'(SME_DATA_W);
  localparam logic [63:0] META_AAD_BITS = 64'(SME_DATA_W);
  localparam logic [63:0] META_TEXT_BITS = 64'd0;

  // Every client must match the unit's widths
  if (trk_wr.ENTRY_W != ENTRY_W || meta.ENTRY_W != ENTRY_W || rekey.ENTRY_W != ENTRY_W)
  begin : g_bad_entry
    $error("sme_ghash clients must share one entry width");
  end

  // Big-endian 64-bit field in bus byte order
  function automatic logic [63:0] bus_be64(logic [63:0] value);
    logic [63:0] swapped;
    for (int unsigned k = 0; k < 8; k++) begin
      swapped[8*k+:8] = value[8*(7-k)+:8];
    end
    return swapped;
  endfunction

  // Bus byte order to GCM polynomial order and back
  //
  // GCM puts x^0 in the top bit of byte 0, so reversing the bits of every byte gives
  // a vector whose bit i is the coefficient of x^i. The mapping is its own inverse.
  function automatic sme_block_t poly_order(sme_block_t value);
    sme_block_t reversed;
    for (int unsigned i = 0; i < SME_BLOCK_W; i++) begin
      reversed[i] = value[8*(i/8)+7-(i%8)];
    end
    return reversed;
  endfunction

  // Reduction modulo x^128 + x^7 + x^2 + x + 1
  function automatic sme_block_t reduce(logic [PRODUCT_W-1:0] value);
    logic [HIGH_W-1:0] high;
    logic [FOLD_W-1:0] fold;
    logic [FOLD_W-SME_BLOCK_W-1:0] spill;
    logic [SME_BLOCK_W-1:0] spill_fold;

    high = value[PRODUCT_W-1:SME_BLOCK_W];
    fold = (FOLD_W'(high) ^ (FOLD_W'(high) << 1)) ^ ((FOLD_W'(high) << 2) ^ (FOLD_W'(high) << 7));
    spill = fold[FOLD_W-1:SME_BLOCK_W];
    spill_fold = (SME_BLOCK_W'(spill) ^ (SME_BLOCK_W'(spill) << 1)) ^
        ((SME_BLOCK_W'(spill) << 2) ^ (SME_BLOCK_W'(spill) << 7));

    return (value[SME_BLOCK_W-1:0] ^ fold[SME_BLOCK_W-1:0]) ^ spill_fold;
  endfunction

  // Only the leading 56 bits of the hash reach the tag
  //
  // The rest of the hash is dropped here, and synthesis removes its reduction logic.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SME_TAG_W-1:0] hash_tag(logic [PRODUCT_W-1:0] sum);
    sme_block_t hash;
    hash = poly_order(reduce(sum));
    return hash[SME_TAG_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Clients, highest priority first
  logic       [  CLIENTS-1:0]                client_valid;
  logic       [  CLIENTS-1:0]                client_meta;
  sme_keyid_t [  CLIENTS-1:0]                client_keyid;
  logic       [  CLIENTS-1:0]                client_internal;
  sme_line_t  [  CLIENTS-1:0]                client_line;
  sme_data_t  [  CLIENTS-1:0]                client_data;
  logic       [  CLIENTS-1:0][SME_TAG_W-1:0] client_mask;
  logic       [  CLIENTS-1:0][SME_TAG_W-1:0] client_expect;
  logic       [  CLIENTS-1:0][  ENTRY_W-1:0] client_entry;
  logic       [  CLIENTS-1:0]                grant;

  // Offer
  logic       [  CLIENTS-1:0]                offer_q;
  logic       [  CLIENTS-1:0]                seen_q;
  logic       [   HOLD_W-1:0]                unused_q;
  logic       [  CLIENTS-1:0]                waiting;
  logic       [  CLIENTS-1:0]                others;
  logic                                      holder_waits;
  logic       [  CLIENTS-1:0]                offer_next;
  logic       [ CLIENT_W-1:0]                holder;
  logic       [  CLIENTS-1:0]                rotated;

  // Granted request
  logic                                      req_valid;
  logic                                      req_meta;
  sme_keyid_t                                req_keyid;
  logic                                      req_internal;
  sme_line_t                                 req_line;
  sme_data_t                                 req_data;
  logic       [SME_TAG_W-1:0]                req_mask;
  logic       [SME_TAG_W-1:0]                req_expect;
  logic       [  ENTRY_W-1:0]                req_entry;

  logic                                      a0_valid;
  logic                                      a0_meta;
  sme_keyid_t                                a0_keyid;
  logic                                      a0_internal;
  sme_line_t                                 a0_line;
  sme_data_t                                 a0_data;
  logic       [SME_TAG_W-1:0]                a0_mask;
  logic       [SME_TAG_W-1:0]                a0_expect;
  logic       [  ENTRY_W-1:0]                a0_entry;
  logic       [  CLIENTS-1:0]                a0_route;

  logic                                      a1_valid;
  logic                                      a1_meta;
  sme_keyid_t                                a1_keyid;
  sme_line_t                                 a1_line;
  sme_data_t                                 a1_data;
  logic       [SME_TAG_W-1:0]                a1_mask;
  logic       [SME_TAG_W-1:0]                a1_expect;
  logic       [  ENTRY_W-1:0]                a1_entry;
  logic       [  CLIENTS-1:0]                a1_route;

  sme_block_t                                aad_block;
  sme_data_t                                 line_blocks;
  sme_block_t                                slot_block      [SLOTS];

  logic                                      s1_valid;
  sme_block_t                                s1_block        [SLOTS];
  logic       [SME_TAG_W-1:0]                s1_mask;
  logic       [SME_TAG_W-1:0]                s1_expect;
  logic       [  ENTRY_W-1:0]                s1_entry;
  logic       [  CLIENTS-1:0]                s1_route;
  sme_block_t                                s1_power        [SLOTS];

  logic                                      s2_valid;
  logic       [SME_TAG_W-1:0]                s2_mask;
  logic       [SME_TAG_W-1:0]                s2_expect;
  logic       [  ENTRY_W-1:0]                s2_entry;
  logic       [  CLIENTS-1:0]                s2_route;
  logic       [PRODUCT_W-1:0]                s2_product      [SLOTS];
  logic       [PRODUCT_W-1:0]                s2_sum;

  logic                                      s3_valid;
  logic       [SME_TAG_W-1:0]                s3_mask;
  logic       [SME_TAG_W-1:0]                s3_expect;
  logic       [  ENTRY_W-1:0]                s3_entry;
  logic       [  CLIENTS-1:0]                s3_route;
  logic       [PRODUCT_W-1:0]                s3_sum;
  logic       [SME_TAG_W-1:0]                s3_tag;

  logic       [  CLIENTS-1:0]                s4_valid;
  logic       [  ENTRY_W-1:0]                s4_entry;
  logic       [  CLIENTS-1:0]                rsp_valid;
  logic       [SME_TAG_W-1:0]                s4_tag;
  logic                                      s4_match;

  // Client unpacking
  assign client_valid = {rekey.req_valid, meta.req_valid, trk_wr.req_valid, trk_rd.req_valid};
  assign client_meta = {rekey.req_meta, meta.req_meta, trk_wr.req_meta, trk_rd.req_meta};
  assign client_keyid = {rekey.req_keyid, meta.req_keyid, trk_wr.req_keyid, trk_rd.req_keyid};
  assign client_internal = {
    rekey.req_internal, meta.req_internal, trk_wr.req_internal, trk_rd.req_internal
  };
  assign client_line = {rekey.req_line, meta.req_line, trk_wr.req_line, trk_rd.req_line};
  assign client_data = {rekey.req_data, meta.req_data, trk_wr.req_data, trk_rd.req_data};
  assign client_mask = {rekey.req_mask, meta.req_mask, trk_wr.req_mask, trk_rd.req_mask};
  assign client_expect = {rekey.req_expect, meta.req_expect, trk_wr.req_expect, trk_rd.req_expect};
  assign client_entry = {rekey.req_entry, meta.req_entry, trk_wr.req_entry, trk_rd.req_entry};

  // Offer for the next cycle
  assign grant = client_valid & offer_q;
  assign waiting = (seen_q | client_valid) & ~grant;
  assign holder_waits = ((seen_q & offer_q) != '0) && (unused_q != HOLD_W'(HOLD));
  assign others = waiting & ~offer_q;

  always_comb begin
    holder = '0;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      if (offer_q[c]) begin
        holder = CLIENT_W'(c);
      end
    end
  end

  always_comb begin
    rotated = '0;
    for (int unsigned k = CLIENTS; k >= 1; k--) begin
      if (others[(32'(holder)+k)%CLIENTS]) begin
        rotated = '0;
        rotated[(32'(holder)+k)%CLIENTS] = 1'b1;
      end
    end
  end

  always_comb begin
    if (grant != '0) begin
      offer_next = (others != '0) ? rotated : offer_q;
    end else if (holder_waits) begin
      offer_next = offer_q;
    end else if (others != '0) begin
      offer_next = rotated;
    end else begin
      offer_next = offer_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q  <= CLIENTS'(1);
      seen_q   <= '0;
      unused_q <= '0;
    end else begin
      offer_q  <= offer_next;
      seen_q   <= waiting & ~((offer_q != offer_next) ? offer_q & ~client_valid : '0);
      unused_q <= (grant == '0 && offer_next == offer_q) ? unused_q + HOLD_W'(holder_waits) : '0;
    end
  end

  // Readies are masked in reset because the first reset edge has not yet set the offer
  assign {rekey.req_ready, meta.req_ready, trk_wr.req_ready, trk_rd.req_ready} =
      rst_n ? offer_q : '0;

  always_comb begin
    req_meta     = 1'b0;
    req_keyid    = '0;
    req_internal = 1'b0;
    req_line     = '0;
    req_data     = '0;
    req_mask     = '0;
    req_expect   = '0;
    req_entry    = '0;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      if (grant[c]) begin
        req_meta     = req_meta | client_meta[c];
        req_keyid    = req_keyid | client_keyid[c];
        req_internal = req_internal | client_internal[c];
        req_line     = req_line | client_line[c];
        req_data     = req_data | client_data[c];
        req_mask     = req_mask | client_mask[c];
        req_expect   = req_expect | client_expect[c];
        req_entry    = req_entry | client_entry[c];
      end
    end
  end

  assign req_valid = rst_n && (grant != '0);

  // Granted request, then the power read, which returns two cycles later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a0_valid <= 1'b0;
      a1_valid <= 1'b0;
    end else begin
      a0_valid <= req_valid;
      a1_valid <= a0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      a0_meta     <= req_meta;
      a0_keyid    <= req_keyid;
      a0_internal <= req_internal;
      a0_line     <= req_line;
      a0_data     <= req_data;
      a0_mask     <= req_mask;
      a0_expect   <= req_expect;
      a0_entry    <= req_entry;
      a0_route    <= grant;
    end
    if (a0_valid) begin
      a1_meta   <= a0_meta;
      a1_keyid  <= a0_keyid;
      a1_line   <= a0_line;
      a1_data   <= a0_data;
      a1_mask   <= a0_mask;
      a1_expect <= a0_expect;
      a1_entry  <= a0_entry;
      a1_route  <= a0_route;
    end
  end

  assign hpow.valid = rst_n && a0_valid;
  assign hpow.keyid = a0_keyid;
  assign hpow.internal = a0_internal;

  // Block layout
  assign aad_block = SME_BLOCK_W'({8'(a1_keyid), bus_be64(64'({a1_line, SME_LINE_OFS_W'(0)}))});

  always_comb begin
    line_blocks = a1_data;
    if (a1_meta) begin
      line_blocks[SME_DATA_W-1:SME_META_TAG_LSB] = '0;
    end

    slot_block[AAD_SLOT] = a1_meta ? '0 : aad_block;
    for (int unsigned j = 0; j < SME_LINE_BLOCKS; j++) begin
      slot_block[LINE_SLOT+j] = line_blocks[j*SME_BLOCK_W+:SME_BLOCK_W];
    end
    slot_block[LENGTH_SLOT] = a1_meta ? {bus_be64(META_TEXT_BITS), bus_be64(META_AAD_BITS)} :
        {bus_be64(DATA_TEXT_BITS), bus_be64(DATA_AAD_BITS)};
  end

  // Valid pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= '0;
    end else begin
      s1_valid <= a1_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid ? s3_route : '0;
    end
  end

  // Stage 1, request and powers
  always_ff @(posedge clk) begin
    if (a1_valid) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        s1_block[s] <= poly_order(slot_block[s]);
      end
      s1_mask   <= a1_mask;
      s1_expect <= a1_expect;
      s1_entry  <= a1_entry;
      s1_route  <= a1_route;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      s1_power[s] = poly_order(hpow.hpow[(SLOTS-1-s)*SME_BLOCK_W+:SME_BLOCK_W]);
    end
  end

  // Stages 2 and 3, six multipliers and their sum
  for (genvar s = 0; s < SLOTS; s++) begin : g_mul
    sme_ghash_mul u_mul (
        .clk    (clk),
        .enable (s1_valid),
        .a      (s1_block[s]),
        .b      (s1_power[s]),
        .product(s2_product[s])
    );
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_mask   <= s1_mask;
      s2_expect <= s1_expect;
      s2_entry  <= s1_entry;
      s2_route  <= s1_route;
    end
  end

  always_comb begin
    logic [PRODUCT_W-1:0] pairs[SLOTS/2];

    for (int unsigned k = 0; k < SLOTS / 2; k++) begin
      pairs[k] = s2_product[2*k] ^ s2_product[2*k+1];
    end
    s2_sum = (pairs[0] ^ pairs[1]) ^ pairs[2];
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_sum    <= s2_sum;
      s3_mask   <= s2_mask;
      s3_expect <= s2_expect;
      s3_entry  <= s2_entry;
      s3_route  <= s2_route;
    end
  end

  // Stage 4, reduce, mask and compare
  assign s3_tag = hash_tag(s3_sum) ^ s3_mask;

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_entry <= s3_entry;
      s4_tag   <= s3_tag;
      s4_match <= (s3_tag == s3_expect);
    end
  end

  // Results go to every client, and each client has its own valid flop in the last stage.
  // That stage clears only at the end of the first reset cycle, so rst_n masks it.
  assign rsp_valid        = rst_n ? s4_valid : '0;
  assign trk_rd.rsp_valid = rsp_valid[0];
  assign trk_wr.rsp_valid = rsp_valid[1];
  assign meta.rsp_valid   = rsp_valid[2];
  assign rekey.rsp_valid  = rsp_valid[3];

  assign trk_rd.rsp_entry = s4_entry;
  assign trk_wr.rsp_entry = s4_entry;
  assign meta.rsp_entry   = s4_entry;
  assign rekey.rsp_entry  = s4_entry;
  assign trk_rd.rsp_tag   = s4_tag;
  assign trk_wr.rsp_tag   = s4_tag;
  assign meta.rsp_tag     = s4_tag;
  assign rekey.rsp_tag    = s4_tag;
  assign trk_rd.rsp_match = s4_match;
  assign trk_wr.rsp_match = s4_match;
  assign meta.rsp_match   = s4_match;
  assign rekey.rsp_match  = s4_match;

endmodule
