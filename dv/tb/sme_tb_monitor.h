// Protocol checkers on the engine's ports
#pragma once

#include <set>

#include "sme_tb.h"
#include "sme_tb_port.h"

namespace sme_tb {

class AxiMonitor {
 public:
  // On the master port the engine drives AR, AW and W; on the slave port R and B
  AxiMonitor(Tb* tb, const char* name, bool engine_is_master);
  void check(const AxiPort& port, bool in_reset, bool running);
  void reset();
  int reads_outstanding() const { return reads_total_; }

  // Metadata reads can happen, so data keeps out of the metadata share of the read slots
  void set_meta_reads(bool on);

 private:
  struct WriteTrack {
    uint16_t id;
    int beats;
    int w_seen;
  };
  void error(const std::string& msg);
  void check_stable(const AxiPort& port);
  void check_master_shape(const AxiPort& port);

  Tb* tb_;
  std::string name_;
  bool engine_is_master_;
  AxiPort prev_;
  bool have_prev_ = false;
  std::map<uint16_t, std::deque<int>> reads_;  // beats left per burst, by ID
  std::map<uint16_t, int> reads_per_class_;
  int reads_total_ = 0;
  bool meta_reads_ = false;
  int data_grace_ = 0;
  std::deque<std::shared_ptr<WriteTrack>> w_order_;
  int w_ahead_ = 0;
  std::map<uint16_t, std::deque<std::shared_ptr<WriteTrack>>> writes_;
};

struct Tb::Monitors {
  explicit Monitors(Tb* tb);
  void check(const Snapshot& snap, bool in_reset, bool entering_reset, bool running);
  void reset();

  Tb* tb;
  AxiMonitor slave;
  AxiMonitor master;
  Snapshot prev;
  bool have_prev = false;
  int key_commands = 0;

  // Key IDs in GCM mode, from the commands that completed
  std::set<uint8_t> gcm_keys;
  uint8_t cmd = 0;
  uint8_t cmd_keyid = 0;
  uint8_t cmd_mode = 0;
};

}  // namespace sme_tb
