// Shape and area of one AR or AW, evaluated in its handshake cycle
module sme_axi_in_decode
  import sme_pkg::*;
  import sme_axi_in_pkg::*;
(
    input  logic             [SME_AXI_ID_W-1:0] id,
    input  logic             [  SME_ADDR_W-1:0] addr,
    input  logic             [   SME_LEN_W-1:0] len,
    input  logic             [  SME_SIZE_W-1:0] size,
    input  logic             [ SME_BURST_W-1:0] burst,
    input  logic                                lock,
    input  logic             [ SME_KEYID_W-1:0] keyid,
    // verilator lint_off UNUSEDSIGNAL
    // The build state is not a port check.
    input  sme_cfg_t                            cfg,
    // verilator lint_on UNUSEDSIGNAL
    output sme_axi_in_addr_t                    decoded
);

  localparam int unsigned PAGE_LSB = SME_LINE_OFS_W;
  localparam int unsigned PAGE_MSB = SME_LINE_OFS_W + SME_PAGE_LINES_LOG2 - 1;
  localparam int unsigned PAGE_SUM_W = SME_LEN_W + 1;
  localparam int unsigned PROT_LSB = SME_REGION_LOG2_MIN;
  localparam int unsigned META_LSB = SME_REGION_LOG2_MIN - 2;

  logic                         is_incr;
  logic                         is_wrap;
  logic                         wrap_len_ok;
  logic [       PAGE_SUM_W-1:0] page_end;
  logic                         crosses_page;
  logic [SME_ADDR_W-1:PROT_LSB] prot_care;
  logic [SME_ADDR_W-1:META_LSB] meta_care;
  logic                         prot_hit;
  logic                         meta_hit;

  assign is_incr = (sme_burst_e'(burst) == SME_BURST_INCR);
  assign is_wrap = (sme_burst_e'(burst) == SME_BURST_WRAP);
  assign wrap_len_ok = len inside {8'd1, 8'd3, 8'd7, 8'd15};

  assign page_end = PAGE_SUM_W'(addr[PAGE_MSB:PAGE_LSB]) + PAGE_SUM_W'(len);
  assign crosses_page = (page_end >= PAGE_SUM_W'(SME_PAGE_LINES));

  // Shape
  always_comb begin
    decoded.shape_bad = 1'b0;
    if (!is_incr && !is_wrap) begin
      decoded.shape_bad = 1'b1;
    end
    if (size != SME_SIZE_W'(SME_LINE_SIZE_LOG2)) begin
      decoded.shape_bad = 1'b1;
    end
    if (lock) begin
      decoded.shape_bad = 1'b1;
    end
    if (is_incr && crosses_page) begin
      decoded.shape_bad = 1'b1;
    end
    if (is_wrap && (!wrap_len_ok || (addr[SME_LINE_OFS_W-1:0] != '0))) begin
      decoded.shape_bad = 1'b1;
    end
  end

  // Address bits that name the region and the carve-out
  always_comb begin
    for (int unsigned bit_index = PROT_LSB; bit_index < SME_ADDR_W; bit_index++) begin
      prot_care[bit_index] = (bit_index >= sme_region_log2(cfg.prot_size_sel));
    end
    for (int unsigned bit_index = META_LSB; bit_index < SME_ADDR_W; bit_index++) begin
      meta_care[bit_index] = (bit_index + 2 >= sme_region_log2(cfg.prot_size_sel));
    end
  end

  assign prot_hit = ((addr[SME_ADDR_W-1:PROT_LSB] ^ cfg.prot_base) & prot_care) == '0;
  assign meta_hit = ((addr[SME_ADDR_W-1:META_LSB] ^ cfg.meta_base) & meta_care) == '0;

  // Area, carve-out first
  always_comb begin
    decoded.area = SME_AREA_PLAIN;
    if (cfg.valid && meta_hit) begin
      decoded.area = SME_AREA_META;
    end else if (cfg.valid && prot_hit) begin
      decoded.area = SME_AREA_PROT;
    end
  end

  // Only a legal WRAP wraps. Refused bursts of any other shape count up like INCR.
  assign decoded.wrap_mask = (is_wrap && wrap_len_ok) ? len[SME_WRAP_W-1:0] : '0;

  assign decoded.id        = id;
  assign decoded.line      = addr[SME_ADDR_W-1:SME_LINE_OFS_W];
  assign decoded.len       = len;
  assign decoded.keyid     = keyid;
  assign decoded.lockdown  = cfg.lockdown;

endmodule
