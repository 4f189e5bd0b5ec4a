// AXI, APB and key port rules, checked every cycle
#include "sme_tb_monitor.h"

namespace sme_tb {

AxiMonitor::AxiMonitor(Tb* tb, const char* name, bool engine_is_master)
    : tb_(tb), name_(name), engine_is_master_(engine_is_master) {}

void AxiMonitor::error(const std::string& msg) {
  tb_->protocol_error(strf("%s port: %s", name_.c_str(), msg.c_str()));
}

void AxiMonitor::reset() {
  have_prev_ = false;
  reads_.clear();
  reads_per_class_.clear();
  reads_total_ = 0;
  meta_reads_ = false;
  data_grace_ = 0;
  w_order_.clear();
  w_ahead_ = 0;
  writes_.clear();
}

void AxiMonitor::set_meta_reads(bool on) {
  if (on && !meta_reads_) data_grace_ = 2;
  meta_reads_ = on;
}

void AxiMonitor::check_stable(const AxiPort& p) {
  if (!have_prev_) return;
  auto stable = [this](const auto& now, const auto& before, const char* channel) {
    if (!before.valid || before.ready) return;
    if (!now.valid) error(strf("%sVALID dropped before %sREADY", channel, channel));
    if (!now.same_payload(before))
      error(strf("%s payload changed while waiting for %sREADY", channel, channel));
  };
  stable(p.ar, prev_.ar, "AR");
  stable(p.aw, prev_.aw, "AW");
  stable(p.w, prev_.w, "W");
  stable(p.r, prev_.r, "R");
  stable(p.b, prev_.b, "B");
}

void AxiMonitor::check_master_shape(const AxiPort& p) {
  for (const AxiAddr* a : {&p.ar, &p.aw}) {
    if (!a->valid) continue;
    const char* ch = a == &p.ar ? "AR" : "AW";
    if (a->len != 0) error(strf("%s with AxLEN %u, not 0", ch, a->len));
    if (a->size != 6) error(strf("%s with AxSIZE %u, not 6", ch, a->size));
    if (a->burst != BURST_INCR) error(strf("%s with AxBURST %u, not INCR", ch, a->burst));
    if (a->addr & 63)
      error(strf("%s address 0x%010llx not line aligned", ch, (unsigned long long)a->addr));
  }
  if (p.w.valid && !p.w.last) error("W beat without WLAST");
}

void AxiMonitor::check(const AxiPort& p, bool in_reset, bool running) {
  if (in_reset) {
    bool valid = engine_is_master_ ? (p.ar.valid || p.aw.valid || p.w.valid)
                                   : (p.r.valid || p.b.valid);
    bool ready = engine_is_master_ ? (p.r.ready || p.b.ready)
                                   : (p.ar.ready || p.aw.ready || p.w.ready);
    if (valid) error("engine drives a valid during reset");
    if (ready) error("engine drives a ready during reset");
    have_prev_ = false;
    return;
  }
  if (!running) {
    bool valid = engine_is_master_ ? (p.ar.valid || p.aw.valid || p.w.valid)
                                   : (p.r.valid || p.b.valid);
    if (valid) error("engine drives a valid before it runs");
  }

  check_stable(p);
  if (engine_is_master_) {
    check_master_shape(p);
    if (running && (!p.r.ready || !p.b.ready)) error("RREADY or BREADY low while running");
  }

  // Requests
  if (p.ar.fire()) {
    reads_[p.ar.id].push_back(int(p.ar.len) + 1);
    ++reads_total_;
    ++reads_per_class_[p.ar.id >> 7];
    if (engine_is_master_) {
      if (reads_total_ > 96) error(strf("%d reads outstanding, above 96", reads_total_));
      // Up to two data reads granted before metadata reads became possible wait in the
      // master port's AR queue and may still go out above the data share
      if (meta_reads_ && (p.ar.id >> 7) == 0 && reads_per_class_[0] > 88) {
        if (data_grace_ > 0)
          --data_grace_;
        else
          error(strf("%d data reads outstanding while metadata reads can happen, above 88",
                     reads_per_class_[0]));
      }
    }
  }
  if (p.aw.fire()) {
    auto track = std::make_shared<WriteTrack>(WriteTrack{p.aw.id, int(p.aw.len) + 1, 0});
    int take = std::min(w_ahead_, track->beats);
    track->w_seen = take;
    w_ahead_ -= take;
    if (track->w_seen < track->beats) w_order_.push_back(track);
    writes_[p.aw.id].push_back(track);
  }
  if (p.w.fire()) {
    if (w_order_.empty()) {
      ++w_ahead_;
    } else {
      auto& track = w_order_.front();
      ++track->w_seen;
      if (track->w_seen == track->beats) w_order_.pop_front();
    }
  }

  // Responses
  if (p.r.fire()) {
    auto it = reads_.find(p.r.id);
    if (it == reads_.end() || it->second.empty())
      error(strf("R with ID 0x%x and no read outstanding", p.r.id));
    int& left = it->second.front();
    --left;
    if (p.r.last != (left == 0))
      error(strf("RLAST %d on ID 0x%x with %d beats left", p.r.last, p.r.id, left));
    if (left == 0) {
      it->second.pop_front();
      if (it->second.empty()) reads_.erase(it);
      --reads_total_;
      --reads_per_class_[p.r.id >> 7];
    }
  }
  if (p.b.fire()) {
    auto it = writes_.find(p.b.id);
    if (it == writes_.end() || it->second.empty())
      error(strf("B with ID 0x%x and no write outstanding", p.b.id));
    auto track = it->second.front();
    if (track->w_seen < track->beats)
      error(strf("B with ID 0x%x before the last W beat of its burst", p.b.id));
    it->second.pop_front();
    if (it->second.empty()) writes_.erase(it);
  }

  prev_ = p;
  have_prev_ = true;
}

// Monitors of every port

Tb::Monitors::Monitors(Tb* tb_in)
    : tb(tb_in), slave(tb_in, "slave", false), master(tb_in, "master", true) {}

void Tb::Monitors::reset() {
  slave.reset();
  master.reset();
  have_prev = false;
  key_commands = 0;
  gcm_keys.clear();
}

void Tb::Monitors::check(const Snapshot& snap, bool in_reset, bool entering_reset,
                         bool running) {
  auto error = [&](const std::string& msg) { tb->protocol_error(msg); };

  if (entering_reset) {
    slave.reset();
    master.reset();
    gcm_keys.clear();
    have_prev = false;
    return;
  }

  slave.check(snap.s, in_reset, running);
  master.check(snap.m, in_reset, running);

  if (in_reset) {
    if (snap.pready && snap.psel) error("PREADY high during reset");
    if (snap.kp_ready) error("kp_ready high during reset");
    if (snap.kp_rsp_valid) error("kp_rsp_valid during reset");
    have_prev = false;
    return;
  }

  // APB requester rules
  if (have_prev && prev.psel && prev.penable && !prev.pready) {
    if (!snap.psel || !snap.penable || snap.paddr != prev.paddr || snap.pwrite != prev.pwrite ||
        snap.pwdata != prev.pwdata || snap.pstrb != prev.pstrb)
      error("APB access changed before PREADY");
  }

  // Key port
  if (have_prev && prev.kp_valid && !prev.kp_ready) {
    if (!snap.kp_valid || snap.kp_cmd != prev.kp_cmd || snap.kp_keyid != prev.kp_keyid ||
        snap.kp_mode != prev.kp_mode || snap.kp_key != prev.kp_key)
      error("key command changed before kp_ready");
  }
  if (snap.kp_rsp_valid) {
    if (key_commands == 0) error("kp_rsp_valid without an accepted command");
    --key_commands;
    if (snap.kp_rsp_status == KSTAT_OK && cmd == KCMD_COMMIT) {
      if (cmd_mode == MODE_GCM)
        gcm_keys.insert(cmd_keyid);
      else
        gcm_keys.erase(cmd_keyid);
    } else if (snap.kp_rsp_status == KSTAT_OK && cmd == KCMD_ZEROIZE) {
      gcm_keys.erase(cmd_keyid);
    }
    master.set_meta_reads(!gcm_keys.empty());
  } else if (key_commands > 0 && snap.kp_ready) {
    error("kp_ready high while a command executes");
  }
  if (snap.kp_fire()) {
    ++key_commands;
    cmd = snap.kp_cmd;
    cmd_keyid = snap.kp_keyid;
    cmd_mode = snap.kp_mode;
  }
  if (key_commands > 1) error("second key command accepted before the first responded");

  prev = snap;
  have_prev = true;
}

}  // namespace sme_tb
