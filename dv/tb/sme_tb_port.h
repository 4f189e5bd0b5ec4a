// Port values sampled just before a rising edge
#pragma once

#include "sme_tb.h"

namespace sme_tb {

struct AxiAddr {
  bool valid = false;
  bool ready = false;
  uint16_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 0;
  uint8_t burst = 0;
  uint8_t lock = 0;
  uint8_t user = 0;
  bool fire() const { return valid && ready; }
  bool same_payload(const AxiAddr& o) const {
    return id == o.id && addr == o.addr && len == o.len && size == o.size && burst == o.burst &&
           lock == o.lock && user == o.user;
  }
};

struct AxiW {
  bool valid = false;
  bool ready = false;
  Line data{};
  uint64_t strb = 0;
  bool last = false;
  bool user = false;
  bool fire() const { return valid && ready; }
  bool same_payload(const AxiW& o) const {
    return data == o.data && strb == o.strb && last == o.last && user == o.user;
  }
};

struct AxiR {
  bool valid = false;
  bool ready = false;
  uint16_t id = 0;
  Line data{};
  uint8_t resp = 0;
  bool last = false;
  bool user = false;
  bool fire() const { return valid && ready; }
  bool same_payload(const AxiR& o) const {
    return id == o.id && data == o.data && resp == o.resp && last == o.last && user == o.user;
  }
};

struct AxiB {
  bool valid = false;
  bool ready = false;
  uint16_t id = 0;
  uint8_t resp = 0;
  bool fire() const { return valid && ready; }
  bool same_payload(const AxiB& o) const { return id == o.id && resp == o.resp; }
};

struct AxiPort {
  AxiAddr ar;
  AxiAddr aw;
  AxiW w;
  AxiR r;
  AxiB b;
  bool any_fire() const {
    return ar.fire() || aw.fire() || w.fire() || r.fire() || b.fire();
  }
};

struct Snapshot {
  uint64_t cycle = 0;  // index of the edge these values are sampled for
  bool rst_n = false;
  AxiPort s;
  AxiPort m;

  uint16_t paddr = 0;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
  bool apb_fire() const { return psel && penable && pready; }

  bool kp_valid = false;
  bool kp_ready = false;
  uint8_t kp_cmd = 0;
  uint8_t kp_keyid = 0;
  uint8_t kp_mode = 0;
  std::array<uint8_t, 32> kp_key{};
  bool kp_rsp_valid = false;
  uint8_t kp_rsp_status = 0;
  bool kp_fire() const { return kp_valid && kp_ready; }

  bool irq = false;
};

}  // namespace sme_tb
