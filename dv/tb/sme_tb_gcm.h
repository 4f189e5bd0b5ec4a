// Integrity-mode monitor: region build, GCM data writes and metadata writes at the DRAM port
#pragma once

#include <unordered_map>
#include <unordered_set>

#include "sme_ref.h"
#include "sme_tb.h"
#include "sme_tb_score.h"

namespace sme_tb {

class GcmMonitor {
 public:
  GcmMonitor(Tb& tb, sme_ref::Model& model, Scoreboard& score);

  // Region build through SME_REGION_CTRL: start_build writes the register (the model decides
  // whether it must be accepted), wait_built polls STATUS until BUILT and checks the image
  void start_build(uint32_t region_ctrl = 3);
  void wait_built(uint64_t limit = 3000000);
  void build(uint32_t region_ctrl = 3) {
    start_build(region_ctrl);
    wait_built();
  }
  uint64_t build_lines() const { return build_total_; }
  uint64_t build_bs() const { return build_bs_; }
  bool build_running() const { return building_; }

  // Every counter line and node in DRAM equals the model's built image
  void check_built_image();
  // Every GCM data write the model expects has reached DRAM
  void finish();

  uint64_t data_writes() const { return data_writes_; }
  uint64_t ivs_used() const { return ivs_.size(); }
  uint64_t mac_slots() const { return mac_slots_; }
  uint64_t counter_writes() const { return counter_writes_; }
  uint64_t node_writes() const { return node_writes_; }
  const sme_ref::RegionMap& region() const { return region_; }
  void print_counts();

 private:
  void on_write(uint64_t addr, uint16_t id, const Line& data, uint64_t strb, bool poison, uint8_t resp);
  void on_cycle(const Snapshot& snap);
  void check_build_write(uint64_t addr, const Line& data, uint64_t strb, bool poison);
  void check_data_write(uint64_t addr, const Line& data, uint64_t strb, bool poison);
  void check_mac_write(uint64_t addr, const Line& data, uint64_t strb);
  void check_counter_write(uint64_t addr, const Line& data);
  void check_node_write(uint64_t addr, const Line& data);
  uint64_t find_version(uint64_t addr, const Line& data, const char* what);
  Line last_image(uint64_t addr) const;

  Tb& tb_;
  sme_ref::Model& model_;
  Scoreboard& score_;
  sme_ref::RegionMap region_;
  sme_ref::Key internal_{};
  bool active_ = false;

  // Build progress, one entry per counter line and node: 0 unwritten, 1 written, 2 with its B
  bool building_ = false;
  std::vector<uint8_t> build_state_;
  uint64_t build_total_ = 0;
  uint64_t build_writes_ = 0;
  uint64_t build_bs_ = 0;
  std::map<uint16_t, std::deque<uint64_t>> b_wait_;  // DRAM writes awaiting their B, by ID

  // Metadata after the build
  std::unordered_map<uint64_t, uint64_t> versions_;  // last tag version of a counter line or node
  std::unordered_map<uint64_t, Line> images_;        // last image written of a metadata line
  std::unordered_map<uint64_t, size_t> slots_seen_;  // data line: slot history entries reached
  sme_ref::IvMonitor ivs_;
  std::unordered_set<uint64_t> data_lines_;
  uint64_t data_writes_ = 0;
  uint64_t mac_slots_ = 0;
  uint64_t counter_writes_ = 0;
  uint64_t node_writes_ = 0;
};

}  // namespace sme_tb
