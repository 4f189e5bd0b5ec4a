// Functional coverage counters and the coverage data files of a run
#include "sme_tb_cov.h"

#include <algorithm>
#include <cstdio>
#include <memory>

#include "sme_tb_port.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace sme_tb {

namespace {

const char* const kModeNames[] = {"off", "bypass", "xts", "gcm"};
const char* const kRefusalNames[] = {"none", "keyid", "shape", "area", "lockdown"};
const char* const kLogNames[] = {"none",       "protocol",    "data_tag",   "ctr_tag",
                                 "node_tag",   "data_poison", "meta_poison", "dram_rderr",
                                 "dram_wrerr", "rekey_tag",   "rekey_key",  "evict_fail"};

const char* direction(const Burst& burst) { return burst.write ? "write" : "read"; }

std::string shape_bin(const Burst& burst) {
  std::string base = std::string("burst.") + direction(burst) + ".";
  if (burst.size != 6) return base + "narrow";
  if (burst.lock) return base + "locked";
  if (burst.burst == BURST_FIXED || burst.burst == BURST_RSVD) return base + "fixed";
  int beats = burst.beat_count();
  if (burst.burst == BURST_WRAP) {
    if (beats != 2 && beats != 4 && beats != 8 && beats != 16) return base + "wrap_bad_len";
    if (burst.addr & (kLineBytes - 1)) return base + "wrap_unaligned";
    return base + "wrap_len" + std::to_string(beats);
  }
  uint64_t first = line_of(burst.addr);
  uint64_t last = first + uint64_t(beats - 1) * kLineBytes;
  if ((first >> 12) != (last >> 12)) return base + "incr_cross_4k";
  if (beats == 1) return base + "incr_len1";
  if (beats <= 4) return base + "incr_len2_4";
  if (beats <= 16) return base + "incr_len5_16";
  return base + "incr_len17_64";
}

std::unique_ptr<FunctionalCoverage> collector;
std::string bins_path;

}  // namespace

FunctionalCoverage* functional_coverage() { return collector.get(); }

FunctionalCoverage::FunctionalCoverage() : modes_(256, MODE_OFF) {
  // Every bin is declared, so that a bin never hit is written with a zero
  for (const char* dir : {"read", "write"}) {
    std::string d = dir;
    for (int mode = MODE_BYPASS; mode <= MODE_GCM; ++mode)
      for (const char* kind : {"full", "partial", "refused"})
        declare(std::string("mode.") + kModeNames[mode] + "." + d + "." + kind);
    declare("mode.off." + d + ".refused");
    for (int reason = 1; reason <= 4; ++reason)
      declare(std::string("refusal.") + kRefusalNames[reason] + "." + d);
    for (const char* shape : {"incr_len1", "incr_len2_4", "incr_len5_16", "incr_len17_64",
                              "incr_unaligned", "incr_cross_4k", "wrap_len2", "wrap_len4",
                              "wrap_len8", "wrap_len16", "wrap_bad_len", "wrap_unaligned",
                              "fixed", "narrow", "locked"})
      declare("burst." + d + "." + shape);
    declare("id." + d + ".reorder");
    declare("id." + d + ".same_id_queued");
  }
  declare("id.read.interleave");
  for (int log_class = 1; log_class <= 11; ++log_class)
    declare(std::string("log.") + kLogNames[log_class]);
  for (int mode = MODE_BYPASS; mode <= MODE_GCM; ++mode)
    declare(std::string("key.update_under_traffic.") + kModeNames[mode]);
  for (const char* kind : {"power_on", "idle", "slave_reads", "slave_writes", "master_reads",
                           "master_writes", "key_command", "apb"})
    declare(std::string("reset.") + kind);
}

void FunctionalCoverage::hit(const std::string& bin) { ++bins_[bin]; }

void FunctionalCoverage::write(const std::string& path) const {
  FILE* file = fopen(path.c_str(), "w");
  if (!file) return;
  for (const auto& [bin, count] : bins_) fprintf(file, "%s %llu\n", bin.c_str(), (unsigned long long)count);
  fclose(file);
}

void FunctionalCoverage::accept(const Burst& burst) {
  BurstClass cls;
  if (classify) cls = classify(burst);
  if (!cls.known) cls.mode = modes_[burst.keyid];
  classes_[burst.serial] = cls;

  std::string shape = shape_bin(burst);
  hit(shape);
  if (burst.burst == BURST_INCR && (burst.addr & (kLineBytes - 1)) && burst.size == 6)
    hit(std::string("burst.") + direction(burst) + ".incr_unaligned");
  if (cls.known && cls.refusal != 0)
    hit(std::string("refusal.") + kRefusalNames[cls.refusal] + "." + direction(burst));

  // Another burst of this ID still out
  std::set<uint64_t>& out = burst.write ? writes_out_ : reads_out_;
  bool same_id = false;
  for (uint64_t serial : out)
    if (ids_.count(serial) && ids_[serial] == burst.id) same_id = true;
  if (same_id) hit(std::string("id.") + direction(burst) + ".same_id_queued");
  out.insert(burst.serial);
  ids_[burst.serial] = burst.id;
  ++keyid_out_[burst.keyid];
}

void FunctionalCoverage::read_beat(const Burst& burst, int beat) {
  bool last = beat + 1 == burst.beat_count();
  for (const auto& [serial, id] : open_reads_)
    if (serial != burst.serial && id != burst.id) {
      hit("id.read.interleave");
      break;
    }
  if (last) {
    open_reads_.erase(burst.serial);
    finish(burst);
  } else {
    open_reads_[burst.serial] = burst.id;
  }
}

void FunctionalCoverage::write_done(const Burst& burst) { finish(burst); }

void FunctionalCoverage::finish(const Burst& burst) {
  std::set<uint64_t>& out = burst.write ? writes_out_ : reads_out_;
  if (!out.empty() && *out.begin() < burst.serial) {
    for (uint64_t serial : out) {
      if (serial >= burst.serial) break;
      if (ids_[serial] != burst.id) {
        hit(std::string("id.") + direction(burst) + ".reorder");
        break;
      }
    }
  }
  out.erase(burst.serial);
  ids_.erase(burst.serial);
  if (keyid_out_[burst.keyid] > 0) --keyid_out_[burst.keyid];

  auto it = classes_.find(burst.serial);
  if (it == classes_.end()) return;
  BurstClass cls = it->second;
  classes_.erase(it);

  // Refused as the model says, or as the beats show when no model runs
  bool refused = cls.known ? cls.refusal != 0 : false;
  if (!cls.known) {
    if (burst.write) {
      refused = false;
    } else {
      refused = !burst.beats.empty();
      for (const ReadBeat& beat : burst.beats)
        if (beat.resp != RESP_SLVERR || beat.poison) refused = false;
    }
  }
  bool partial = (burst.addr & (kLineBytes - 1)) != 0;
  if (burst.write)
    for (uint64_t strobes : burst.strb)
      if (strobes != kAllStrobes) partial = true;
  const char* kind = refused ? "refused" : partial ? "partial" : "full";
  if (cls.mode == MODE_OFF && !refused) return;
  hit(std::string("mode.") + kModeNames[cls.mode & 3] + "." + direction(burst) + "." + kind);
}

void FunctionalCoverage::sample(const Snapshot& snap) {
  // Key commands, and the modes they leave
  if (snap.kp_fire()) {
    key_cmds_.push_back({snap.kp_cmd, snap.kp_keyid, snap.kp_mode});
    bool update = snap.kp_cmd == KCMD_COMMIT || snap.kp_cmd == KCMD_ZEROIZE;
    uint8_t old_mode = modes_[snap.kp_keyid];
    if (update && old_mode != MODE_OFF && keyid_out_[snap.kp_keyid] > 0)
      hit(std::string("key.update_under_traffic.") + kModeNames[old_mode & 3]);
  }
  if (snap.kp_rsp_valid && !key_cmds_.empty()) {
    KeyCmd cmd = key_cmds_.front();
    key_cmds_.erase(key_cmds_.begin());
    if (snap.kp_rsp_status == KSTAT_OK) {
      if (cmd.cmd == KCMD_COMMIT) modes_[cmd.keyid] = cmd.mode & 3;
      if (cmd.cmd == KCMD_ZEROIZE) modes_[cmd.keyid] = MODE_OFF;
    }
  }

  // Error log entries as software reads them
  if (snap.apb_fire() && !snap.pwrite && snap.paddr == REG_LOG_INFO && (snap.prdata >> 31)) {
    unsigned log_class = snap.prdata & 0xF;
    if (log_class >= 1 && log_class <= 11) hit(std::string("log.") + kLogNames[log_class]);
  }
}

void FunctionalCoverage::reset_case(Tb& tb) {
  bool any = false;
  auto note = [&](bool cond, const char* kind) {
    if (!cond) return;
    hit(std::string("reset.") + kind);
    any = true;
  };
  if (tb.cycle() == 0) {
    hit("reset.power_on");
  } else {
    note(tb.cache.pending_reads() > 0, "slave_reads");
    note(tb.cache.pending_writes() > 0, "slave_writes");
    note(tb.dram.reads_outstanding() > 0, "master_reads");
    note(tb.dram.writes_outstanding() > 0, "master_writes");
    note(tb.keys.busy(), "key_command");
    note(tb.apb.busy(), "apb");
    if (!any) hit("reset.idle");
  }

  reads_out_.clear();
  writes_out_.clear();
  open_reads_.clear();
  classes_.clear();
  ids_.clear();
  keyid_out_.clear();
  key_cmds_.clear();
  std::fill(modes_.begin(), modes_.end(), uint8_t(MODE_OFF));
}

// Run files: Verilator's own data (+verilator+coverage+file+) and the bins (+bins=)

void Tb::write_coverage() {
#if VM_COVERAGE
  if (coverage_file_.empty())
    context_->coveragep()->write();
  else
    context_->coveragep()->write(coverage_file_);
#endif
  if (collector && !bins_path.empty()) collector->write(bins_path);
}

void enable_functional_coverage(const std::string& path) {
  bins_path = path;
  collector.reset(new FunctionalCoverage);
}

void set_functional_coverage_file(const std::string& path) { bins_path = path; }

}  // namespace sme_tb
