// Slave-port transaction model: checks, bursts, expected responses and DRAM image
#include <algorithm>
#include <cstdio>
#include <sstream>

#include "sme_ref.h"

namespace sme_ref {

namespace {

std::string format(const char* pattern, uint64_t a = 0, uint64_t b = 0, uint64_t c = 0, uint64_t d = 0) {
  char buffer[256];
  std::snprintf(buffer, sizeof buffer, pattern, a, b, c, d);
  return buffer;
}

const char* resp_name(Resp resp) {
  static const char* names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[static_cast<unsigned>(resp) & 3];
}

}  // namespace

Model::Model(unsigned num_keys) : keys_(num_keys) { reset(); }

void Model::reset() {
  keys_.reset();
  regs_.reset();
  stats_.clear();
  gcm_.reset(RegionMap{});

  // writes that may still sit in the controller are lost or kept, we cannot tell which
  for (auto& burst : w_queue_)
    for (uint64_t line : burst->lines) unknown_[line] = true;
  for (auto& [id, queue] : b_queue_)
    for (auto& burst : queue)
      for (uint64_t line : burst->lines) unknown_[line] = true;
  for (uint64_t line : recent_writes_) unknown_[line] = true;
  recent_writes_.clear();

  reads_.clear();
  w_queue_.clear();
  early_beats_.clear();
  b_queue_.clear();
  log_expected_.clear();
  data_writes_.clear();
  meta_failures_.clear();
  meta_logged_once_.clear();
  rekey_mac_faults_.clear();
  write_errors_out_.clear();
  rekey_write_errors_.clear();
  meta_write_errors_.clear();
  open_lines_.clear();
  floating_.clear();
  holds_.clear();
  for (auto& [line, history] : lines_) {
    history.readers = 0;
    history.base_seq += history.versions.size() - 1;
    history.versions.erase(history.versions.begin(), history.versions.end() - 1);
  }
}

void Model::reset_dram() {
  lines_.clear();
  unknown_.clear();
  recent_writes_.clear();
}

void Model::dram_quiet() {
  recent_writes_.clear();

  // lines of a re-encrypted page that no DRAM write settled take the order of their W beats
  while (!floating_.empty()) {
    auto& [line_addr, line] = *floating_.begin();
    size_t ahead = line.ahead;
    for (size_t k = 0; k < line.writes.size(); k++)
      if (line.writes[k].queued_at_open) ahead = std::max(ahead, k + 1);
    settle_line(line_addr, ahead);
  }
}

// Key port and registers

KeyStatus Model::key_command(KeyCmd cmd, unsigned keyid, Mode mode, const Key& key) {
  KeyStatus status = keys_.command(cmd, keyid, mode, key, regs_.built(), regs_.building());

  // a new internal key voids the tree built under the old one
  if (cmd == KeyCmd::CommitInternal && status == KeyStatus::Ok) regs_.set_built(false);
  return status;
}

Registers::Access Model::apb_write(uint32_t addr, uint32_t data, uint8_t strb) {
  if (Stats::mapped(addr)) {
    if (addr == reg::kStatCtrl && (strb & 1) && (data & 1)) stats_.clear();
    return Registers::Access{};
  }

  // SME_REGION_CTRL is frozen while a build runs or a key ID is in GCM mode, and BUILD has
  // conditions of its own. A refused write changes nothing, ENABLE included.
  bool build = false;
  if (addr == reg::kRegionCtrl && !regs_.cfg_locked()) {
    bool gcm_key = false;
    for (unsigned k = 0; k < keys_.num_keys(); k++) gcm_key |= keys_.entry(k).mode == Mode::Gcm;
    if (regs_.building() || gcm_key) return Registers::Access{true, 0};
    build = (strb & 1) && (data & reg::kRegionBuild);
    if (build && (!(data & reg::kRegionEnable) || !keys_.internal_committed_since_build()))
      return Registers::Access{true, 0};
  }

  std::optional<Registers::LogEntry> head;
  if (!regs_.log().empty()) head = regs_.log().front();
  size_t before = regs_.log().size();
  Registers::Access access = regs_.write(addr, data, strb);
  if (head && regs_.log().size() < before) {
    auto found = log_expected_.find(*head);
    if (found != log_expected_.end()) log_expected_.erase(found);
  }
  if (build && !access.slverr) start_build();
  return access;
}

Registers::Access Model::apb_read(uint32_t addr) const {
  return Stats::mapped(addr) ? stats_.read(addr) : regs_.read(addr);
}

bool Model::start_build() {
  if (!regs_.enabled() || !keys_.internal_committed_since_build() || regs_.building()) return false;
  for (unsigned k = 0; k < keys_.num_keys(); k++)
    if (keys_.entry(k).mode == Mode::Gcm) return false;
  RegionMap region = regs_.region();
  gcm_.reset(region);

  // The build zeroes every counter, so data lines written before it read as never written
  for (auto& [line, history] : lines_)
    for (DramLine& version : history.versions) {
      version.gcm = false;
      version.rekey = false;
    }
  keys_.mark_build();
  regs_.set_built(false);
  regs_.set_building(true);
  meta_ranges_.push_back({region.meta_base, region.meta_base + region.prot_size / 4});
  return true;
}

void Model::finish_build() {
  if (!regs_.building()) return;
  regs_.set_building(false);
  regs_.set_built(true);
}

bool Model::build_region() {
  if (!regs_.enabled() || !start_build()) return false;
  finish_build();
  return true;
}

bool Model::dram_unknown(uint64_t line_addr) const {
  if (unknown_.count(line_addr)) return true;
  for (auto& [begin, end] : meta_ranges_)
    if (line_addr >= begin && line_addr < end) return true;
  return false;
}

// GCM data writes and directed metadata failures

void Model::owe_data_write(uint64_t line_addr, const Line& cipher, unsigned keyid, const Key& key,
                           const GcmState::Counter& counter, bool encrypted, bool poison, const Line& plain) {
  DataWrite write;
  write.plain = plain;
  write.prior = current(line_addr);
  write.line_addr = line_addr;
  write.cipher = cipher;
  write.encrypted = encrypted;
  write.keyid = keyid;
  write.key = key;
  write.iv = gcm_data_iv(gcm_.region().line_index(line_addr), counter.major, counter.minor);
  write.poison = poison;
  data_writes_[line_addr].push_back(write);
}

bool Model::take_data_write(uint64_t line_addr, DataWrite& write) {
  auto unsettled = floating_.find(line_addr);
  if (unsettled != floating_.end() && !data_writes_.count(line_addr)) {
    const FloatLine& line = unsettled->second;
    size_t ahead = line.ahead;
    for (size_t k = 0; k < line.writes.size(); k++)
      if (line.writes[k].queued_at_open) ahead = std::max(ahead, k + 1);
    settle_line(line_addr, ahead);
  }
  auto found = data_writes_.find(line_addr);
  if (found == data_writes_.end() || found->second.empty()) return false;
  write = found->second.front();
  found->second.pop_front();
  if (found->second.empty()) data_writes_.erase(found);
  return true;
}

size_t Model::data_writes_owed() const {
  size_t count = 0;
  for (auto& [line, queue] : data_writes_) count += queue.size();
  for (auto& [line, unsettled] : floating_) count += 1 + unsettled.writes.size() - unsettled.ahead;
  return count;
}

void Model::expect_meta_failure(uint64_t line_addr, LogClass log_class, uint64_t meta_line_addr) {
  meta_failures_[line_addr & ~uint64_t{63}] = MetaFailure{log_class, meta_line_addr & ~uint64_t{63}};
}

void Model::expect_rekey_mac_fault(uint64_t mac_line_addr, bool poison, bool error) {
  LogClass log_class = meta_fetch_class(poison, error);
  if (log_class != LogClass::None) rekey_mac_faults_[mac_line_addr & ~uint64_t{63}] = log_class;
}

void Model::expect_rekey_write_error(uint64_t line_addr) { rekey_write_errors_.insert(line_addr & ~uint64_t{63}); }

void Model::expect_meta_failure_once(uint64_t line_addr, LogClass log_class, uint64_t meta_line_addr) {
  uint64_t meta_line = meta_line_addr & ~uint64_t{63};
  meta_failures_[line_addr & ~uint64_t{63}] = MetaFailure{log_class, meta_line, true};
  meta_logged_once_.erase(meta_line);
}

void Model::log_meta_failure(const MetaFailure& failure) {
  if (failure.once && !meta_logged_once_.insert(failure.meta_line_addr).second) return;
  log(failure.log_class, failure.meta_line_addr, 0);
}

void Model::meta_write_error(uint64_t meta_line_addr, LogClass log_class) {
  const RegionMap& region = gcm_.region();
  uint64_t addr = meta_line_addr & ~uint64_t{63};
  log(log_class, addr, 0);
  meta_write_errors_.insert(addr);
  if (region.meta_kind(addr) == MetaKind::Mac)
    for (unsigned slot = 0; slot < 8; slot++) open_lines_.insert(region.mac_data_line(addr, slot));
  if (region.meta_kind(addr) == MetaKind::Counter) {
    uint64_t page_base = region.prot_base + region.counter_page(addr) * kPageLines * kLineBytes;
    for (unsigned i = 0; i < kPageLines; i++) open_lines_.insert(page_base + i * kLineBytes);
  }
}

bool Model::accept_open_entry(const Registers::LogEntry& entry) {
  bool data_line = entry.log_class == LogClass::DataTag && open_lines_.count(entry.addr);
  bool meta_line = (entry.log_class == LogClass::CtrTag || entry.log_class == LogClass::DataTag) &&
                   meta_write_errors_.count(entry.addr);
  if (!data_line && !meta_line) return false;
  stats_.failure(entry.log_class);
  return true;
}

Model::MetaFailure Model::take_meta_failure(uint64_t line_addr) {
  auto found = meta_failures_.find(line_addr);
  if (found == meta_failures_.end()) return MetaFailure{};
  MetaFailure failure = found->second;
  meta_failures_.erase(found);
  return failure;
}

void Model::tamper(uint64_t line_addr, const Line& data) {
  DramLine value = current(line_addr);
  value.data = data;
  store(line_addr, value);
  recent_writes_.erase(line_addr);
}

void Model::tamper_slot(uint64_t line_addr, const MacSlot& slot) {
  DramLine value = current(line_addr);
  value.slot = slot;
  store(line_addr, value);
  recent_writes_.erase(line_addr);
}

// DRAM behaviour

void Model::set_read_fault(uint64_t line_addr, ReadFault fault) {
  if (fault == ReadFault::None)
    read_faults_.erase(line_addr);
  else
    read_faults_[line_addr] = fault;
}

void Model::set_write_fault(uint64_t line_addr, bool fault) {
  if (fault)
    write_faults_[line_addr] = true;
  else
    write_faults_.erase(line_addr);
}

ReadFault Model::read_fault(uint64_t line_addr, const DramLine& stored) const {
  auto found = read_faults_.find(line_addr);
  if (found != read_faults_.end()) return found->second;
  if (stored.poison && stored_poison_fails_) return ReadFault::Poison;
  return ReadFault::None;
}

Model::History& Model::history(uint64_t line_addr) {
  auto found = lines_.find(line_addr);
  if (found != lines_.end()) return found->second;
  History& fresh = lines_[line_addr];
  DramLine initial;
  if (dram_init_) initial.data = dram_init_(line_addr);
  fresh.versions.push_back(initial);
  return fresh;
}

const Model::DramLine& Model::current(uint64_t line_addr) { return history(line_addr).versions.back(); }

void Model::store(uint64_t line_addr, const DramLine& value) {
  History& line = history(line_addr);
  line.versions.push_back(value);
  if (line.readers == 0) {
    line.base_seq += line.versions.size() - 1;
    line.versions.erase(line.versions.begin(), line.versions.end() - 1);
  }
  unknown_.erase(line_addr);
  recent_writes_.insert(line_addr);
}

void Model::preload(uint64_t line_addr, const Line& data, bool poison) {
  DramLine value;
  value.data = data;
  value.poison = poison;
  store(line_addr, value);
  recent_writes_.erase(line_addr);
}

Model::DramLine Model::dram_line(uint64_t line_addr) const {
  auto found = lines_.find(line_addr);
  if (found != lines_.end()) return found->second.versions.back();
  DramLine initial;
  if (dram_init_) initial.data = dram_init_(line_addr);
  return initial;
}

std::map<uint64_t, Model::DramLine> Model::dram_image() const {
  std::map<uint64_t, DramLine> image;
  for (auto& [line, history] : lines_)
    if (!unknown_.count(line)) image[line] = history.versions.back();
  return image;
}

void Model::log(LogClass log_class, uint64_t addr, unsigned keyid) {
  Registers::LogEntry entry{log_class, addr & kAddrMask & ~uint64_t{63}, keyid & 0x7F};
  stats_.failure(log_class);
  if (regs_.push_log(entry)) log_expected_.insert(entry);
  if (regs_.lockdown_enabled() &&
      (log_class == LogClass::DataTag || log_class == LogClass::CtrTag || log_class == LogClass::NodeTag ||
       log_class == LogClass::EvictFail))
    regs_.set_lockdown(true);
  if (log_class == LogClass::EvictFail) regs_.set_lockdown(true);
}

std::vector<Registers::LogEntry> Model::log_expected() const {
  return std::vector<Registers::LogEntry>(log_expected_.begin(), log_expected_.end());
}

void Model::log_popped(const Registers::LogEntry& entry) {
  auto found = log_expected_.find(entry);
  if (found != log_expected_.end()) log_expected_.erase(found);
  regs_.drop_log(entry);
}

std::string Model::compare_log(const std::vector<Registers::LogEntry>& seen) const {
  std::multiset<Registers::LogEntry> expected = log_expected_;
  std::string errors;
  for (auto& entry : seen) {
    auto found = expected.find(entry);
    if (found == expected.end())
      errors += format("unexpected log entry class %llu addr 0x%010llx keyid %llu; ",
                       static_cast<uint64_t>(entry.log_class), entry.addr, entry.keyid);
    else
      expected.erase(found);
  }
  for (auto& entry : expected)
    errors += format("missing log entry class %llu addr 0x%010llx keyid %llu; ", static_cast<uint64_t>(entry.log_class),
                     entry.addr, entry.keyid);
  return errors;
}

// Slave-port checks

Refusal Model::check(const AxReq& req) const {
  const KeyEntry& key = keys_.entry(req.keyid);
  if (req.keyid >= keys_.num_keys() || key.mode == Mode::Off) return Refusal::KeyId;
  if (!shape_ok(req)) return Refusal::Shape;

  uint64_t addr = req.addr & kAddrMask;
  bool in_region = false;
  if (regs_.enabled()) {
    RegionMap region = regs_.region();
    if (region.in_meta(addr)) return Refusal::Area;
    in_region = region.in_region(addr);
  }
  if ((key.mode == Mode::Gcm) != in_region) return Refusal::Area;

  if (regs_.lockdown() && key.mode == Mode::Gcm) return Refusal::Lockdown;
  return Refusal::None;
}

Model::Snapshot Model::snapshot(const AxReq& req) const {
  Snapshot state;
  state.refusal = check(req);
  state.key = keys_.entry(req.keyid);
  state.mode = state.key.mode;
  return state;
}

// Reads

void Model::accept_read(const AxReq& req) {
  Snapshot state = snapshot(req);
  std::vector<uint64_t> lines = burst_lines(req);
  auto& queue = reads_[req.id];
  for (size_t i = 0; i < lines.size(); i++) {
    ReadLine line;
    line.line_addr = lines[i];
    line.last = i + 1 == lines.size();
    line.state = state;
    line.keyid = req.keyid;
    if (state.refusal == Refusal::None) {
      History& history = this->history(lines[i]);
      history.readers++;
      line.seq_at_accept = history.base_seq + history.versions.size() - 1;
      stats_.line(false, state.mode);
      // a GCM read asks for its counter and its MAC slot together
      if (state.mode == Mode::Gcm) {
        line.meta = take_meta_failure(lines[i]);
        stats_.meta_lookup(2);
      }

      // until the page is released, a read may still be served under the old counters
      bool held = state.mode == Mode::Gcm && gcm_.region().in_region(lines[i]) &&
                  holds_.count(gcm_.region().line_index(lines[i]) / kPageLines);
      if (held && history.versions.back().rekey && history.versions.size() > 1) line.seq_at_accept--;
    }
    queue.push_back(line);
  }
}

Line Model::decrypt_for(const ReadLine& line, const DramLine& stored, LogClass& fail) const {
  fail = LogClass::None;
  ReadFault fault = read_fault(line.line_addr, stored);
  if (fault == ReadFault::Poison) {
    fail = LogClass::DataPoison;
    return Line{};
  }
  if (fault == ReadFault::Error) {
    fail = LogClass::DramRdErr;
    return Line{};
  }

  switch (line.state.mode) {
    case Mode::Bypass:
      return stored.data;
    case Mode::Xts:
      return xts_decrypt(line.state.key.data, line.state.key.tweak, line.line_addr, stored.data);
    case Mode::Gcm: {
      Line plain{};
      GcmState::Counter counter{stored.major, stored.minor};
      if (!stored.gcm) counter = GcmState::Counter{};
      fail = gcm_open(gcm_.region(), line.line_addr, line.keyid, line.state.key.data, counter, stored.slot,
                      stored.data, plain);
      return fail == LogClass::None ? plain : Line{};
    }
    default:
      return Line{};
  }
}

std::string Model::check_read_beat(uint16_t id, const Line& data, Resp resp, bool poison, bool last) {
  auto found = reads_.find(id);
  if (found == reads_.end() || found->second.empty()) return format("R beat on ID 0x%04llx with no read pending", id);
  ReadLine line = found->second.front();
  found->second.pop_front();

  // counted as seen, because a beat that fails its check below stops the test
  stats_.read_beat(resp, poison);

  std::string where = format("R ID 0x%04llx line 0x%010llx keyid %llu", id, line.line_addr, line.keyid);
  if (last != line.last) return where + format(": RLAST %llu, expected %llu", last, line.last);

  if (line.state.refusal != Refusal::None) {
    std::string error;
    if (resp != Resp::SlvErr) error += std::string(": refused (") + name(line.state.refusal) + ") but resp " + resp_name(resp);
    if (poison) error += ": refused line with poison set";
    if (data != Line{}) error += ": refused line with nonzero data";
    return error.empty() ? error : where + error;
  }

  History& history = this->history(line.line_addr);
  if (history.readers) history.readers--;
  bool unknown = unknown_.count(line.line_addr) != 0;

  if (line.meta.log_class != LogClass::None) {
    if (history.readers == 0) {
      history.base_seq += history.versions.size() - 1;
      history.versions.erase(history.versions.begin(), history.versions.end() - 1);
    }
    std::string error;
    if (resp != Resp::SlvErr) error += std::string(": metadata failure (") + name(line.meta.log_class) + ") but resp " + resp_name(resp);
    if (!poison) error += ": metadata failure without poison";
    if (data != Line{}) error += ": metadata failure with nonzero data";
    if (!error.empty()) return where + error;
    log_meta_failure(line.meta);
    return "";
  }

  // any version from the one at AR to the newest is allowed
  size_t first = line.seq_at_accept >= history.base_seq ? line.seq_at_accept - history.base_seq : 0;
  std::string expected;
  bool matched = unknown;
  LogClass matched_fail = LogClass::None;
  for (size_t v = first; v < history.versions.size() && !matched; v++) {
    LogClass fail;
    Line plain = decrypt_for(line, history.versions[v], fail);
    Resp want_resp = fail == LogClass::None ? Resp::Okay : Resp::SlvErr;
    bool want_poison = fail != LogClass::None;
    if (resp == want_resp && poison == want_poison && data == plain) {
      matched = true;
      matched_fail = fail;
    } else if (expected.empty()) {
      expected = std::string(resp_name(want_resp)) + " poison " + (want_poison ? "1" : "0") + " data " + hex(plain);
    }
  }

  if (history.readers == 0) {
    history.base_seq += history.versions.size() - 1;
    history.versions.erase(history.versions.begin(), history.versions.end() - 1);
  }

  // under a counter or MAC line whose write-back failed, a read may fail however it was written
  if (!matched && open_lines_.count(line.line_addr) && resp == Resp::SlvErr && poison && data == Line{}) return "";
  if (!matched)
    return where + ": seen " + resp_name(resp) + " poison " + (poison ? "1" : "0") + " data " + hex(data) +
           ", expected " + expected +
           (history.versions.size() > 1 ? " (or a later write)" : "");
  if (matched_fail != LogClass::None) log(matched_fail, line.line_addr, line.keyid);
  return "";
}

// Writes

void Model::accept_write(const AxReq& req) {
  auto burst = std::make_shared<WriteBurst>();
  burst->req = req;
  burst->state = snapshot(req);
  burst->lines = burst_lines(req);
  w_queue_.push_back(burst);
  b_queue_[req.id].push_back(burst);

  while (!early_beats_.empty() && !w_queue_.empty()) {
    EarlyBeat beat = early_beats_.front();
    early_beats_.pop_front();
    write_beat(beat.data, beat.strobes, beat.last, beat.poison);
  }
}

void Model::write_beat(const Line& data, Strobe strobes, bool last, bool poison) {
  if (w_queue_.empty()) {
    early_beats_.push_back(EarlyBeat{data, strobes, last, poison});
    return;
  }
  std::shared_ptr<WriteBurst> burst = w_queue_.front();
  unsigned beat = burst->beats++;
  bool last_expected = beat == burst->req.len;
  bool refused = burst->state.refusal != Refusal::None;

  if (!burst->wlast_bad && last != last_expected) {
    burst->wlast_bad = true;
    if (!refused) log(LogClass::Protocol, burst->lines[beat], burst->req.keyid);
  }
  if (!refused && !burst->wlast_bad) apply_write_line(*burst, beat, data, strobes, poison);
  if (!burst->errors_owed.empty() && (write_errors_out_.empty() || write_errors_out_.back() != burst))
    write_errors_out_.push_back(burst);

  if (burst->beats == unsigned{burst->req.len} + 1) w_queue_.pop_front();
}

void Model::apply_write_line(WriteBurst& burst, unsigned beat, const Line& data, Strobe strobes, bool poison) {
  uint64_t line_addr = burst.lines[beat];
  unsigned keyid = burst.req.keyid;
  const KeyEntry& key = burst.state.key;
  DramLine old_line = current(line_addr);
  DramLine next;
  next.poison = poison;
  bool partial = strobes != kAllStrobes;
  stats_.line(true, burst.state.mode);

  // A GCM write asks for its counter once, and a partial one first looks up the old counter and
  // MAC slot for its read half
  if (burst.state.mode == Mode::Gcm) {
    stats_.meta_lookup(partial ? 2 : 1);
    MetaFailure meta = take_meta_failure(line_addr);
    if (meta.log_class != LogClass::None) {
      burst.failed = true;
      log_meta_failure(meta);
      return;
    }
  }

  // read half of a read-modify-write
  Line old_plain{};
  if (partial && burst.state.mode != Mode::Bypass) {
    if (unknown_.count(line_addr)) {
      burst.failed_unknown = true;
      return;
    }
    LogClass fail = LogClass::None;
    ReadFault fault = read_fault(line_addr, old_line);
    if (fault == ReadFault::Poison) fail = LogClass::DataPoison;
    if (fault == ReadFault::Error) fail = LogClass::DramRdErr;
    if (fail == LogClass::None && burst.state.mode == Mode::Xts)
      old_plain = xts_decrypt(key.data, key.tweak, line_addr, old_line.data);
    if (fail == LogClass::None && burst.state.mode == Mode::Gcm) {
      GcmState::Counter counter{old_line.major, old_line.minor};
      if (!old_line.gcm) counter = GcmState::Counter{};
      fail = gcm_open(gcm_.region(), line_addr, keyid, key.data, counter, old_line.slot, old_line.data, old_plain);
    }
    if (fail != LogClass::None) {
      burst.failed = true;
      log(fail, line_addr, keyid);
      return;
    }
    if (burst.state.mode == Mode::Gcm) stats_.meta_lookup();
  }

  switch (burst.state.mode) {
    case Mode::Bypass:
      next.data = merge(old_line.data, data, strobes);
      break;
    case Mode::Xts:
      next.data = xts_encrypt(key.data, key.tweak, line_addr, merge(old_plain, data, strobes));
      break;
    case Mode::Gcm: {
      Line plain = merge(old_plain, data, strobes);

      // a line of a page under re-encryption waits to be settled
      auto unsettled = floating_.find(line_addr);
      if (unsettled != floating_.end()) {
        FloatLine& line = unsettled->second;
        FloatWrite write;
        write.plain = plain;
        write.keyid = keyid;
        write.key = key.data;
        write.poison = poison;
        write.may_precede = holds_.count(gcm_.region().line_index(line_addr) / kPageLines) != 0;
        line.writes.push_back(write);
        gcm_.set_minor(line_addr, static_cast<unsigned>(line.writes.size()));
        next = seal_line(line_addr, keyid, key.data, {line.new_major, static_cast<unsigned>(line.writes.size())},
                         plain, poison);
        break;
      }

      GcmState::Counter counter;
      if (!gcm_.next_counter(line_addr, counter)) {
        rekey_page(line_addr, keyid, key, plain, poison, &burst);
        return;
      }
      next.data = gcm_.seal(line_addr, keyid, key.data, counter, plain);
      owe_data_write(line_addr, next.data, keyid, key.data, counter, true, poison, plain);
      next.gcm = true;
      next.major = counter.major;
      next.minor = counter.minor;
      next.slot = gcm_.slot(line_addr);
      break;
    }
    default:
      return;
  }

  if (write_faults_.count(line_addr)) {
    burst.write_fault = true;
    burst.errors_owed.push_back(line_addr);
    log(LogClass::DramWrErr, line_addr, keyid);
    if (write_fault_keeps_old_) return;
  }
  store(line_addr, next);
}

Model::DramLine Model::seal_line(uint64_t line_addr, unsigned keyid, const Key& key, const GcmState::Counter& counter,
                                 const Line& plain, bool poison) const {
  DramLine line;
  Iv iv = gcm_data_iv(gcm_.region().line_index(line_addr), counter.major, counter.minor);
  Aad aad = gcm_data_aad(line_addr, keyid);
  line.slot.tag = gcm_encrypt(key, iv, aad.data(), aad.size(), &plain, &line.data);
  line.slot.keyid = keyid;
  line.gcm = true;
  line.major = counter.major;
  line.minor = counter.minor;
  line.poison = poison;
  return line;
}

void Model::rekey_page(uint64_t line_addr, unsigned keyid, const KeyEntry& key, const Line& plain, bool poison,
                       const WriteBurst* burst) {
  const RegionMap& region = gcm_.region();
  uint64_t page = region.line_index(line_addr) / kPageLines;
  uint64_t page_base = region.prot_base + page * kPageLines * kLineBytes;

  // a page that overflows again before the last re-encryption settled
  for (unsigned i = 0; i < kPageLines; i++) {
    uint64_t addr = page_base + i * kLineBytes;
    auto unsettled = floating_.find(addr);
    if (unsettled != floating_.end()) settle_line(addr, unsettled->second.writes.size());
  }

  // Every other line as it stood before its writes that have not reached DRAM. Those writes may
  // have taken their counters before the hand-over or be held until the release.
  uint64_t old_major = gcm_.counter(page_base).major;
  uint64_t new_major = old_major + 1;
  std::set<uint64_t> failed_macs;
  for (unsigned i = 0; i < kPageLines; i++) {
    uint64_t addr = page_base + i * kLineBytes;
    if (addr == line_addr) continue;
    FloatLine line;
    line.old_major = old_major;
    line.new_major = new_major;
    line.write_error = rekey_write_errors_.erase(addr) != 0;
    auto owed = data_writes_.find(addr);
    size_t first = 0;
    if (owed != data_writes_.end())
      for (size_t k = 0; k < owed->second.size(); k++)
        if (owed->second[k].rekey) first = k + 1;
    if (owed != data_writes_.end() && first < owed->second.size()) {
      std::deque<DataWrite>& queue = owed->second;
      line.base = queue[first].prior;
      for (size_t k = first; k < queue.size(); k++) {
        FloatWrite write;
        write.plain = queue[k].plain;
        write.keyid = queue[k].keyid;
        write.key = queue[k].key;
        write.poison = queue[k].poison;
        write.may_precede = true;
        write.queued_at_open = true;
        line.writes.push_back(write);
      }
      queue.resize(first);
      if (queue.empty()) data_writes_.erase(owed);
    } else {
      line.base = current(addr);
    }

    // the base content, opened under the key ID in its slot
    GcmState::Counter counter{line.base.major, line.base.minor};
    uint64_t mac_line = region.mac_line_addr(addr);
    // META_POISON marks a line under a failed MAC fetch of either class, which gets no entry of its own
    if (rekey_mac_faults_.count(mac_line)) {
      line.base_fail = LogClass::MetaPoison;
      line.base_keyid = 0;
      failed_macs.insert(mac_line);
    } else if (!line.base.gcm || counter.zero()) {
      line.base_keyid = keyid;
      line.base_key = key.data;
    } else {
      MacSlot slot = line.base.slot;
      line.base_keyid = slot.keyid;
      bool own = slot.keyid == keyid;
      KeyEntry owner = own ? key : keys_.entry(slot.keyid);
      line.base_key = owner.data;
      ReadFault fault = read_fault(addr, line.base);
      if (owner.mode != Mode::Gcm)
        line.base_fail = LogClass::RekeyKey;
      else if (fault != ReadFault::None)
        line.base_fail = fetch_fail(fault);
      else if (gcm_open(region, addr, slot.keyid, owner.data, counter, slot, line.base.data, line.base_plain) !=
               LogClass::None)
        line.base_fail = LogClass::RekeyTag;
    }
    floating_[addr] = line;
  }

  // A failed MAC line is logged once, and its lines take key ID 0 with no entry of their own
  for (uint64_t mac_line : failed_macs) {
    log(rekey_mac_faults_[mac_line], mac_line, 0);
    rekey_mac_faults_.erase(mac_line);
  }

  // the overflowing write asks for its counter again after the release, without an increment
  gcm_.bump_major(page);
  stats_.rekey();
  stats_.meta_lookup();

  // keep each line's version from before the re-encryption until the release
  if (!holds_.count(page))
    for (unsigned i = 0; i < kPageLines; i++) history(page_base + i * kLineBytes).readers++;
  holds_[page] = burst;

  // the overflowing line takes minor 0 under the writer's own key ID
  GcmState::Counter zero{new_major, 0};
  DramLine next = seal_line(line_addr, keyid, key.data, zero, plain, poison);
  owe_data_write(line_addr, next.data, keyid, key.data, zero, true, poison, plain);
  data_writes_[line_addr].back().rekey = true;
  gcm_.set_line(line_addr, zero, next.slot);
  next.rekey = true;
  store(line_addr, next);

  // reads see the other lines as re-encrypted after their writes in W order, which has the same
  // plaintext and the same failures whichever side the writes fall on
  for (unsigned i = 0; i < kPageLines; i++) {
    uint64_t addr = page_base + i * kLineBytes;
    if (addr == line_addr) continue;
    FloatLine& line = floating_[addr];
    unsigned minor = static_cast<unsigned>(line.writes.size());
    gcm_.set_minor(addr, minor);
    DramLine shown;
    if (!line.writes.empty()) {
      const FloatWrite& last = line.writes.back();
      shown = seal_line(addr, last.keyid, last.key, {new_major, minor}, last.plain, last.poison);
    } else if (line.base_fail != LogClass::None) {
      shown.gcm = true;
      shown.major = new_major;
      shown.slot.keyid = line.base_keyid;
    } else {
      shown = seal_line(addr, line.base_keyid, line.base_key, zero, line.base_plain, false);
    }
    if (line.writes.empty() && line.write_error) shown = kept_after_write_error(addr, line, shown);
    shown.rekey = true;
    store(addr, shown);
  }
}

bool Model::settle_data_write(uint64_t line_addr, const Line& cipher) {
  auto found = floating_.find(line_addr);
  if (found == floating_.end()) return false;
  FloatLine& line = found->second;

  // the next unsettled write, ahead of the re-encryption
  unsigned base_minor = line.base.gcm ? line.base.minor : 0;
  if (line.ahead < line.writes.size() && line.writes[line.ahead].may_precede && base_minor + line.ahead < 63) {
    const FloatWrite& write = line.writes[line.ahead];
    GcmState::Counter counter{line.old_major, base_minor + static_cast<unsigned>(line.ahead) + 1};
    if (seal_line(line_addr, write.keyid, write.key, counter, write.plain, write.poison).data == cipher) {
      float_ahead(line_addr, line);
      return true;
    }
  }

  // the re-encryption of what the line holds by then
  Rekeyed rekeyed = rekey_outcome(line_addr, line);
  if (rekeyed.line.data != cipher) return false;
  settle_line(line_addr, line.ahead);
  return true;
}

std::string Model::explain_float_write(uint64_t line_addr, const Line& cipher) const {
  auto found = floating_.find(line_addr);
  if (found == floating_.end()) return "line not under re-encryption";
  const FloatLine& line = found->second;
  uint32_t index = gcm_.region().line_index(line_addr);

  // known plaintexts of the page
  std::vector<std::pair<std::string, Line>> plains{{"zeros", Line{}}};
  for (auto& [addr, other] : floating_) {
    if (gcm_.region().line_index(addr) / kPageLines != index / kPageLines) continue;
    plains.push_back({format("base of 0x%010llx", addr), other.base_plain});
    for (size_t k = 0; k < other.writes.size(); k++)
      plains.push_back({format("write %llu of 0x%010llx", uint64_t{k}, addr), other.writes[k].plain});
  }

  std::vector<Key> keys{line.base_key};
  for (auto& write : line.writes) keys.push_back(write.key);
  std::string text = format("base major %llu minor %llu, %llu writes, %llu ahead:", line.base.major,
                            uint64_t{line.base.minor}, uint64_t{line.writes.size()}, uint64_t{line.ahead});
  for (size_t k = 0; k < keys.size(); k++)
    for (uint64_t major : {line.old_major, line.new_major})
      for (unsigned minor = 0; minor < 64; minor++) {
        Iv iv = gcm_data_iv(index, major, minor);
        Line plain;
        gcm_encrypt(keys[k], iv, nullptr, 0, &cipher, &plain);
        for (auto& [name, candidate] : plains)
          if (candidate == plain)
            text += " [" + name + format(" under key %llu at major %llu minor %llu]", uint64_t{k}, major, uint64_t{minor});
      }
  return text;
}

LogClass meta_fetch_class(bool poison, bool error) {
  if (poison) return LogClass::MetaPoison;
  if (error) return LogClass::DramRdErr;
  return LogClass::None;
}

// A poisoned or failed fetch is logged with the class a read would get, not REKEY_TAG
LogClass Model::fetch_fail(ReadFault fault) {
  if (fault == ReadFault::Poison) return LogClass::DataPoison;
  if (fault == ReadFault::Error) return LogClass::DramRdErr;
  return LogClass::None;
}

Model::Rekeyed Model::rekey_outcome(uint64_t line_addr, const FloatLine& line) const {
  Rekeyed out;
  GcmState::Counter zero{line.new_major, 0};
  out.fail = line.base_fail;
  out.keyid = line.base_keyid;
  out.key = line.base_key;
  out.plain = line.base_plain;
  if (line.ahead > 0) {
    // the re-encryption reads back what that write left in DRAM
    const FloatWrite& write = line.writes[line.ahead - 1];
    out.keyid = write.keyid;
    out.key = write.key;
    out.plain = write.plain;
    DramLine written;
    written.poison = write.poison;
    out.fail = fetch_fail(read_fault(line_addr, written));
  }
  if (out.fail == LogClass::None) {
    out.line = seal_line(line_addr, out.keyid, out.key, zero, out.plain, false);
  } else {
    out.plain = Line{};
    out.line.gcm = true;
    out.line.major = line.new_major;
    out.line.slot.keyid = out.keyid;
  }
  out.line.rekey = true;
  return out;
}

// What DRAM holds after a re-encryption write that got an error response: the line as it was,
// now checked under the new major, minor 0 and the re-encryption's slot
Model::DramLine Model::kept_after_write_error(uint64_t line_addr, const FloatLine& line, const DramLine& written) const {
  DramLine kept = written;
  kept.data = line.base.data;
  kept.poison = line.base.poison;
  if (line.ahead > 0) {
    const FloatWrite& write = line.writes[line.ahead - 1];
    unsigned base_minor = line.base.gcm ? line.base.minor : 0;
    GcmState::Counter counter{line.old_major, base_minor + static_cast<unsigned>(line.ahead)};
    DramLine before = seal_line(line_addr, write.keyid, write.key, counter, write.plain, write.poison);
    kept.data = before.data;
    kept.poison = before.poison;
  }
  return kept;
}

void Model::float_ahead(uint64_t line_addr, FloatLine& line) {
  const FloatWrite& write = line.writes[line.ahead];
  unsigned base_minor = line.base.gcm ? line.base.minor : 0;
  GcmState::Counter counter{line.old_major, base_minor + static_cast<unsigned>(line.ahead) + 1};
  DramLine sealed = seal_line(line_addr, write.keyid, write.key, counter, write.plain, write.poison);
  owe_data_write(line_addr, sealed.data, write.keyid, write.key, counter, true, write.poison, write.plain);
  gcm_.set_line(line_addr, {line.new_major, static_cast<unsigned>(line.writes.size())}, sealed.slot);
  line.ahead++;
}

void Model::settle_line(uint64_t line_addr, size_t ahead) {
  auto found = floating_.find(line_addr);
  if (found == floating_.end()) return;
  FloatLine line = found->second;
  floating_.erase(found);
  while (line.ahead < ahead && line.ahead < line.writes.size()) float_ahead(line_addr, line);

  // the re-encryption of the last write ahead of it, or of the base
  GcmState::Counter counter{line.new_major, 0};
  Rekeyed rekeyed = rekey_outcome(line_addr, line);
  DramLine last = rekeyed.line;
  if (rekeyed.fail != LogClass::None && rekeyed.fail != LogClass::MetaPoison)
    log(rekeyed.fail, line_addr, rekeyed.keyid);
  owe_data_write(line_addr, last.data, rekeyed.keyid, rekeyed.key, counter, rekeyed.fail == LogClass::None, false,
                 rekeyed.plain);
  data_writes_[line_addr].back().rekey = true;
  gcm_.set_line(line_addr, counter, last.slot);

  // The write error is logged after the line's own entry. The slot may keep the new tag or be
  // failed like a line that failed its check, and both leave the line failing.
  if (line.write_error) {
    log(LogClass::DramWrErr, line_addr, rekeyed.keyid);
    last = kept_after_write_error(line_addr, line, last);
    MacSlot failed;
    failed.keyid = rekeyed.keyid;
    if (rekeyed.fail == LogClass::None) gcm_.allow_slot(line_addr, failed);
  }

  // the held writes, under the new major
  for (size_t k = line.ahead; k < line.writes.size(); k++) {
    const FloatWrite& write = line.writes[k];
    counter.minor++;
    last = seal_line(line_addr, write.keyid, write.key, counter, write.plain, write.poison);
    owe_data_write(line_addr, last.data, write.keyid, write.key, counter, true, write.poison, write.plain);
    gcm_.set_line(line_addr, counter, last.slot);
  }
  store(line_addr, last);
}

// Writes of one line reach the controller in W beat order and each waits for the B of the one
// before, so the error responses of a line come back in that order too
void Model::write_error_back(uint64_t line_addr, uint64_t cycle) {
  uint64_t line = line_addr & ~uint64_t{63};
  for (auto burst = write_errors_out_.begin(); burst != write_errors_out_.end(); ++burst) {
    std::vector<uint64_t>& owed = (*burst)->errors_owed;
    auto found = std::find(owed.begin(), owed.end(), line);
    if (found == owed.end()) continue;
    owed.erase(found);
    (*burst)->error_back = std::min((*burst)->error_back, cycle);
    if (owed.empty()) write_errors_out_.erase(burst);
    return;
  }
}

std::string Model::check_b(uint16_t id, Resp resp, uint64_t offer_cycle, uint64_t stall_cycle) {
  auto found = b_queue_.find(id);
  if (found == b_queue_.end() || found->second.empty()) return format("B on ID 0x%04llx with no write pending", id);
  std::shared_ptr<WriteBurst> burst = found->second.front();
  found->second.pop_front();
  stats_.b_response(resp);

  // the overflowing burst's B comes at the release, so later writes of the page run after it
  for (auto hold = holds_.begin(); hold != holds_.end();) {
    if (hold->second == burst.get()) {
      for (auto& [line_addr, unsettled] : floating_)
        if (gcm_.region().line_index(line_addr) / kPageLines == hold->first)
          for (auto& write : unsettled.writes) write.may_precede = false;
      uint64_t page_base = gcm_.region().prot_base + hold->first * kPageLines * kLineBytes;
      for (unsigned i = 0; i < kPageLines; i++) {
        History& line = history(page_base + i * kLineBytes);
        if (line.readers) line.readers--;
        if (line.readers == 0) {
          line.base_seq += line.versions.size() - 1;
          line.versions.erase(line.versions.begin(), line.versions.end() - 1);
        }
      }
      hold = holds_.erase(hold);
    } else {
      ++hold;
    }
  }

  std::string where = format("B ID 0x%04llx addr 0x%010llx len %llu keyid %llu", id, burst->req.addr, burst->req.len,
                             burst->req.keyid);
  if (burst->beats < unsigned{burst->req.len} + 1)
    return where + format(": B after %llu of %llu W beats", burst->beats, burst->req.len + 1ull);

  bool error = burst->state.refusal != Refusal::None || burst->wlast_bad || burst->failed;
  if (burst->failed_unknown) return "";

  // A DRAM write error back before the B is offered makes it SLVERR, one back later leaves it OKAY
  bool write_error = false;
  if (burst->write_fault && !error) {
    if (offer_cycle == kNoCycle) return "";
    bool back = burst->error_back != kNoCycle && burst->error_back < offer_cycle;
    if (back && burst->error_back + write_error_margin_ > offer_cycle) return "";
    if (back && stall_cycle != kNoCycle && stall_cycle >= burst->error_back) return "";
    write_error = back;
  }

  Resp want = error || write_error ? Resp::SlvErr : Resp::Okay;
  if (resp != want) {
    std::string why = burst->state.refusal != Refusal::None ? std::string(" (refused: ") + name(burst->state.refusal) + ")"
                      : burst->wlast_bad                      ? std::string(" (WLAST mismatch)")
                      : burst->failed                         ? std::string(" (read-modify-write read failed)")
                      : write_error ? format(" (DRAM write error back at cycle %llu, B offered at cycle %llu)",
                                             burst->error_back, offer_cycle)
                      : burst->write_fault ? format(" (B offered at cycle %llu, no DRAM write error back yet)", offer_cycle)
                                           : std::string();
    return where + ": seen " + resp_name(resp) + ", expected " + resp_name(want) + why;
  }
  return "";
}

size_t Model::reads_pending() const {
  size_t count = 0;
  for (auto& [id, queue] : reads_) count += queue.size();
  return count;
}

size_t Model::writes_pending() const {
  size_t count = 0;
  for (auto& [id, queue] : b_queue_) count += queue.size();
  return count;
}

std::string Model::pending_summary() const {
  std::ostringstream text;
  for (auto& [id, queue] : reads_)
    if (!queue.empty())
      text << "ID 0x" << std::hex << id << ": " << std::dec << queue.size() << " R beats pending (line 0x" << std::hex
           << queue.front().line_addr << ")" << std::dec << "; ";
  for (auto& [id, queue] : b_queue_)
    if (!queue.empty())
      text << "ID 0x" << std::hex << id << ": " << std::dec << queue.size() << " B pending (addr 0x" << std::hex
           << queue.front()->req.addr << ", " << std::dec << queue.front()->beats << " W beats in); ";
  if (!early_beats_.empty()) text << early_beats_.size() << " W beats without AW; ";
  return text.str();
}

}  // namespace sme_ref
