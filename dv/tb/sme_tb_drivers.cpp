// Cache-side AXI master, APB requester and key port driver
#include "Vsme_top.h"
#include "sme_tb.h"
#include "sme_tb_cov.h"
#include "sme_tb_port.h"

namespace sme_tb {

void drive_line(const Line& line, VlWide<16>& wide);
void drive_key(const std::array<uint8_t, 32>& key, VlWide<8>& wide);

// Burst shape

bool Burst::wlast_at(int beat) const {
  if (wlast.empty()) return beat == int(len);
  return beat < int(wlast.size()) && wlast[beat];
}

std::vector<uint64_t> Burst::line_addrs() const {
  std::vector<uint64_t> lines;
  uint64_t start = line_of(addr);
  int beats = beat_count();
  if (burst == BURST_WRAP) {
    uint64_t window = uint64_t(beats) * kLineBytes;
    uint64_t base = start & ~(window - 1);
    for (int k = 0; k < beats; ++k)
      lines.push_back(base + ((start - base + uint64_t(k) * kLineBytes) % window));
  } else {
    for (int k = 0; k < beats; ++k)
      lines.push_back((start + uint64_t(k) * kLineBytes) & kAddrMask);
  }
  return lines;
}

// Cache driver

BurstPtr CacheDriver::read(uint16_t id, uint64_t addr, uint8_t len, uint8_t keyid,
                           uint8_t burst) {
  auto b = std::make_shared<Burst>();
  b->write = false;
  b->id = id;
  b->addr = addr;
  b->len = len;
  b->keyid = keyid;
  b->burst = burst;
  return push(b);
}

BurstPtr CacheDriver::write(uint16_t id, uint64_t addr, uint8_t len, uint8_t keyid,
                            const std::vector<Line>& data, const std::vector<uint64_t>& strb,
                            uint8_t burst) {
  auto b = std::make_shared<Burst>();
  b->write = true;
  b->id = id;
  b->addr = addr;
  b->len = len;
  b->keyid = keyid;
  b->burst = burst;
  b->data = data;
  b->strb = strb;
  return push(b);
}

BurstPtr CacheDriver::push(BurstPtr b) {
  b->serial = ++serial_;
  if (b->write) {
    size_t beats = b->beat_count();
    b->data.resize(beats);
    if (b->strb.empty()) b->strb.assign(beats, kAllStrobes);
    b->strb.resize(beats, kAllStrobes);
    b->poison.resize(beats, 0);
    aw_queue_.push_back(b);
    w_queue_.push_back(b);
  } else {
    ar_queue_.push_back(b);
  }
  return b;
}

size_t CacheDriver::pending_reads() const {
  size_t n = ar_queue_.size();
  for (auto& kv : reads_out_) n += kv.second.size();
  return n;
}

size_t CacheDriver::pending_writes() const {
  // A burst waits in the AW queue until accepted and is outstanding from then until its B. Its
  // W beats can still be queued after both, if the B came early.
  size_t n = aw_queue_.size();
  for (auto& kv : writes_out_) n += kv.second.size();
  for (auto& b : w_queue_)
    if (b->done) ++n;
  return n;
}

size_t CacheDriver::pending() const { return pending_reads() + pending_writes(); }

void CacheDriver::drop_all() {
  ar_queue_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  w_beat_ = 0;
  reads_out_.clear();
  writes_out_.clear();
  ar_valid_ = aw_valid_ = w_valid_ = false;
  b_offered_ = false;
}

// Moves the head of an address queue to the bursts outstanding on its ID
static BurstPtr accept_address(std::deque<BurstPtr>& queue,
                               std::map<uint16_t, std::deque<BurstPtr>>& outstanding,
                               uint64_t cycle) {
  BurstPtr b = queue.front();
  queue.pop_front();
  b->accepted = true;
  b->addr_cycle = cycle;
  outstanding[b->id].push_back(b);
  return b;
}

void CacheDriver::edge(const Snapshot& snap) {
  const AxiPort& s = snap.s;

  // Responses first, so a model sees them before this cycle's requests
  if (s.r.fire()) {
    auto it = reads_out_.find(s.r.id);
    if (it != reads_out_.end() && !it->second.empty()) {
      BurstPtr b = it->second.front();
      ReadBeat beat;
      beat.data = s.r.data;
      beat.resp = s.r.resp;
      beat.last = s.r.last;
      beat.poison = s.r.user;
      beat.cycle = snap.cycle;
      b->beats.push_back(beat);
      int index = int(b->beats.size()) - 1;
      bool finished = int(b->beats.size()) == b->beat_count();
      if (finished) {
        it->second.pop_front();
        if (it->second.empty()) reads_out_.erase(it);
        b->done = true;
        ++completed_;
      }
      if (FunctionalCoverage* coverage = functional_coverage()) coverage->read_beat(*b, index);
      if (on_r) on_r(*b, index);
      if (finished && on_done) on_done(*b);
    }
  }

  if (s.b.valid && !b_offered_) {
    b_offered_ = true;
    b_offer_cycle_ = snap.cycle;
    b_prior_stall_ = b_stall_cycle_;
  }
  if (s.b.valid && !s.b.ready) b_stall_cycle_ = snap.cycle;
  if (s.b.fire()) {
    b_offered_ = false;
    auto it = writes_out_.find(s.b.id);
    if (it != writes_out_.end() && !it->second.empty()) {
      BurstPtr b = it->second.front();
      it->second.pop_front();
      if (it->second.empty()) writes_out_.erase(it);
      b->bresp = s.b.resp;
      b->b_cycle = snap.cycle;
      b->b_offer_cycle = b_offer_cycle_;
      b->b_prior_stall = b_prior_stall_;
      b->done = true;
      ++completed_;
      if (FunctionalCoverage* coverage = functional_coverage()) coverage->write_done(*b);
      if (on_b) on_b(*b);
      if (on_done) on_done(*b);
    }
  }

  if (s.ar.fire() && ar_valid_) {
    ar_valid_ = false;
    BurstPtr b = accept_address(ar_queue_, reads_out_, snap.cycle);
    if (FunctionalCoverage* coverage = functional_coverage()) coverage->accept(*b);
    if (on_ar) on_ar(*b);
  }

  if (s.aw.fire() && aw_valid_) {
    aw_valid_ = false;
    BurstPtr b = accept_address(aw_queue_, writes_out_, snap.cycle);
    if (FunctionalCoverage* coverage = functional_coverage()) coverage->accept(*b);
    if (on_aw) on_aw(*b);
  }

  if (s.w.fire() && w_valid_) {
    BurstPtr b = w_queue_.front();
    int beat = w_beat_;
    b->w_cycles.push_back(snap.cycle);
    ++w_beat_;
    if (w_beat_ == b->beat_count()) {
      w_queue_.pop_front();
      w_beat_ = 0;
    }
    w_valid_ = false;
    if (on_w) on_w(*b, beat);
  }
}

void CacheDriver::drive(Vsme_top& t) {
  // Read address
  if (!ar_valid_ && !ar_queue_.empty() && !tb_->chance(ar_gap)) ar_valid_ = true;
  t.s_axi_arvalid = ar_valid_;
  if (ar_valid_) {
    const Burst& b = *ar_queue_.front();
    t.s_axi_arid = b.id;
    t.s_axi_araddr = b.addr & kAddrMask;
    t.s_axi_arlen = b.len;
    t.s_axi_arsize = b.size;
    t.s_axi_arburst = b.burst;
    t.s_axi_arlock = b.lock;
    t.s_axi_aruser = b.keyid;
  }

  // Write address
  if (!aw_valid_ && !aw_queue_.empty() && !tb_->chance(aw_gap)) aw_valid_ = true;
  t.s_axi_awvalid = aw_valid_;
  if (aw_valid_) {
    const Burst& b = *aw_queue_.front();
    t.s_axi_awid = b.id;
    t.s_axi_awaddr = b.addr & kAddrMask;
    t.s_axi_awlen = b.len;
    t.s_axi_awsize = b.size;
    t.s_axi_awburst = b.burst;
    t.s_axi_awlock = b.lock;
    t.s_axi_awuser = b.keyid;
  }

  // Write data, after its AW unless early W is allowed
  if (!w_valid_ && !w_queue_.empty() && !tb_->chance(w_gap)) {
    const Burst& b = *w_queue_.front();
    if (b.accepted || w_early) w_valid_ = true;
  }
  t.s_axi_wvalid = w_valid_;
  if (w_valid_) {
    const Burst& b = *w_queue_.front();
    drive_line(b.data[w_beat_], t.s_axi_wdata);
    t.s_axi_wstrb = b.strb[w_beat_];
    t.s_axi_wlast = b.wlast_at(w_beat_);
    t.s_axi_wuser = b.poison[w_beat_];
  }

  t.s_axi_rready = !tb_->chance(r_stall);
  t.s_axi_bready = !tb_->chance(b_stall);
}

// APB requester

void ApbDriver::drop_all() {
  queue_.clear();
  active_ = false;
  enable_ = false;
}

void ApbDriver::edge(const Snapshot& snap) {
  if (!active_) return;
  if (!enable_) {
    enable_ = true;
    return;
  }
  if (snap.apb_fire()) {
    ApbResult result{snap.prdata, snap.pslverr, snap.cycle};
    Access done = cur_;
    active_ = false;
    enable_ = false;
    if (done.done) done.done(result);
  }
}

void ApbDriver::drive(Vsme_top& t) {
  if (!active_ && !queue_.empty()) {
    cur_ = queue_.front();
    queue_.pop_front();
    active_ = true;
    enable_ = false;
  }
  t.apb_psel = active_;
  t.apb_penable = active_ && enable_;
  t.apb_pprot = 0;
  if (active_) {
    t.apb_paddr = cur_.addr;
    t.apb_pwrite = cur_.write;
    t.apb_pwdata = cur_.write ? cur_.data : 0;
    t.apb_pstrb = cur_.write ? cur_.strb : 0;
  }
}

// Key port

KeyCommandPtr KeyPort::issue(uint8_t cmd, uint8_t keyid, uint8_t mode,
                             const std::array<uint8_t, 32>& key) {
  auto command = std::make_shared<KeyCommand>();
  command->cmd = cmd;
  command->keyid = keyid;
  command->mode = mode;
  command->key = key;
  queue_.push_back(command);
  return command;
}

void KeyPort::drop_all() {
  queue_.clear();
  waiting_.clear();
  valid_ = false;
}

void KeyPort::edge(const Snapshot& snap) {
  // A response in the cycle of the acceptance belongs to an older command
  if (snap.kp_rsp_valid && !waiting_.empty()) {
    KeyCommandPtr command = waiting_.front();
    waiting_.pop_front();
    command->status = snap.kp_rsp_status;
    command->rsp_cycle = snap.cycle;
    command->done = true;
    if (on_rsp) on_rsp(*command);
  }
  if (snap.kp_fire() && valid_) {
    KeyCommandPtr command = queue_.front();
    queue_.pop_front();
    command->accepted = true;
    command->accept_cycle = snap.cycle;
    waiting_.push_back(command);
    valid_ = false;
    if (on_accept) on_accept(*command);
  }
}

void KeyPort::drive(Vsme_top& t) {
  if (!valid_ && !queue_.empty()) valid_ = true;
  t.kp_valid = valid_;
  if (valid_) {
    const KeyCommand& command = *queue_.front();
    t.kp_cmd = command.cmd;
    t.kp_keyid = command.keyid;
    t.kp_mode = command.mode;
    drive_key(command.key, t.kp_key);
  }
}

}  // namespace sme_tb
