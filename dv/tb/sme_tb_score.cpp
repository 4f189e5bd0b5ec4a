// Glue between the harness hooks and the reference model
#include "sme_tb_score.h"

#include "sme_tb_cov.h"

namespace sme_tb {

using sme_ref::KeyCmd;
using sme_ref::Mode;
using sme_ref::Resp;

Scoreboard::Scoreboard(Tb& tb, sme_ref::Model& model) : tb_(tb), model_(model) {
  CacheDriver& cache = tb.cache;

  cache.on_ar = [this](Burst& b) { model_.accept_read(ax_request(b)); };
  cache.on_aw = [this](Burst& b) { model_.accept_write(ax_request(b)); };
  cache.on_w = [this](Burst& b, int beat) {
    written_lines_.insert(b.line_addrs()[beat]);
    model_.write_beat(b.data[beat], b.strb[beat], b.wlast_at(beat), b.poison[beat] != 0);
  };
  cache.on_r = [this](Burst& b, int index) {
    const ReadBeat& beat = b.beats[index];
    std::string error = model_.check_read_beat(b.id, beat.data, Resp(beat.resp), beat.poison,
                                               beat.last);
    ++beats_;
    tb_.check(error.empty(), "read ID 0x%04x addr 0x%010llx len %u key %u beat %d: %s", b.id,
              (unsigned long long)b.addr, b.len, b.keyid, index, error.c_str());
    if (b.done) ++bursts_;
  };
  cache.on_b = [this](Burst& b) {
    std::string error = model_.check_b(b.id, Resp(b.bresp), b.b_offer_cycle, b.b_prior_stall);
    ++bursts_;
    tb_.check(error.empty(), "write ID 0x%04x addr 0x%010llx len %u key %u: B %s", b.id,
              (unsigned long long)b.addr, b.len, b.keyid, error.c_str());
  };

  tb.dram.on_b = [this](uint64_t addr, uint16_t, uint8_t resp, uint64_t cycle) {
    if (resp != RESP_OKAY) model_.write_error_back(addr, cycle);
  };

  if (FunctionalCoverage* coverage = functional_coverage()) {
    coverage->classify = [this](const Burst& b) {
      BurstClass cls;
      cls.known = true;
      cls.refusal = uint8_t(model_.check(ax_request(b)));
      if (b.keyid < model_.keys().num_keys()) cls.mode = uint8_t(model_.keys().entry(b.keyid).mode);
      return cls;
    };
  }

  tb.keys.on_accept = [this](KeyCommand& c) {
    expected_status_[&c] =
        uint8_t(model_.key_command(KeyCmd(c.cmd), c.keyid, Mode(c.mode & 3), c.key));
  };
  tb.keys.on_rsp = [this](KeyCommand& c) {
    auto it = expected_status_.find(&c);
    tb_.check(it != expected_status_.end(), "key response without a model command");
    tb_.check(c.status == it->second,
              "key command %u key ID %u mode %u: status %u, expected %u", c.cmd, c.keyid,
              c.mode, c.status, it->second);
    expected_status_.erase(it);
  };

  // Writes caught by the reset may or may not have reached DRAM, and both are allowed. The
  // model cannot tell which, so it takes those lines from the DRAM image as it is now.
  tb.on_reset.push_back([this] {
    expected_status_.clear();
    lost_seen_ = 0;
    model_.reset();
    for (uint64_t line : written_lines_)
      if (model_.dram_unknown(line))
        model_.preload(line, tb_.dram.peek(line), tb_.dram.poisoned(line));
  });
}

Scoreboard::~Scoreboard() {
  tb_.dram.on_b = nullptr;
  if (FunctionalCoverage* coverage = functional_coverage()) coverage->classify = nullptr;
}

ApbResult Scoreboard::write_reg(uint16_t addr, uint32_t data, uint8_t strb) {
  sme_ref::Registers::Access expected{};
  bool done = false;
  ApbResult result;
  tb_.apb.queue({true, addr, data, strb, [&](const ApbResult& r) {
                   expected = model_.apb_write(addr, data, strb);
                   result = r;
                   done = true;
                 }});
  tb_.run_until([&] { return done; }, 5000, strf("APB write of 0x%03x", addr));
  tb_.check(result.slverr == expected.slverr, "APB write 0x%03x = 0x%08x: PSLVERR %d, expected %d",
            addr, data, result.slverr, expected.slverr);
  return result;
}

ApbResult Scoreboard::read_reg(uint16_t addr, bool compare) {
  sme_ref::Registers::Access expected{};
  bool done = false;
  ApbResult result;
  tb_.apb.queue({false, addr, 0, 0, [&](const ApbResult& r) {
                   expected = model_.apb_read(addr);
                   result = r;
                   done = true;
                 }});
  tb_.run_until([&] { return done; }, 5000, strf("APB read of 0x%03x", addr));
  tb_.check(result.slverr == expected.slverr, "APB read 0x%03x: PSLVERR %d, expected %d", addr,
            result.slverr, expected.slverr);
  if (compare && expected.exact)
    tb_.check(result.data == expected.rdata, "APB read 0x%03x: 0x%08x, expected 0x%08x", addr,
              result.data, expected.rdata);
  return result;
}

uint8_t Scoreboard::key_cmd(uint8_t cmd, uint8_t keyid, uint8_t mode, const sme_ref::Key& key) {
  return tb_.key_cmd(cmd, keyid, mode, key);
}

void Scoreboard::program_key(uint8_t keyid, uint8_t mode, const sme_ref::Key& data_key,
                             const sme_ref::Key& tweak_key) {
  tb_.program_key(keyid, mode, data_key, tweak_key);
}

void Scoreboard::set_read_fault(uint64_t addr, sme_ref::ReadFault fault) {
  DramModel::ReadFault kind = DramModel::READ_OK;
  if (fault == sme_ref::ReadFault::Poison) kind = DramModel::READ_POISON;
  if (fault == sme_ref::ReadFault::Error) kind = DramModel::READ_ERROR;
  tb_.dram.set_read_fault(addr, kind);
  model_.set_read_fault(line_of(addr), fault);
}

void Scoreboard::set_write_fault(uint64_t addr, bool fault) {
  tb_.dram.set_write_fault(addr, fault);
  model_.set_write_fault(line_of(addr), fault);
}

void Scoreboard::preload(uint64_t addr, const Line& data, bool poison) {
  tb_.dram.poke(addr, data);
  tb_.dram.set_poisoned(addr, poison);
  model_.preload(line_of(addr), data, poison);
}

void Scoreboard::finish(uint64_t limit) {
  tb_.drain(limit);
  model_.dram_quiet();
  tb_.check(model_.reads_pending() == 0 && model_.writes_pending() == 0,
            "responses still expected after the drain: %s", model_.pending_summary().c_str());
  check_dram();
}

void Scoreboard::check_dram() {
  std::set<uint64_t> lines;
  for (auto& kv : model_.dram_image()) lines.insert(kv.first);
  for (auto& kv : tb_.dram.image()) lines.insert(kv.first);
  for (uint64_t line : lines) {
    if (model_.dram_unknown(line)) continue;
    sme_ref::Model::DramLine expected = model_.dram_line(line);
    Line got = tb_.dram.peek(line);
    ++lines_compared_;
    tb_.check(got == expected.data, "DRAM line 0x%010llx:\n  got      %s\n  expected %s",
              (unsigned long long)line, hex_line(got).c_str(), hex_line(expected.data).c_str());
    tb_.check(tb_.dram.poisoned(line) == expected.poison,
              "DRAM line 0x%010llx: poison %d, expected %d", (unsigned long long)line,
              tb_.dram.poisoned(line), expected.poison);
  }
}

Scoreboard::LogContents Scoreboard::pop_log() {
  tb_.drain();

  LogContents log;
  uint32_t status = tb_.apb_read(REG_LOG_STATUS).data;
  log.waiting = status & 0x1F;
  log.lost = status >> 16;
  for (unsigned n = 0; n < log.waiting; ++n) {
    uint32_t addr_lo = tb_.apb_read(REG_LOG_ADDR_LO).data;
    uint32_t addr_hi = tb_.apb_read(REG_LOG_ADDR_HI).data;
    uint32_t info = tb_.apb_read(REG_LOG_INFO).data;
    tb_.check(info >> 31, "log entry %u of %u: VALID clear", n, log.waiting);
    LogEntry entry;
    entry.log_class = sme_ref::LogClass(info & 0xF);
    entry.keyid = (info >> 8) & 0x7F;
    entry.addr = uint64_t(addr_hi & 0xFF) << 32 | addr_lo;
    log.entries.push_back(entry);
    tb_.apb_write(REG_LOG_POP, 1);
  }
  return log;
}

std::string Scoreboard::log_listing(const std::vector<LogEntry>& seen,
                                    const std::vector<LogEntry>& expected) {
  std::string text;
  for (auto& e : seen)
    text += strf("\n  seen     class %s addr 0x%010llx key ID %u", sme_ref::name(e.log_class),
                 (unsigned long long)e.addr, e.keyid);
  for (auto& e : expected)
    text += strf("\n  expected class %s addr 0x%010llx key ID %u", sme_ref::name(e.log_class),
                 (unsigned long long)e.addr, e.keyid);
  return text;
}

void Scoreboard::check_log() {
  LogContents log = pop_log();
  std::vector<LogEntry> expected = model_.log_expected();
  auto listing = [&] { return log_listing(log.entries, expected); };
  tb_.check(log.lost == std::min<uint32_t>(model_.regs().log_lost(), 0xFFFF),
            "error log lost %u entries, expected %u%s", log.lost, model_.regs().log_lost(),
            listing().c_str());
  tb_.check(log.waiting == std::min<size_t>(expected.size(), sme_ref::kLogDepth),
            "error log holds %u entries, expected %zu%s", log.waiting, expected.size(),
            listing().c_str());

  // After an overflow, which entries were kept depends on the order of concurrent events, so
  // only the class and key ID of each entry are compared then
  bool overflowed = log.lost > lost_seen_;
  lost_seen_ = log.lost;
  std::multiset<LogEntry> left(expected.begin(), expected.end());
  for (const LogEntry& entry : log.entries) {
    auto it = left.find(entry);
    if (it == left.end() && overflowed)
      it = std::find_if(left.begin(), left.end(), [&](const LogEntry& e) {
        return e.log_class == entry.log_class && e.keyid == entry.keyid;
      });
    tb_.check(it != left.end(), "log entry class %s addr 0x%010llx key ID %u not expected%s",
              sme_ref::name(entry.log_class), (unsigned long long)entry.addr, entry.keyid,
              listing().c_str());
    LogEntry matched = *it;
    left.erase(it);
    model_.log_popped(matched);
  }

  uint32_t after = tb_.apb_read(REG_LOG_STATUS).data;
  tb_.check((after & 0x1F) == 0, "error log not empty after popping %u entries", log.waiting);
}

}  // namespace sme_tb
