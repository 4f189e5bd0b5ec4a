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
    PendingRead read;
    read.seq = ++seq_;
    read.id = m.ar.id;
    read.addr = addr;
    read.due = snap.cycle + tb_->rand(config.read_lat_min, config.read_lat_max);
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

}  // namespace sme_tb
