// Integrity-mode monitor on the master port, checked against the reference model
#include "sme_tb_gcm.h"

#include "sme_tb_port.h"

namespace sme_tb {

using sme_ref::MetaKind;

namespace {

// (major, minor) in the order counters advance
bool counter_before(uint64_t major_a, unsigned minor_a, uint64_t major_b, unsigned minor_b) {
  return major_a < major_b || (major_a == major_b && minor_a < minor_b);
}

constexpr uint64_t kVersionSearch = 64;

std::string hex_iv(const sme_ref::Iv& iv) {
  std::string text;
  for (uint8_t byte : iv) text += strf("%02x", byte);
  return text;
}

}  // namespace

GcmMonitor::GcmMonitor(Tb& tb, sme_ref::Model& model, Scoreboard& score)
    : tb_(tb), model_(model), score_(score) {
  auto previous = tb.dram.on_write;
  tb.dram.on_write = [this, previous](uint64_t addr, uint16_t id, const Line& data, uint64_t strb,
                                      bool poison, uint8_t resp) {
    if (previous) previous(addr, id, data, strb, poison, resp);
    on_write(addr, id, data, strb, poison, resp);
  };
  tb.on_cycle.push_back([this](const Snapshot& snap) { on_cycle(snap); });
  tb.on_reset.push_back([this] {
    b_wait_.clear();
    active_ = false;
    building_ = false;
  });
}

// Region build

void GcmMonitor::start_build(uint32_t region_ctrl) {
  tb_.drain();
  region_ = model_.regs().region();
  internal_ = model_.keys().internal_key();
  build_total_ = (region_.meta_end() - region_.level_base(0)) / kLineBytes;
  build_state_.assign(build_total_, 0);
  build_writes_ = 0;
  build_bs_ = 0;
  versions_.clear();
  images_.clear();
  slots_seen_.clear();
  building_ = true;
  active_ = true;

  ApbResult result = score_.write_reg(REG_REGION_CTRL, region_ctrl);
  tb_.check(!result.slverr && model_.building(),
            "SME_REGION_CTRL = 0x%x did not start a build (PSLVERR %d)", region_ctrl, result.slverr);
  tb_.note("build of %llu counter lines and nodes started", (unsigned long long)build_total_);
}

void GcmMonitor::wait_built(uint64_t limit) {
  uint64_t start = tb_.cycle();
  while (true) {
    tb_.tick(512);
    uint32_t expected = model_.apb_read(REG_STATUS).rdata;
    uint32_t status = score_.read_reg(REG_STATUS, false).data;
    bool built = status & 4, building = status & 16;
    if (built) {
      tb_.check(!building, "STATUS 0x%08x: BUILT and BUILDING together", status);
      tb_.check(build_bs_ == build_total_,
                "STATUS shows BUILT with %llu of %llu counter lines and nodes acknowledged",
                (unsigned long long)build_bs_, (unsigned long long)build_total_);
      break;
    }
    tb_.check(status == expected, "STATUS during the build 0x%08x, expected 0x%08x", status, expected);
    tb_.check(tb_.cycle() - start < limit, "build not finished after %llu cycles (%llu of %llu lines)",
              (unsigned long long)limit, (unsigned long long)build_bs_, (unsigned long long)build_total_);
  }
  tb_.note("build finished in %llu cycles", (unsigned long long)(tb_.cycle() - start));
  building_ = false;
  model_.finish_build();
  score_.read_reg(REG_STATUS);
  check_built_image();
}

void GcmMonitor::check_built_image() {
  uint64_t base = region_.level_base(0);
  for (uint64_t n = 0; n < build_total_; ++n) {
    uint64_t addr = base + n * kLineBytes;
    Line expected = sme_ref::built_meta_line(internal_, addr);
    Line seen = tb_.dram.peek(addr);
    tb_.check(seen == expected, "built metadata line 0x%010llx:\n  seen     %s\n  expected %s",
              (unsigned long long)addr, hex_line(seen).c_str(), hex_line(expected).c_str());
  }
}

void GcmMonitor::check_build_write(uint64_t addr, const Line& data, uint64_t strb, bool poison) {
  unsigned level = 0;
  MetaKind kind = region_.meta_kind(addr, &level);
  tb_.check(kind == MetaKind::Counter || kind == MetaKind::Node,
            "DRAM write of 0x%010llx during the build, which writes only counter lines and nodes",
            (unsigned long long)addr);
  uint64_t index = (addr - region_.level_base(0)) / kLineBytes;
  tb_.check(build_state_[index] == 0, "build writes metadata line 0x%010llx twice",
            (unsigned long long)addr);
  build_state_[index] = 1;
  ++build_writes_;
  Line expected = sme_ref::built_meta_line(internal_, addr);
  tb_.check(strb == kAllStrobes && !poison && data == expected,
            "build write of %s 0x%010llx (level %u):\n  seen     %s\n  expected %s strobes 0x%016llx poison %d",
            kind == MetaKind::Counter ? "counter line" : "node", (unsigned long long)addr, level,
            hex_line(data).c_str(), hex_line(expected).c_str(), (unsigned long long)strb, poison);
}

// Every DRAM write

void GcmMonitor::on_write(uint64_t addr, uint16_t id, const Line& data, uint64_t strb, bool poison,
                          uint8_t resp) {
  b_wait_[id].push_back(addr);
  if (!active_) return;
  if (resp != RESP_OKAY) tb_.note("DRAM write of 0x%010llx answered %u", (unsigned long long)addr, resp);

  // Bypass and XTS traffic outside the region may run beside a build
  if (building_) {
    tb_.check(!region_.in_region(addr), "DRAM write of data line 0x%010llx in the region during the build",
              (unsigned long long)addr);
    if (region_.in_meta(addr)) check_build_write(addr, data, strb, poison);
    return;
  }
  if (region_.in_region(addr)) {
    check_data_write(addr, data, strb, poison);
    return;
  }
  switch (region_.meta_kind(addr)) {
    case MetaKind::Mac:
      check_mac_write(addr, data, strb);
      break;
    case MetaKind::Counter:
      tb_.check(strb == kAllStrobes && !poison, "counter line 0x%010llx written with strobes 0x%016llx poison %d",
                (unsigned long long)addr, (unsigned long long)strb, poison);
      check_counter_write(addr, data);
      break;
    case MetaKind::Node:
      tb_.check(strb == kAllStrobes && !poison, "node 0x%010llx written with strobes 0x%016llx poison %d",
                (unsigned long long)addr, (unsigned long long)strb, poison);
      check_node_write(addr, data);
      break;
    case MetaKind::Unused:
      tb_.fail("DRAM write of 0x%010llx in the unused part of the carve-out", (unsigned long long)addr);
    case MetaKind::None:
      break;
  }
  if (resp == RESP_OKAY && region_.meta_kind(addr) != MetaKind::None) {
    Line image = last_image(addr);
    for (int k = 0; k < 64; ++k)
      if (strb >> k & 1) image[k] = data[k];
    images_[addr] = image;
  }
}

void GcmMonitor::on_cycle(const Snapshot& snap) {
  if (!snap.m.b.fire()) return;
  auto found = b_wait_.find(snap.m.b.id);
  if (found == b_wait_.end() || found->second.empty()) return;
  uint64_t addr = found->second.front();
  found->second.pop_front();
  if (!building_ || region_.meta_kind(addr) == MetaKind::None) return;
  uint64_t index = (addr - region_.level_base(0)) / kLineBytes;
  if (index < build_total_ && build_state_[index] == 1) {
    build_state_[index] = 2;
    ++build_bs_;
  }
}

Line GcmMonitor::last_image(uint64_t addr) const {
  auto found = images_.find(addr);
  return found == images_.end() ? Line{} : found->second;
}

// Data lines: exactly the ciphertext the model owes, and never a (key, IV) pair twice

void GcmMonitor::check_data_write(uint64_t addr, const Line& data, uint64_t strb, bool poison) {
  sme_ref::Model::DataWrite owed;
  tb_.check(model_.take_data_write(addr, owed), "DRAM write of GCM data line 0x%010llx that no request owes",
            (unsigned long long)addr);
  ++data_writes_;
  data_lines_.insert(addr);
  tb_.check(strb == kAllStrobes, "GCM data line 0x%010llx written with strobes 0x%016llx",
            (unsigned long long)addr, (unsigned long long)strb);
  tb_.check(data == owed.cipher && poison == owed.poison,
            "GCM data line 0x%010llx key ID %u IV %s:\n  seen     %s poison %d\n  expected %s poison %d%s",
            (unsigned long long)addr, owed.keyid, hex_iv(owed.iv).c_str(), hex_line(data).c_str(), poison, hex_line(owed.cipher).c_str(), owed.poison,
            owed.encrypted ? "" : " (constant line of a failed re-encryption)");
  if (owed.encrypted)
    tb_.check(ivs_.use(owed.key, owed.iv), "GCM data line 0x%010llx: key of key ID %u used twice with one IV",
              (unsigned long long)addr, owed.keyid);
}

// MAC lines: each written slot holds a value its data line has had, never an older one

void GcmMonitor::check_mac_write(uint64_t addr, const Line& data, uint64_t strb) {
  Line before = last_image(addr);
  for (unsigned slot = 0; slot < 8; ++slot) {
    uint64_t lanes = (strb >> (8 * slot)) & 0xFF;
    tb_.check(lanes == 0 || lanes == 0xFF, "MAC line 0x%010llx slot %u written with byte strobes 0x%02llx",
              (unsigned long long)addr, slot, (unsigned long long)lanes);
    if (!lanes) continue;
    ++mac_slots_;
    sme_ref::MacSlot seen = sme_ref::get_mac_slot(data, slot);
    sme_ref::MacSlot old = sme_ref::get_mac_slot(before, slot);
    uint64_t line = region_.mac_data_line(addr, slot);
    const std::vector<sme_ref::MacSlot>& history = model_.gcm().slot_history(line);
    size_t& reached = slots_seen_[line];
    bool found = false;
    for (size_t k = reached ? reached - 1 : 0; k < history.size() && !found; ++k)
      if (history[k].tag == seen.tag && history[k].keyid == seen.keyid && history[k].reserved == seen.reserved) {
        reached = k + 1;
        found = true;
      }
    bool unchanged = seen.tag == old.tag && seen.keyid == old.keyid && seen.reserved == old.reserved;
    if (found || unchanged) continue;
    sme_ref::MacSlot latest = history.empty() ? sme_ref::MacSlot{} : history.back();
    tb_.fail("MAC line 0x%010llx slot %u (data line 0x%010llx): tag 0x%014llx key ID %u reserved %d is no "
             "value the line has held since entry %zu of %zu (latest tag 0x%014llx key ID %u)",
             (unsigned long long)addr, slot, (unsigned long long)line, (unsigned long long)seen.tag, seen.keyid,
             seen.reserved, reached, history.size(), (unsigned long long)latest.tag, latest.keyid);
  }
}

// Counter lines and nodes: a valid tag under a fresh version, counters that only move forward

uint64_t GcmMonitor::find_version(uint64_t addr, const Line& data, const char* what) {
  uint64_t last = versions_.count(addr) ? versions_[addr] : 0;
  for (uint64_t version = last + 1; version <= last + kVersionSearch; ++version)
    if (sme_ref::meta_tag_ok(internal_, addr, version, data)) {
      versions_[addr] = version;
      return version;
    }
  for (uint64_t back = 0; back <= last && back < kVersionSearch; ++back)
    if (sme_ref::meta_tag_ok(internal_, addr, last - back, data))
      tb_.fail("%s 0x%010llx written under version %llu, last used version %llu: metadata IV reused", what,
               (unsigned long long)addr, (unsigned long long)(last - back), (unsigned long long)last);
  tb_.fail("%s 0x%010llx: no valid tag under versions %llu to %llu\n  seen %s", what, (unsigned long long)addr,
           (unsigned long long)(last + 1), (unsigned long long)(last + kVersionSearch), hex_line(data).c_str());
}

void GcmMonitor::check_counter_write(uint64_t addr, const Line& data) {
  ++counter_writes_;
  sme_ref::CounterLine seen = sme_ref::unpack_counter(data);
  sme_ref::CounterLine before = sme_ref::unpack_counter(last_image(addr));
  tb_.check(seen.reserved == 0, "counter line 0x%010llx with reserved bits 0x%x", (unsigned long long)addr,
            seen.reserved);
  find_version(addr, data, "counter line");

  uint64_t page = region_.counter_page(addr);
  uint64_t page_base = region_.prot_base + page * 64 * kLineBytes;
  for (unsigned i = 0; i < 64; ++i) {
    uint64_t line = page_base + i * kLineBytes;
    sme_ref::GcmState::Counter model = model_.gcm().counter(line);
    tb_.check(!counter_before(seen.major, seen.minor[i], before.major, before.minor[i]),
              "counter line 0x%010llx line %u: major %llu minor %u after major %llu minor %u in DRAM",
              (unsigned long long)addr, i, (unsigned long long)seen.major, seen.minor[i],
              (unsigned long long)before.major, before.minor[i]);
    tb_.check(!counter_before(model.major, model.minor, seen.major, seen.minor[i]),
              "counter line 0x%010llx line %u: major %llu minor %u ahead of the model's major %llu minor %u",
              (unsigned long long)addr, i, (unsigned long long)seen.major, seen.minor[i],
              (unsigned long long)model.major, model.minor);
  }
}

void GcmMonitor::check_node_write(uint64_t addr, const Line& data) {
  ++node_writes_;
  sme_ref::TreeNode seen = sme_ref::unpack_node(data);
  sme_ref::TreeNode before = sme_ref::unpack_node(last_image(addr));
  tb_.check(seen.reserved == 0, "node 0x%010llx with reserved bits 0x%x", (unsigned long long)addr, seen.reserved);
  find_version(addr, data, "node");
  for (unsigned j = 0; j < 8; ++j)
    tb_.check(seen.version[j] >= before.version[j], "node 0x%010llx slot %u: version %llu after %llu in DRAM",
              (unsigned long long)addr, j, (unsigned long long)seen.version[j],
              (unsigned long long)before.version[j]);
}

// End of test

void GcmMonitor::finish() {
  tb_.check(model_.data_writes_owed() == 0, "%zu GCM data writes never reached DRAM", model_.data_writes_owed());
  print_counts();
}

void GcmMonitor::print_counts() {
  uint64_t final_slots = 0;
  for (auto& [line, reached] : slots_seen_)
    if (reached && reached == model_.gcm().slot_history(line).size()) ++final_slots;
  tb_.note("MAC slots at their final value in DRAM: %llu of %llu data lines written since the build",
           (unsigned long long)final_slots, (unsigned long long)data_lines_.size());
  tb_.note("GCM data writes %llu, (key, IV) pairs %llu, MAC slots %llu, counter lines %llu, nodes %llu",
           (unsigned long long)data_writes_, (unsigned long long)ivs_.size(), (unsigned long long)mac_slots_,
           (unsigned long long)counter_writes_, (unsigned long long)node_writes_);
}

}  // namespace sme_tb
