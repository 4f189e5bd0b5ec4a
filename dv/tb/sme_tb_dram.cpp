// Memory controller and DRAM behind the master port
#include <algorithm>

#include "Vsme_top.h"
#include "sme_tb.h"
#include "sme_tb_port.h"

namespace sme_tb {

void drive_line(const Line& line, VlWide<16>& wide);

// Image

Line DramModel::peek(uint64_t addr) const {
  auto it = image_.find(line_of(addr));
  if (it == image_.end()) return Line{};
  return it->second;
}

void DramModel::poke(uint64_t addr, const Line& line, uint64_t strb) {
  Line& stored = image_[line_of(addr)];
  for (int k = 0; k < 64; ++k)
    if (strb >> k & 1) stored[k] = line[k];
}

bool DramModel::written(uint64_t addr) const { return image_.count(line_of(addr)) != 0; }

bool DramModel::poisoned(uint64_t addr) const { return poison_.count(line_of(addr)) != 0; }

void DramModel::set_poisoned(uint64_t addr, bool poison) {
  if (poison)
    poison_.insert(line_of(addr));
  else
    poison_.erase(line_of(addr));
}

void DramModel::clear() {
  image_.clear();
  poison_.clear();
}

// Faults

void DramModel::flip_bit(uint64_t addr, int bit) {
  Line& stored = image_[line_of(addr)];
  stored[(bit / 8) & 63] ^= uint8_t(1u << (bit % 8));
}

void DramModel::flip_bits(uint64_t addr, const Line& mask) {
  Line& stored = image_[line_of(addr)];
  for (int k = 0; k < 64; ++k) stored[k] ^= mask[k];
}

void DramModel::splice(uint64_t from, uint64_t to) { image_[line_of(to)] = peek(from); }

void DramModel::set_read_fault(uint64_t addr, ReadFault fault) {
  if (fault == READ_OK)
    read_faults_.erase(line_of(addr));
  else
    read_faults_[line_of(addr)] = fault;
}

void DramModel::set_write_fault(uint64_t addr, bool fault) {
  if (fault)
    write_faults_.insert(line_of(addr));
  else
    write_faults_.erase(line_of(addr));
}

void DramModel::poison_next_read(uint64_t addr, int count) {
  poison_armed_[line_of(addr)] += count;
}

void DramModel::error_next_read(uint64_t addr, int count) {
  rderr_armed_[line_of(addr)] += count;
}

void DramModel::error_next_write(uint64_t addr, int count) {
  wrerr_armed_[line_of(addr)] += count;
}

void DramModel::delay_next_read(uint64_t addr, uint64_t cycles) {
  delay_armed_[line_of(addr)] = cycles;
}

bool DramModel::set_read_due(uint64_t addr, uint64_t cycle) {
  for (PendingRead& read : reads_)
    if (read.addr == line_of(addr)) {
      read.due = cycle;
      return true;
    }
  return false;
}

int DramModel::take(std::map<uint64_t, int>& armed, uint64_t addr) {
  auto it = armed.find(line_of(addr));
  if (it == armed.end()) return 0;
  if (--it->second == 0) armed.erase(it);
  return 1;
}

int DramModel::writes_outstanding() const {
  int n = int(bs_.size()) + (b_busy_ ? 1 : 0);
  return n + int(aw_.size());
}

bool DramModel::idle() const {
  return reads_.empty() && !r_busy_ && aw_.empty() && w_.empty() && bs_.empty() && !b_busy_;
}

void DramModel::drop_all() {
  reads_.clear();
  aw_.clear();
  w_.clear();
  bs_.clear();
  writes_to_line_.clear();
  r_busy_ = false;
  b_busy_ = false;
  ar_ready_ = aw_ready_ = w_ready_ = false;
}

// Cycle behaviour

void DramModel::commit_write() {
  WriteAddr aw = aw_.front();
  aw_.pop_front();
  WriteBeat beat = w_.front();
  w_.pop_front();

  uint8_t resp = RESP_OKAY;
  if (take(wrerr_armed_, aw.addr) || write_faults_.count(aw.addr) ||
      tb_->chance(config.write_error_rate)) {
    resp = RESP_SLVERR;
    ++stats_.write_errors;
  }
  if (resp == RESP_OKAY || !config.error_drops_write) {
    last_write_[aw.addr] = tb_->cycle();
    poke(aw.addr, beat.data, beat.strb);
    if (config.keep_poison) set_poisoned(aw.addr, beat.poison);
  }
  ++stats_.writes;
  if (on_write) on_write(aw.addr, aw.id, beat.data, beat.strb, beat.poison, resp);

  uint64_t start = std::max(aw.cycle, beat.cycle);
  uint64_t due = start + tb_->rand(config.write_lat_min, config.write_lat_max);
  bs_.push_back({++seq_, aw.id, aw.addr, due, resp});
}

void DramModel::edge(const Snapshot& snap) {
  const AxiPort& m = snap.m;

  if (m.ar.fire() && ar_ready_) {
    uint64_t addr = line_of(m.ar.addr);
    if (writes_to_line_.count(addr))
      tb_->fail_str(strf("DRAM read of line 0x%010llx (ID 0x%03x) while a write to it is "
                     "outstanding",
                     (unsigned long long)addr, m.ar.id));
    last_read_[addr] = snap.cycle;
    PendingRead read;
    read.seq = ++seq_;
    read.id = m.ar.id;
    read.addr = addr;
    read.due = snap.cycle + tb_->rand(config.read_lat_min, config.read_lat_max);
    auto delay = delay_armed_.find(addr);
    if (delay != delay_armed_.end()) {
      read.due += delay->second;
      delay_armed_.erase(delay);
    }
    read.data = peek(addr);
    read.resp = RESP_OKAY;
    read.poison = config.keep_poison && poisoned(addr);
    auto fault = read_faults_.find(addr);
    ReadFault standing = fault == read_faults_.end() ? READ_OK : fault->second;
    if (take(poison_armed_, addr) || standing == READ_POISON ||
        tb_->chance(config.read_poison_rate))
      read.poison = true;
    // An error response carries junk, so a leak of it shows in the check
    if (take(rderr_armed_, addr) || standing == READ_ERROR ||
        tb_->chance(config.read_error_rate)) {
      read.resp = RESP_SLVERR;
      read.data = tb_->random_line();
    }
    if (read.poison) ++stats_.read_poisons;
    if (read.resp != RESP_OKAY) ++stats_.read_errors;
    ++stats_.reads;
    reads_.push_back(read);

    int out = reads_outstanding();
    int data_out = 0;
    for (auto& r : reads_)
      if ((r.id >> 7) == 0) ++data_out;
    if (r_busy_ && (r_cur_.id >> 7) == 0) ++data_out;
    stats_.max_reads_out = std::max(stats_.max_reads_out, out);
    stats_.max_data_reads_out = std::max(stats_.max_data_reads_out, data_out);
  }

  if (m.aw.fire() && aw_ready_) {
    uint64_t addr = line_of(m.aw.addr);
    if (writes_to_line_.count(addr))
      tb_->fail_str(strf("DRAM write of line 0x%010llx (ID 0x%03x) while an earlier write to it "
                     "has no B yet",
                     (unsigned long long)addr, m.aw.id));
    ++writes_to_line_[addr];
    aw_.push_back({m.aw.id, addr, snap.cycle});
  }

  if (m.w.fire() && w_ready_) w_.push_back({m.w.data, m.w.strb, m.w.user, m.w.last, snap.cycle});

  while (!aw_.empty() && !w_.empty()) commit_write();

  if (m.r.fire() && r_busy_) {
    r_busy_ = false;
    if (on_read) on_read(r_cur_.addr, r_cur_.id, r_cur_.resp, r_cur_.poison);
  }

  if (m.b.fire() && b_busy_) {
    b_busy_ = false;
    if (on_b) on_b(b_cur_.addr, b_cur_.id, b_cur_.resp, snap.cycle);
    auto it = writes_to_line_.find(b_cur_.addr);
    if (it != writes_to_line_.end() && --it->second == 0) writes_to_line_.erase(it);
  }

  if (m.r.fire() || m.w.fire()) ++stats_.busy_cycles;
  ++stats_.cycles;
  stats_.read_occupancy += uint64_t(reads_outstanding());
}

void DramModel::drive(Vsme_top& t) {
  uint64_t next = tb_->cycle() + 1;

  // Due reads, each the oldest of its ID
  std::vector<size_t> candidates;
  if (!r_busy_) {
    std::set<uint16_t> seen;
    for (size_t i = 0; i < reads_.size(); ++i) {
      const PendingRead& read = reads_[i];
      if (seen.count(read.id)) continue;
      seen.insert(read.id);
      if (read.due <= next) candidates.push_back(i);
    }
  }

  // One data transfer per clock, alternating when both want it
  bool write_wanted = t.m_axi_wvalid && w_.size() < 16;
  bool grant_read = false;
  if (!candidates.empty()) grant_read = !write_wanted || !last_grant_read_;
  if (grant_read) {
    size_t pick = candidates.front();
    if (config.reorder && candidates.size() > 1)
      pick = candidates[tb_->rand(0, candidates.size() - 1)];
    r_cur_ = reads_[pick];
    reads_.erase(reads_.begin() + pick);
    r_busy_ = true;
    last_grant_read_ = true;
  } else if (write_wanted && !r_busy_) {
    last_grant_read_ = false;
  }
  w_ready_ = !r_busy_ && w_.size() < 16 && int(bs_.size()) < config.max_writes &&
             !tb_->chance(config.w_stall);

  t.m_axi_rvalid = r_busy_;
  if (r_busy_) {
    t.m_axi_rid = r_cur_.id;
    drive_line(r_cur_.data, t.m_axi_rdata);
    t.m_axi_rresp = r_cur_.resp;
    t.m_axi_rlast = 1;
    t.m_axi_ruser = r_cur_.poison;
  }
  t.m_axi_wready = w_ready_;

  // Address channels
  ar_ready_ = reads_outstanding() < config.max_reads && !tb_->chance(config.ar_stall);
  aw_ready_ = aw_.size() < 64 && !tb_->chance(config.aw_stall);
  t.m_axi_arready = ar_ready_;
  t.m_axi_awready = aw_ready_;

  // Write responses
  if (!b_busy_) {
    std::vector<size_t> due;
    std::set<uint16_t> seen;
    for (size_t i = 0; i < bs_.size(); ++i) {
      if (seen.count(bs_[i].id)) continue;
      seen.insert(bs_[i].id);
      if (bs_[i].due <= next) due.push_back(i);
    }
    if (!due.empty()) {
      size_t pick = due.front();
      if (config.reorder && due.size() > 1) pick = due[tb_->rand(0, due.size() - 1)];
      b_cur_ = bs_[pick];
      bs_.erase(bs_.begin() + pick);
      b_busy_ = true;
    }
  }
  t.m_axi_bvalid = b_busy_;
  if (b_busy_) {
    t.m_axi_bid = b_cur_.id;
    t.m_axi_bresp = b_cur_.resp;
  }
}

// Metadata layout

int MetaLayout::node_levels() const {
  int levels = 0;
  for (uint64_t nodes = pages(); nodes > 64; nodes >>= 3) ++levels;
  return levels;
}

uint64_t MetaLayout::level_nodes(int level) const { return pages() >> (3 * level); }

uint64_t MetaLayout::level_base(int level) const {
  uint64_t base = meta_base + prot_size / 8;
  for (int k = 0; k < level; ++k) base += level_nodes(k) * kLineBytes;
  return base;
}

uint64_t MetaLayout::mac_line(uint64_t addr) const { return meta_base + line_index(addr) / 8 * kLineBytes; }

uint64_t MetaLayout::counter_line(uint64_t addr) const { return level_base(0) + page_of(addr) * kLineBytes; }

uint64_t MetaLayout::node_index(uint64_t addr, int level) const { return page_of(addr) >> (3 * level); }

uint64_t MetaLayout::node_line(uint64_t addr, int level) const {
  return level_base(level) + node_index(addr, level) * kLineBytes;
}

int MetaLayout::node_slot(uint64_t addr, int level) const { return int(node_index(addr, level - 1) % 8); }

// Bus attacker

const char* attack_name(Attack kind) {
  static const char* names[] = {"data flip", "MAC flip", "counter flip", "node flip", "splice", "replay"};
  return names[int(kind)];
}

uint64_t DramModel::last_read(uint64_t addr) const {
  auto it = last_read_.find(line_of(addr));
  return it == last_read_.end() ? 0 : it->second;
}

uint64_t DramModel::last_write(uint64_t addr) const {
  auto it = last_write_.find(line_of(addr));
  return it == last_write_.end() ? 0 : it->second;
}

Injection& DramModel::record(Attack kind, uint64_t addr, uint64_t victim, uint64_t seed) {
  Injection injection;
  injection.seed = seed;
  injection.kind = kind;
  injection.addr = line_of(addr);
  injection.victim = line_of(victim);
  injection.cycle = tb_->cycle();
  injections_.push_back(injection);
  return injections_.back();
}

void DramModel::save_before(Injection& injection, uint64_t addr) {
  for (auto& saved : injection.before)
    if (saved.first == line_of(addr)) return;
  injection.before.push_back({line_of(addr), peek(addr)});
}

Injection& DramModel::flip_stored(Attack kind, uint64_t addr, uint64_t victim, int bit, uint64_t seed) {
  Injection& injection = record(kind, addr, victim, seed);
  injection.bit = bit;
  save_before(injection, addr);
  flip_bit(addr, bit);
  return injection;
}

const Injection& DramModel::flip_data(uint64_t victim, int bit, uint64_t seed) {
  return flip_stored(Attack::DataFlip, victim, victim, bit & 511, seed);
}

const Injection& DramModel::flip_mac(uint64_t victim, int slot_bit, uint64_t seed) {
  int bit = layout_.mac_slot(victim) * 64 + (slot_bit & 63);
  return flip_stored(Attack::MacFlip, layout_.mac_line(victim), victim, bit, seed);
}

const Injection& DramModel::flip_counter(uint64_t victim, int bit, uint64_t seed) {
  return flip_stored(Attack::CounterFlip, layout_.counter_line(victim), victim, bit & 511, seed);
}

const Injection& DramModel::flip_node(uint64_t victim, int level, int bit, uint64_t seed) {
  Injection& injection = flip_stored(Attack::NodeFlip, layout_.node_line(victim, level), victim, bit & 511, seed);
  injection.level = level;
  return injection;
}

// The donor's ciphertext over the victim's line and the donor's slot over the victim's slot
const Injection& DramModel::splice_line(uint64_t victim, uint64_t donor, uint64_t seed) {
  uint64_t victim_mac = layout_.mac_line(victim);
  uint64_t donor_mac = layout_.mac_line(donor);
  Injection& injection = record(Attack::Splice, victim, victim, seed);
  injection.donor = line_of(donor);
  save_before(injection, victim);
  save_before(injection, victim_mac);
  splice(donor, victim);
  Line source = peek(donor_mac);
  Line target = peek(victim_mac);
  int from = layout_.mac_slot(donor) * 8;
  int to = layout_.mac_slot(victim) * 8;
  for (int k = 0; k < 8; ++k) target[to + k] = source[from + k];
  poke(victim_mac, target);
  return injection;
}

Capture DramModel::capture(uint64_t victim) const {
  Capture old;
  old.victim = line_of(victim);
  old.cycle = tb_->cycle();
  for (uint64_t addr : {line_of(victim), layout_.mac_line(victim), layout_.counter_line(victim)})
    old.lines.push_back({addr, peek(addr)});
  return old;
}

const Injection& DramModel::replay(const Capture& old, uint64_t seed) {
  Injection& injection = record(Attack::Replay, old.victim, old.victim, seed);
  injection.captured = old.cycle;
  for (auto& [addr, line] : old.lines) {
    save_before(injection, addr);
    poke(addr, line);
  }
  return injection;
}

void DramModel::repair(const Injection& injection) {
  for (auto& [addr, line] : injection.before) poke(addr, line);
}

}  // namespace sme_tb
