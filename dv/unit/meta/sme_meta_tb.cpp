// Unit testbench of sme_mcache and sme_walk together, against the reference model's
// layout and metadata tags
#include "Vsme_meta_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include "sme_ref.h"

#include <openssl/evp.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

using namespace sme_ref;

namespace {

using Block = std::array<uint8_t, 16>;

constexpr int kAesLatency = 16;
constexpr int kGhashLatency = 6;
constexpr int kEntries = 128;
constexpr uint64_t kWatchdog = 20000;
constexpr unsigned kBurstRounds = 6;
constexpr unsigned kBurstMacs = 24;
constexpr unsigned kColdMacs = 48;
// Walk slots of demand walks and prefetches. The other four belong to eviction walks.
constexpr unsigned kDemandWalks = 4;

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& what, uint64_t cycle) {
  if (ok) {
    passed++;
    return;
  }
  failed++;
  if (failed <= 30) std::printf("FAIL %s (cycle %llu)\n", what.c_str(), (unsigned long long)cycle);
}

// Bit fields of Verilator signals
uint64_t get_field(const uint32_t* words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    if ((words[bit / 32] >> (bit % 32)) & 1) value |= uint64_t{1} << i;
  }
  return value;
}

void set_field(uint32_t* words, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) words[bit / 32] |= mask;
    else words[bit / 32] &= ~mask;
  }
}

Line get_line(const uint32_t* words, unsigned lsb) {
  Line line{};
  for (unsigned b = 0; b < 64; b++) line[b] = static_cast<uint8_t>(get_field(words, lsb + 8 * b, 8));
  return line;
}

void set_line(uint32_t* words, unsigned lsb, const Line& line) {
  for (unsigned b = 0; b < 64; b++) set_field(words, lsb + 8 * b, 8, line[b]);
}

Block aes_ecb(const Key& key, const Block& in) {
  Block out{};
  int len = 0;
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  if (!ctx || EVP_EncryptInit_ex(ctx, EVP_aes_256_ecb(), nullptr, key.data(), nullptr) != 1 ||
      EVP_CIPHER_CTX_set_padding(ctx, 0) != 1 || EVP_EncryptUpdate(ctx, out.data(), &len, in.data(), 16) != 1) {
    std::printf("OpenSSL ECB failed\n");
    std::exit(2);
  }
  EVP_CIPHER_CTX_free(ctx);
  return out;
}

// GF(2^128) multiply in GCM bit order, for the powers of H
Block gf_mul(const Block& x, const Block& y) {
  Block z{}, v = y;
  for (int i = 0; i < 128; i++) {
    if ((x[i / 8] >> (7 - i % 8)) & 1) {
      for (int k = 0; k < 16; k++) z[k] ^= v[k];
    }
    bool carry = v[15] & 1;
    for (int k = 15; k > 0; k--) v[k] = static_cast<uint8_t>((v[k] >> 1) | (v[k - 1] << 7));
    v[0] >>= 1;
    if (carry) v[0] ^= 0xe1;
  }
  return z;
}

enum class Op { CtrRead, CtrInc, MacRead, MacWrite };

struct Entry {
  bool busy = false;
  Op op = Op::CtrRead;
  uint64_t addr = 0;  // data line byte address
  bool expect_fail = false;
  uint64_t issued = 0;
  // Tag and key ID of a MAC write, kept until the write is answered, so that one handed
  // back goes again with its own fields
  bool has_value = false;
  uint64_t value = 0;
};

// One counter answer, from the bank's pipeline or from a wait list
struct CtrAnswer {
  unsigned entry;
  uint64_t major;
  unsigned minor;
  bool overflow;
  bool fail;
  bool again;
};

struct Event {
  uint64_t due;
  unsigned idx;
  uint64_t addr;
};

class Bench {
 public:
  Bench(unsigned seed, unsigned size_sel, uint64_t requests)
      : seed_(seed), size_sel_(size_sel), requests_(requests), rng_(seed) {
    top_ = new Vsme_meta_tb;
    for (auto& b : key_) b = static_cast<uint8_t>(rng_());
    Block h = aes_ecb(key_, Block{});
    power_[0] = h;
    for (int i = 1; i < 6; i++) power_[i] = gf_mul(power_[i - 1], h);
    region_.prot_size = kGiB << size_sel;
    region_.prot_base = uint64_t{1} << 35;
    region_.meta_base = (uint64_t{3} << 35);
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  void run() {
    reset();
    directed_faults();
    error_responses();
    install_race();
    rekey_lost_slots();
    mac_fill_wait();
    log_burst();
    retry_fail();
    traffic(requests_, true);
    drain("after traffic");
    stream_stops();
    traffic(requests_ / 2, false);
    drain("after rebuild");
    check_logs();
  }

 private:
  // ---------------------------------------------------------------------------------
  // Clock and DUT ports

  void reset() {
    top_->rst_n = 0;
    top_->run = 0;
    top_->cfg_valid = 1;
    top_->cfg_prot_base = static_cast<uint32_t>(region_.prot_base >> 30);
    top_->cfg_size_sel = size_sel_;
    top_->cfg_meta_base = static_cast<uint32_t>(region_.meta_base >> 28);
    for (int i = 0; i < 6; i++) set_line_block(i);
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    top_->run = 1;
    tick();
  }

  void set_line_block(int power) {
    for (int b = 0; b < 16; b++) set_field(&top_->hpow_data[0], 128 * power + 8 * b, 8, power_[power][b]);
  }

  void tick() {
    drive();
    top_->clk = 0;
    top_->eval();
    sample();
    top_->clk = 1;
    top_->eval();
    cycle_++;
    if (outstanding() > 0 && cycle_ - progress_ > kWatchdog) {
      check(false, "watchdog: no response for " + std::to_string(kWatchdog) + " cycles", cycle_);
      std::printf("%d passed, %d failed\n", passed, failed);
      std::exit(1);
    }
  }

  unsigned outstanding() const {
    unsigned count = 0;
    for (const auto& e : entries_) count += e.busy;
    return count;
  }

  // ---------------------------------------------------------------------------------
  // Layout helpers

  uint64_t level_base(unsigned level) const { return region_.level_base(level); }
  bool is_tree_line(uint64_t addr) const {
    return addr >= level_base(0) && addr < region_.meta_end();
  }
  uint64_t ctr_addr(uint64_t page) const { return level_base(0) + page * 64; }
  uint64_t node_addr(unsigned level, uint64_t page) const {
    return region_.node_addr(level, page >> (3 * level));
  }

  // A tree line that was never written holds its build image: zeros, tagged under version 0
  Line build_image(uint64_t addr) const {
    Line line{};
    if (is_tree_line(addr)) set_bits(line, 456, 56, meta_tag(key_, addr, 0, line));
    return line;
  }

  Line& dram(uint64_t addr) {
    auto it = mem_.find(addr);
    if (it != mem_.end()) return it->second;
    return mem_[addr] = build_image(addr);
  }

  // ---------------------------------------------------------------------------------
  // Inputs of one clock

  void drive() {
    // Tracker requests, held until taken
    top_->ctr_req_valid = ctr_hold_;
    top_->ctr_req_inc = ctr_req_.op == Op::CtrInc;
    top_->ctr_req_line = ctr_req_.addr >> 6;
    top_->ctr_req_entry = ctr_entry_;
    top_->mac_req_valid = mac_hold_;
    top_->mac_req_write = mac_req_.op == Op::MacWrite;
    top_->mac_req_line = mac_req_.addr >> 6;
    top_->mac_req_tag = mac_value_ & ((uint64_t{1} << 56) - 1);
    top_->mac_req_keyid = static_cast<uint8_t>((mac_value_ >> 56) & 0x7f);
    top_->mac_req_entry = mac_entry_;
    top_->inval_req = inval_req_;
    top_->internal_pending = internal_pending_;

    // DRAM: one read and one B per port per clock, in any order among those due
    top_->ar_ready = static_cast<uint8_t>(rng_() % 8 ? 3 : 1);
    top_->w_ready = static_cast<uint8_t>(rng_() % 8 ? 3 : 2);
    top_->r_valid = 0;
    top_->b_valid = 0;
    top_->r_poison = 0;
    top_->r_error = 0;
    top_->seed_valid = 0;
    for (int port = 0; port < 2; port++) {
      int pick = due_index(reads_[port]);
      if (pick >= 0) {
        Event ev = reads_[port][pick];
        reads_[port].erase(reads_[port].begin() + pick);
        top_->r_valid |= 1u << port;
        set_field(reinterpret_cast<uint32_t*>(&top_->r_idx), 7 * port, 7, ev.idx);
        bool poison = poison_.count(ev.addr) != 0;
        bool error = errors_.count(ev.addr) != 0;
        if (poison) top_->r_poison |= 1u << port;
        if (error) top_->r_error |= 1u << port;
        Line data = dram(ev.addr);
        if (poison || error) {
          for (auto& b : data) b = static_cast<uint8_t>(rng_());
        }
        set_line(&top_->r_data[0], 512 * port, data);

        // The trust checker learns the build image of a tree line when it is first read,
        // because this bench builds no tree through the engine
        if (is_tree_line(ev.addr) && !engine_written_.count(ev.addr)) {
          top_->seed_valid |= 1u << port;
          set_field(&top_->seed_line[0], 34 * port, 34, ev.addr >> 6);
          set_line(&top_->seed_data[0], 512 * port, build_image(ev.addr));
        }
      }
      pick = due_index(bresp_[port]);
      if (pick >= 0) {
        Event ev = bresp_[port][pick];
        bresp_[port].erase(bresp_[port].begin() + pick);
        top_->b_valid |= 1u << port;
        set_field(reinterpret_cast<uint32_t*>(&top_->b_idx), 7 * port, 7, ev.idx);
      }
    }

    // Other GHASH clients: busy spells in which the tracker clients ask every clock
    if (cycle_ % 256 == 0) ghash_storm_ = rng_() % 8 == 0;
    uint8_t busy = 0;
    for (int c = 0; c < 3; c++) {
      if (ghash_storm_ ? (c < 2 || rng_() % 2 == 0) : rng_() % 5 == 0) busy |= static_cast<uint8_t>(1u << c);
    }
    top_->ghash_busy = busy;

    // AES mask lane, exactly 16 cycles after the grant
    top_->aes_req_ready = rng_() % 10 != 0;
    top_->aes_rsp_valid = 0;
    if (!aes_.empty() && aes_.front().first == cycle_) {
      top_->aes_rsp_valid = 1;
      const auto& block = aes_.front().second;
      for (int b = 0; b < 16; b++) set_field(&top_->aes_rsp_data[0], 8 * b, 8, block.first[b]);
      top_->aes_rsp_tag = block.second;
      aes_.pop_front();
    }
  }

  int due_index(const std::vector<Event>& events) {
    if (burst_hold_) {
      for (size_t i = 0; i < events.size(); i++) {
        if (events[i].due <= cycle_) return static_cast<int>(i);
      }
      return -1;
    }
    std::vector<int> due;
    for (size_t i = 0; i < events.size(); i++) {
      if (events[i].due <= cycle_) due.push_back(static_cast<int>(i));
    }
    if (due.empty()) return -1;
    return due[rng_() % due.size()];
  }

  // ---------------------------------------------------------------------------------
  // Outputs of one clock

  void sample() {
    // Outputs are unknown until the first clock edge in reset
    if (!top_->rst_n) return;

    // AES grant
    if (top_->aes_req_valid && top_->aes_req_ready) {
      check(top_->aes_req_internal, "AES request under the internal key", cycle_);
      Block in{};
      for (int b = 0; b < 16; b++) in[b] = static_cast<uint8_t>(get_field(&top_->aes_req_data[0], 8 * b, 8));
      aes_.push_back({cycle_ + kAesLatency, {aes_ecb(key_, in), top_->aes_req_tag}});
    }

    // GHASH results come back to the granted client six cycles after the grant
    for (int c = 0; c < 4; c++) {
      bool grant = c < 3 ? ((top_->ghash_busy_grant >> c) & 1) : top_->ghash_meta_grant;
      bool rsp = c < 3 ? ((top_->ghash_busy_rsp >> c) & 1) : top_->ghash_meta_rsp;
      auto& due = ghash_due_[c];
      bool owed = !due.empty() && due.front() == cycle_;
      check(rsp == owed, "GHASH result to its granted client after six cycles", cycle_);
      if (owed) due.pop_front();
      if (grant) due.push_back(cycle_ + kGhashLatency);
    }
    ghash_waits_ += top_->ghash_meta_wait;
    ghash_grants_ += top_->ghash_meta_grant;

    // DRAM requests
    for (int port = 0; port < 2; port++) {
      if (((top_->ar_valid >> port) & 1) && ((top_->ar_ready >> port) & 1)) {
        uint64_t line = get_field(&top_->ar_line[0], 34 * port, 34);
        unsigned idx = static_cast<unsigned>(get_field(reinterpret_cast<uint32_t*>(&top_->ar_idx), 7 * port, 7));
        uint64_t addr = line << 6;
        check(region_.in_meta(addr), "metadata read inside the carve-out", cycle_);
        check(read_idx_[port].insert(idx).second, "read index reused while outstanding", cycle_);
        if (reads_of_[addr]++ == 0) first_read_[addr] = cycle_;
        if (verbose_ && addr == watched_) {
          std::printf("  read of %llx at cycle %llu\n", (unsigned long long)addr, (unsigned long long)cycle_);
        }
        // Each demand walk fetches one counter line on the MSHR port
        if (port == 0 && is_tree_line(addr) && addr < level_base(1)) {
          counter_reads_.insert(idx);
          check(counter_reads_.size() <= kDemandWalks, "at most four counter-line fetches out at once", cycle_);
          if (counter_reads_.size() > most_counter_reads_) most_counter_reads_ = counter_reads_.size();
        }
        uint64_t due = cycle_ + 60 + rng_() % 41;
        if (burst_hold_) due = burst_release_ + (is_tree_line(addr) ? 0 : burst_lag_);
        reads_[port].push_back({due, idx, addr});
        dram_reads_++;
        if (!is_tree_line(addr)) mac_fetches_++;
      }
      if (((top_->w_valid >> port) & 1) && ((top_->w_ready >> port) & 1)) {
        uint64_t line = get_field(&top_->w_line[0], 34 * port, 34);
        unsigned idx = static_cast<unsigned>(get_field(reinterpret_cast<uint32_t*>(&top_->w_idx), 7 * port, 7));
        Line data = get_line(&top_->w_data[0], 512 * port);
        uint64_t strb = get_field(&top_->w_strb[0], 64 * port, 64);
        dram_write(port, line << 6, data, strb);
        bresp_[port].push_back({cycle_ + 60 + rng_() % 41, idx, line << 6});
      }
      if ((top_->r_valid >> port) & 1) {
        unsigned idx = static_cast<unsigned>(get_field(reinterpret_cast<uint32_t*>(&top_->r_idx), 7 * port, 7));
        read_idx_[port].erase(idx);
        if (port == 0) counter_reads_.erase(idx);
      }
    }

    // Tracker handshakes
    if (ctr_hold_ && top_->ctr_req_ready) ctr_hold_ = false;
    if (mac_hold_ && top_->mac_req_ready) {
      mac_hold_ = false;
      // A MAC write's value counts from its handshake, since a write-back of its line may
      // go out while the request still waits for ready. The entry stays busy until the
      // cache answers the write.
      if (mac_req_.op == Op::MacWrite) {
        slots_[mac_req_.addr] = mac_value_;
        slot_writes_[mac_req_.addr].taken = cycle_;
        slot_writes_[mac_req_.addr].landing = true;
        progress_ = cycle_;
      }
    }

    // Responses from the pipelines and answers from the wait lists, both in one clock
    if (top_->ctr_rsp_valid) {
      rsp_again_count_ += top_->ctr_rsp_again;
      counter_response({top_->ctr_rsp_entry, top_->ctr_rsp_major, top_->ctr_rsp_minor, top_->ctr_rsp_overflow != 0,
                        top_->ctr_rsp_fail != 0, top_->ctr_rsp_again != 0});
    }
    if (top_->ctr_ans_valid) {
      ans_count_++;
      counter_response({top_->ctr_ans_entry, top_->ctr_ans_major, top_->ctr_ans_minor, top_->ctr_ans_overflow != 0,
                        top_->ctr_ans_fail != 0, top_->ctr_ans_again != 0});
    }
    if (top_->mac_rsp_valid && top_->mac_ans_valid) {
      check(top_->mac_rsp_entry != top_->mac_ans_entry, "MAC response and answer for two entries", cycle_);
    }
    if (top_->mac_rsp_valid) {
      mac_response(top_->mac_rsp_entry, top_->mac_rsp_slot, top_->mac_rsp_fail, top_->mac_rsp_again);
    }
    if (top_->mac_ans_valid) {
      mac_answers_++;
      mac_response(top_->mac_ans_entry, top_->mac_ans_slot, top_->mac_ans_fail, top_->mac_ans_again);
    }

    if (top_->log_valid) {
      logs_.push_back({top_->log_class, uint64_t(top_->log_line) << 6});
    }
    if (top_->inval_done) inval_done_ = true;
  }

  void counter_response(const CtrAnswer& answer) {
    unsigned e = answer.entry;
    Entry& entry = entries_[e];
    progress_ = cycle_;
    check(entry.busy && (entry.op == Op::CtrRead || entry.op == Op::CtrInc), "counter response to a waiting entry",
          cycle_);
    if (!entry.busy) return;
    check(!(ctr_hold_ && ctr_entry_ == e), "no answer to a request not yet taken", cycle_);
    // Handed back unanswered: the tracker sends it again
    if (answer.again) {
      again_count_++;
      resend_.push_back(e);
      return;
    }
    uint64_t page = (entry.addr - region_.prot_base) / 4096;
    unsigned index = static_cast<unsigned>((entry.addr >> 6) & 63);
    bool fail_expected = failed_pages_.count(page) != 0;
    if (fail_expected) {
      check(answer.fail, "fail response on a tampered chain", cycle_);
      entry.busy = false;
      return;
    }
    check(!answer.fail, "no fail response on an intact chain", cycle_);
    // A fail response changes no counter, so the model stays as it is and one fault
    // is reported once rather than again at every later use of the page
    if (answer.fail) {
      if (failed < 30) std::printf("  page %llu line %u\n", (unsigned long long)page, index);
      entry.busy = false;
      return;
    }
    check(answer.major == 0, "major counter is zero", cycle_);
    auto& minors = minors_[page];
    unsigned expect = minors[index];
    if (entry.op == Op::CtrInc) {
      if (expect == 63) {
        check(answer.overflow, "overflow at minor 63", cycle_);
        check(answer.minor == 63, "overflow leaves the minor", cycle_);
        // The tracker's page hold keeps the page's other requests back for a while
        page_hold_[page] = cycle_ + 300;
      } else {
        check(!answer.overflow && answer.minor == expect + 1, "incremented minor", cycle_);
        if (answer.minor != expect + 1 && failed < 30) {
          std::printf("  page %llu line %u minor %u expected %u\n", (unsigned long long)page, index,
                      (unsigned)answer.minor, expect + 1);
        }
        minors[index] = static_cast<uint8_t>(expect + 1);
      }
      counted_incs_++;
      // The tag and key ID of the write go to the MAC slot next
      entry.op = Op::MacWrite;
      mac_queue_.push_back(e);
    } else {
      check(answer.minor == expect && !answer.overflow, "counter read", cycle_);
      if (answer.minor != expect && failed < 30) {
        std::printf("  page %llu line %u minor %u expected %u\n", (unsigned long long)page, index,
                    (unsigned)answer.minor, expect);
      }
      if (expect != 0) {
        entry.op = Op::MacRead;
        mac_queue_.push_back(e);
      } else {
        entry.busy = false;
      }
    }
  }

  void mac_response(unsigned e, uint64_t slot, bool fail, bool again) {
    Entry& entry = entries_[e];
    progress_ = cycle_;
    bool sent = mac_hold_ && mac_entry_ == e;
    check(entry.busy && (entry.op == Op::MacRead || entry.op == Op::MacWrite) && !sent,
          "MAC answer to a request that the cache took", cycle_);
    if (!entry.busy) return;

    // Handed back: the tracker sends the same request again
    if (again) {
      check(!fail, "a request handed back does not fail", cycle_);
      mac_agains_++;
      mac_queue_.push_back(e);
      return;
    }

    entry.busy = false;
    if (entry.op == Op::MacWrite) {
      check(!fail, "a MAC write does not fail", cycle_);
      entry.has_value = false;
      // The data write's B can come a few clocks after the cache took its MAC write, and a
      // read of the line may start right then
      busy_until_[entry.addr] = cycle_ + (rng_() % 2 ? 3 + rng_() % 16 : 600);
      return;
    }
    if (entry.expect_fail) {
      check(fail, "MAC read fails on a poisoned fill", cycle_);
      return;
    }
    check(!fail, "MAC read without poison", cycle_);
    uint64_t expect = slots_.count(entry.addr) ? slots_[entry.addr] : 0;
    check(slot == expect, "MAC slot read back", cycle_);
    if (slot == expect) slot_writes_[entry.addr].landing = false;
    if (slot != expect && failed < 30) {
      std::printf("  line %llx slot %016llx expected %016llx\n", (unsigned long long)entry.addr,
                  (unsigned long long)slot, (unsigned long long)expect);
    }
  }

  // Every metadata write: tag under a version above any before, contents as modelled
  void dram_write(int port, uint64_t addr, const Line& data, uint64_t strb) {
    check(!writes_closed_, "no metadata write after invalidation", cycle_);
    check(region_.in_meta(addr), "metadata write inside the carve-out", cycle_);
    dram_writes_++;
    if (is_tree_line(addr)) {
      engine_written_.insert(addr);
      check(strb == ~uint64_t{0}, "counter and node lines are written whole", cycle_);
      uint64_t last = last_version_[addr];
      bool found = false;
      for (uint64_t v = last + 1; v <= last + 8 && !found; v++) {
        if (meta_tag_ok(key_, addr, v, data)) {
          last_version_[addr] = v;
          found = true;
        }
      }
      check(found, "written tag verifies under a new version", cycle_);
      if (!found && failed < 30) std::printf("  line %llx port %d\n", (unsigned long long)addr, port);
      if (addr < level_base(1)) {
        uint64_t page = (addr - level_base(0)) / 64;
        CounterLine counter = unpack_counter(data);
        if (!failed_pages_.count(page)) {
          bool same = counter.major == 0 && counter.reserved == 0;
          const auto& minors = minors_[page];
          for (unsigned i = 0; i < 64; i++) same = same && counter.minor[i] == minors[i];
          check(same, "written counter line holds the modelled counters", cycle_);
        }
        // Replay the image this write replaces, then read the page once
        Line older = dram(addr);
        mem_[addr] = data;
        if (replay_ && !failed_pages_.count(page) && replays_ < 20 && rng_() % 40 == 0) {
          mem_[addr] = older;
          replays_++;
          fail_page(page, {3, addr});
        }
        return;
      }
      mem_[addr] = data;
      return;
    }
    // MAC line: strobes cover written slots only
    Line& line = dram(addr);
    for (unsigned s = 0; s < 8; s++) {
      uint64_t slot_strb = (strb >> (8 * s)) & 0xff;
      check(slot_strb == 0 || slot_strb == 0xff, "MAC strobes cover whole slots", cycle_);
      if (!slot_strb) continue;
      uint64_t data_line = region_.prot_base + ((addr - region_.meta_base) / 64 * 8 + s) * 64;
      uint64_t value = get_bits(data, 64 * s, 64);
      uint64_t expect = slots_.count(data_line) ? slots_[data_line] : get_bits(line, 64 * s, 64);
      // A write that meets its line in the write-back buffer waits for that write's B, so
      // the line may go out once more with the old slot before the new value is seen
      SlotWrite& landing = slot_writes_[data_line];
      bool stale_ok = landing.landing && value == landing.before;
      if (value == expect) landing.landing = false;
      check(value == expect || stale_ok, "written MAC slot holds the last write", cycle_);
      if (value != expect && !stale_ok && failed < 30) {
        const SlotWrite& history = slot_writes_[data_line];
        std::printf("  MAC line %llx slot %u (data line %llx): written %016llx, expected %016llx, the write "
                    "before it %016llx; last write presented at cycle %llu, %s %llu\n",
                    (unsigned long long)addr, s, (unsigned long long)data_line, (unsigned long long)value,
                    (unsigned long long)expect, (unsigned long long)history.before,
                    (unsigned long long)history.presented, history.taken ? "taken at cycle" : "not taken by cycle",
                    (unsigned long long)(history.taken ? history.taken : cycle_));
      }
      set_bits(line, 64 * s, 64, value);
    }
  }


  void fail_page(uint64_t page, std::pair<unsigned, uint64_t> log) {
    failed_pages_.insert(page);
    expected_logs_.insert(log);
    probe_pages_.push_back(page);
  }

  // ---------------------------------------------------------------------------------
  // Tracker

  bool line_free(uint64_t addr) {
    for (const auto& e : entries_) {
      if (e.busy && e.addr == addr) return false;
    }
    auto it = busy_until_.find(addr);
    return it == busy_until_.end() || it->second <= cycle_;
  }

  int free_entry() {
    for (int i = 0; i < kEntries; i++) {
      if (!entries_[i].busy) return i;
    }
    return -1;
  }

  // The slot of a data line in the DRAM image of its MAC line
  uint64_t dram_slot(uint64_t data_line) {
    uint64_t index = (data_line - region_.prot_base) / 64;
    return get_bits(dram(region_.meta_base + index / 8 * 64), 64 * (index % 8), 64);
  }

  bool page_held(uint64_t page) const {
    auto it = page_hold_.find(page);
    return it != page_hold_.end() && it->second > cycle_;
  }

  uint64_t pick_page() {
    if (rng_() % 4 == 0) return hot_page_ + rng_() % 16;
    return working_[rng_() % working_.size()];
  }

  // Issues at most one counter request and one MAC request per clock
  void issue(bool more) {
    if (!mac_hold_ && !mac_queue_.empty()) {
      mac_entry_ = mac_queue_.front();
      mac_queue_.pop_front();
      Entry& entry = entries_[mac_entry_];
      mac_hold_ = true;
      if (entry.op == Op::MacWrite && entry.has_value) {
        mac_value_ = entry.value;
      } else if (entry.op == Op::MacWrite) {
        mac_value_ = (rng_() & ((uint64_t{1} << 56) - 1)) | (uint64_t(rng_() % 128) << 56);
        entry.has_value = true;
        entry.value = mac_value_;
        SlotWrite& history = slot_writes_[entry.addr];
        history.before = slots_.count(entry.addr) ? slots_[entry.addr] : dram_slot(entry.addr);
        history.presented = cycle_;
        history.taken = 0;
      }
      mac_req_ = entry;
    }
    // Requests handed back go first, except on a page held after an overflow
    if (!ctr_hold_ && !resend_.empty()) {
      for (auto it = resend_.begin(); it != resend_.end(); ++it) {
        if (page_held((entries_[*it].addr - region_.prot_base) / 4096)) continue;
        ctr_entry_ = *it;
        ctr_req_ = entries_[ctr_entry_];
        ctr_hold_ = true;
        resend_.erase(it);
        resent_++;
        break;
      }
    }
    if (!ctr_hold_ && more) {
      int e = free_entry();
      if (e < 0) return;
      uint64_t page;
      bool forced = false;
      if (!probe_pages_.empty()) {
        page = probe_pages_.front();
        forced = true;
      } else {
        page = pick_page();
        if (failed_pages_.count(page) || page_held(page)) return;
      }
      uint64_t addr = region_.prot_base + page * 4096 + (rng_() % 64) * 64;
      if (!line_free(addr)) return;
      if (forced) probe_pages_.pop_front();
      Entry& entry = entries_[e];
      entry.busy = true;
      entry.op = (!forced && rng_() % 3 != 0) ? Op::CtrInc : Op::CtrRead;
      entry.addr = addr;
      entry.expect_fail = false;
      entry.issued = cycle_;
      ctr_req_ = entry;
      ctr_entry_ = static_cast<unsigned>(e);
      ctr_hold_ = true;
      issued_++;
    }
  }

  void traffic(uint64_t count, bool replay) {
    replay_ = replay;
    uint64_t pages = region_.pages();
    working_.clear();
    for (int i = 0; i < 600; i++) working_.push_back(rng_() % pages);
    hot_page_ = rng_() % (pages - 16);
    uint64_t target = issued_ + count;
    progress_ = cycle_;
    while (issued_ < target) {
      issue(true);
      tick();
    }
    replay_ = false;
  }

  void drain(const char* what) {
    uint64_t start = cycle_;
    progress_ = cycle_;
    while ((outstanding() > 0 || ctr_hold_ || mac_hold_ || !mac_queue_.empty() || !probe_pages_.empty() ||
            !resend_.empty()) &&
           cycle_ - start < 200000) {
      issue(!probe_pages_.empty());
      tick();
    }
    check(outstanding() == 0, std::string("every request answered ") + what, cycle_);
    if (verbose_) std::printf("drained %s at cycle %llu after %llu\n", what, (unsigned long long)cycle_, (unsigned long long)(cycle_ - start));
    for (int i = 0; i < 2000; i++) tick();
  }

  // ---------------------------------------------------------------------------------
  // Scenarios

  void one_request(uint64_t page, Op op, bool fail, uint64_t addr_override = 0) {
    int e = free_entry();
    Entry& entry = entries_[e];
    entry.busy = true;
    entry.op = op;
    entry.addr = addr_override ? addr_override : region_.prot_base + page * 4096 + 64 * (rng_() % 64);
    entry.expect_fail = fail;
    if (op == Op::MacRead) {
      mac_queue_.push_back(static_cast<unsigned>(e));
    } else {
      ctr_req_ = entry;
      ctr_entry_ = static_cast<unsigned>(e);
      ctr_hold_ = true;
    }
    drain("in a directed fault case");
  }

  // Lookups of a cold page's counter line in every clock while it is fetched, verified
  // and installed. The stream stops at a random point, so the install lands in it or just
  // after it. Every lookup must be answered once with the modelled minors, and the line
  // must never be fetched a second time while its minors are on chip.
  void install_race() {
    uint64_t pages = region_.pages();
    uint64_t ans_before = ans_count_;
    for (unsigned round = 0; round < 8; round++) {
      uint64_t page = pages / 2 + 70000 + round * 131;
      uint64_t start = cycle_;
      uint64_t length = 100 + rng_() % 500;
      unsigned next = 0;
      progress_ = cycle_;
      while (cycle_ - start < length) {
        issue(false);
        if (!ctr_hold_) {
          int e = free_entry();
          for (unsigned k = 0; k < 64 && e >= 0; k++) {
            uint64_t addr = region_.prot_base + page * 4096 + ((next + k) % 64) * 64;
            if (!line_free(addr)) continue;
            Entry& entry = entries_[e];
            entry = Entry{true, rng_() % 2 ? Op::CtrInc : Op::CtrRead, addr, false, cycle_};
            ctr_req_ = entry;
            ctr_entry_ = static_cast<unsigned>(e);
            ctr_hold_ = true;
            issued_++;
            next = (next + k + 1) % 64;
            break;
          }
        }
        tick();
      }
      drain("after lookups around an install");
    }
    check(ans_count_ > ans_before, "lookups around an install answered from the fill's list", cycle_);
  }

  // Cold tampered, poisoned and replayed lines, one at a time
  void directed_faults() {
    uint64_t pages = region_.pages();
    uint64_t base = pages / 2;

    // Bit flip in a counter line
    uint64_t page_a = base + 1000;
    dram(ctr_addr(page_a))[5] ^= 0x10;
    fail_page(page_a, {3, ctr_addr(page_a)});
    probe_pages_.clear();
    one_request(page_a, Op::CtrRead, true);

    // Bit flip in a level-1 node, every page below it fails
    uint64_t page_b = base + 3000;
    uint64_t node = node_addr(1, page_b);
    dram(node)[20] ^= 0x01;
    for (uint64_t p = page_b & ~uint64_t{7}; p < (page_b & ~uint64_t{7}) + 8; p++) failed_pages_.insert(p);
    expected_logs_.insert({4, node});
    one_request(page_b, Op::CtrInc, true);

    // Two cold pages under one tampered node on consecutive requests: the second walk
    // anchors on the first one's node MSHR, both fail, and the node is logged once
    uint64_t page_f = base + 5000;
    uint64_t node_f = node_addr(1, page_f);
    dram(node_f)[9] ^= 0x40;
    for (uint64_t p = page_f & ~uint64_t{7}; p < (page_f & ~uint64_t{7}) + 8; p++) failed_pages_.insert(p);
    expected_logs_.insert({4, node_f});
    {
      uint64_t first = page_f & ~uint64_t{7};
      for (uint64_t p : {first, first + 1}) {
        int e = free_entry();
        Entry& entry = entries_[e];
        entry = Entry{true, Op::CtrRead, region_.prot_base + p * 4096, true, cycle_};
        ctr_req_ = entry;
        ctr_entry_ = static_cast<unsigned>(e);
        ctr_hold_ = true;
        while (ctr_hold_) tick();
      }
      drain("after two walks under one tampered node");
    }

    // A failing counter line must not fail its sibling: the first walk fetches the node
    // and a tampered counter line, the second anchors on that node's MSHR, and only the
    // first page fails. Once with a bit flip and once with controller poison.
    for (unsigned variant = 0; variant < 2; variant++) {
      uint64_t first = (base + 40000 + 10000 * variant) & ~uint64_t{7};
      if (variant == 0) {
        dram(ctr_addr(first))[30] ^= 0x04;
        expected_logs_.insert({3, ctr_addr(first)});
      } else {
        poison_.insert(ctr_addr(first));
        expected_logs_.insert({6, ctr_addr(first)});
      }
      failed_pages_.insert(first);
      for (uint64_t p : {first, first + 1}) {
        int e = free_entry();
        Entry& entry = entries_[e];
        entry = Entry{true, p == first ? Op::CtrRead : Op::CtrInc, region_.prot_base + p * 4096, p == first, cycle_};
        ctr_req_ = entry;
        ctr_entry_ = static_cast<unsigned>(e);
        ctr_hold_ = true;
        while (ctr_hold_) tick();
      }
      drain("after a failing counter line beside an intact one");
      one_request(first + 1, Op::CtrInc, false, region_.prot_base + (first + 1) * 4096);
    }

    // Nonzero reserved bit with a valid tag in a level-2 node
    uint64_t page_c = base + 9000;
    uint64_t node2 = node_addr(2, page_c);
    Line bad{};
    set_bits(bad, 450, 1, 1);
    set_bits(bad, 456, 56, meta_tag(key_, node2, 0, bad));
    mem_[node2] = bad;
    for (uint64_t p = page_c & ~uint64_t{63}; p < (page_c & ~uint64_t{63}) + 64; p++) failed_pages_.insert(p);
    expected_logs_.insert({4, node2});
    one_request(page_c, Op::CtrRead, true);

    // Controller poison on a counter line
    uint64_t page_d = base + 20000;
    poison_.insert(ctr_addr(page_d));
    failed_pages_.insert(page_d);
    expected_logs_.insert({6, ctr_addr(page_d)});
    one_request(page_d, Op::CtrRead, true);

    // Controller poison on a MAC line: the read fails, a written slot survives
    uint64_t page_e = base + 30000;
    uint64_t line_e = region_.prot_base + page_e * 4096;
    uint64_t mac_e = region_.mac_line_addr(line_e);
    poison_.insert(mac_e);
    expected_logs_.insert({6, mac_e});
    {
      int e = free_entry();
      entries_[e] = Entry{true, Op::MacWrite, line_e + 64, false, cycle_};
      mac_queue_.push_back(static_cast<unsigned>(e));
      drain("after a MAC write");
    }
    one_request(page_e, Op::MacRead, true, line_e);
    poison_.erase(mac_e);
    one_request(page_e, Op::MacRead, false, line_e + 64);
  }

  // SLVERR on cold counter line, node and MAC line fetches. Without poison the line is
  // logged DRAM_RDERR (class 7), and with poison as well it stays META_POISON (class 6).
  void error_responses() {
    uint64_t base = region_.pages() / 2;

    // Counter line
    uint64_t page_g = base + 12000;
    errors_.insert(ctr_addr(page_g));
    failed_pages_.insert(page_g);
    expected_logs_.insert({7, ctr_addr(page_g)});
    one_request(page_g, Op::CtrRead, true);
    errors_.erase(ctr_addr(page_g));

    // Level-1 node, every page below it fails
    uint64_t page_h = base + 14000;
    uint64_t node = node_addr(1, page_h);
    errors_.insert(node);
    for (uint64_t p = page_h & ~uint64_t{7}; p < (page_h & ~uint64_t{7}) + 8; p++) failed_pages_.insert(p);
    expected_logs_.insert({7, node});
    one_request(page_h, Op::CtrInc, true);
    errors_.erase(node);

    // MAC line, then a read of another slot once DRAM answers OKAY again
    uint64_t line_i = region_.prot_base + (base + 16000) * 4096;
    uint64_t mac_i = region_.mac_line_addr(line_i);
    errors_.insert(mac_i);
    expected_logs_.insert({7, mac_i});
    one_request(base + 16000, Op::MacRead, true, line_i);
    errors_.erase(mac_i);
    one_request(base + 16000, Op::MacRead, false, line_i + 64);

    // Counter line with both poison and SLVERR
    uint64_t page_j = base + 18000;
    poison_.insert(ctr_addr(page_j));
    errors_.insert(ctr_addr(page_j));
    failed_pages_.insert(page_j);
    expected_logs_.insert({6, ctr_addr(page_j)});
    one_request(page_j, Op::CtrRead, true);
    poison_.erase(ctr_addr(page_j));
    errors_.erase(ctr_addr(page_j));
  }

  // Re-encryption reads (entries with the top bit set) of two MAC lines of one page, whose
  // fills both come back poisoned. DRAM is clean again before the other slots of both lines
  // are read, and those reads must still fail without a second fetch (rule 10 of the
  // metadata protocol).
  void rekey_lost_slots() {
    uint64_t page = region_.pages() / 2 + 40000;
    uint64_t first = region_.prot_base + page * 4096;
    uint64_t mac_a = region_.mac_line_addr(first);
    uint64_t mac_b = region_.mac_line_addr(first + 8 * 64);
    poison_.insert(mac_a);
    poison_.insert(mac_b);
    expected_logs_.insert({6, mac_a});
    expected_logs_.insert({6, mac_b});
    rekey_read(first);
    rekey_read(first + 8 * 64);
    drain("after the poisoned fills of a re-encryption");

    poison_.erase(mac_a);
    poison_.erase(mac_b);
    uint64_t fetches = mac_fetches_;
    for (unsigned i = 1; i < 16; i++) {
      if (i != 8) rekey_read(first + i * 64);
    }
    drain("after the late reads of a re-encryption");
    check(mac_fetches_ == fetches, "no second fetch of a MAC line whose slots were lost", cycle_);
    std::printf("rekey lost slots: 2 poisoned MAC fills, 14 late reads, %llu fetches after the fills\n",
                (unsigned long long)(mac_fetches_ - fetches));
  }

  // MAC requests that meet a line in flight. Reads wait on the fill and writes merge into
  // the copy, with and without poison on the fill. Then cold reads on more MAC lines than
  // there are free MSHRs, which must all be answered through the retry list.
  void mac_request(Op op, uint64_t addr, bool fail) {
    int e = free_entry();
    entries_[e] = Entry{true, op, addr, fail, cycle_};
    mac_queue_.push_back(static_cast<unsigned>(e));
  }

  void mac_fill_wait() {
    uint64_t pages = region_.pages();
    for (bool poison : {false, true}) {
      uint64_t line = region_.prot_base + (pages / 2 + (poison ? 46000 : 45000)) * 4096;
      uint64_t mac = region_.mac_line_addr(line);
      if (poison) {
        poison_.insert(mac);
        expected_logs_.insert({6, mac});
      }
      mac_request(Op::MacRead, line, poison);
      mac_request(Op::MacWrite, line + 64, false);
      mac_request(Op::MacRead, line + 128, poison);
      mac_request(Op::MacRead, line + 64, false);
      mac_request(Op::MacRead, line + 192, poison);
      drain(poison ? "after a poisoned MAC fill with a merged write" : "after a MAC fill with a merged write");
      poison_.erase(mac);
      mac_request(Op::MacRead, line + 64, false);
      mac_request(Op::MacRead, line + 256, false);
      drain("after the read-back of a merged write");
    }

    uint64_t agains = mac_agains_;
    uint64_t first = region_.prot_base + (pages / 2 + 47000) * 4096;
    for (unsigned i = 0; i < kColdMacs; i++) mac_request(Op::MacRead, first + i * 512, false);
    drain("after cold MAC reads beyond the free MSHRs");
    std::printf("MAC fill wait: %u cold MAC lines, %llu requests handed back\n", kColdMacs,
                (unsigned long long)(mac_agains_ - agains));
  }

  void rekey_read(uint64_t addr) {
    int e = -1;
    for (int i = kEntries / 2; i < kEntries && e < 0; i++) {
      if (!entries_[i].busy) e = i;
    }
    entries_[e] = Entry{true, Op::MacRead, addr, true, cycle_};
    mac_queue_.push_back(static_cast<unsigned>(e));
  }

  // Failing walks and poisoned MAC fills at once. DRAM holds every read of a round and
  // then returns the counter lines in order, and the MAC lines one per clock from a lag
  // later, so that the MAC fills arrive while the walks decide. Every failure must come
  // out of the walker's log.
  void log_burst() {
    uint64_t pages = region_.pages();
    uint64_t walk_first = (pages / 4) & ~uint64_t{63};
    uint64_t mac_first = walk_first + 4096;
    std::set<std::pair<unsigned, uint64_t>> burst;
    size_t logs_before = logs_.size();
    unsigned mac_index = 0;

    for (unsigned round = 0; round < kBurstRounds; round++) {
      // The group's eighth page verifies its node, so each walk fetches one counter line
      uint64_t group = walk_first + 8 * round;
      one_request(group + 7, Op::CtrRead, false);

      std::vector<uint64_t> walk_lines;
      for (unsigned i = 0; i < 7; i++) {
        uint64_t page = group + i;
        dram(ctr_addr(page))[11] ^= 0x08;
        failed_pages_.insert(page);
        burst.insert({3, ctr_addr(page)});
        walk_lines.push_back(region_.prot_base + page * 4096);
      }
      std::vector<uint64_t> mac_lines;
      for (unsigned i = 0; i < kBurstMacs; i++, mac_index++) {
        uint64_t line = region_.prot_base + mac_first * 4096 + uint64_t{512} * mac_index;
        mac_lines.push_back(line);
        poison_.insert(region_.mac_line_addr(line));
        burst.insert({6, region_.mac_line_addr(line)});
      }

      burst_hold_ = true;
      burst_release_ = cycle_ + 80;
      burst_lag_ = 8 + 6 * round;
      size_t walks_sent = 0;
      size_t macs_queued = 0;
      while (walks_sent < walk_lines.size() || macs_queued < mac_lines.size() || ctr_hold_) {
        if (!ctr_hold_ && walks_sent < walk_lines.size()) {
          int e = free_entry();
          entries_[e] = Entry{true, Op::CtrRead, walk_lines[walks_sent++], true, cycle_};
          ctr_req_ = entries_[e];
          ctr_entry_ = static_cast<unsigned>(e);
          ctr_hold_ = true;
        }
        if (macs_queued < mac_lines.size()) {
          int e = free_entry();
          entries_[e] = Entry{true, Op::MacRead, mac_lines[macs_queued++], true, cycle_};
          mac_queue_.push_back(static_cast<unsigned>(e));
        }
        issue(false);
        tick();
      }
      while (cycle_ < burst_release_ + burst_lag_ + kBurstMacs + 20) {
        issue(false);
        tick();
      }
      burst_hold_ = false;
      drain("after a burst of failures");
      for (uint64_t line : mac_lines) poison_.erase(region_.mac_line_addr(line));
    }
    expected_logs_.insert(burst.begin(), burst.end());

    unsigned logged = 0;
    for (size_t i = logs_before; i < logs_.size(); i++) logged += burst.count(logs_[i]);
    check(logged == burst.size(), "every failure of the burst logged", cycle_);
    std::printf("log burst: %zu failures, %u log entries\n", burst.size(), logged);
  }

  void send_ctr(Op op, uint64_t addr, bool fail) {
    int e = free_entry();
    entries_[e] = Entry{true, op, addr, fail, cycle_};
    ctr_req_ = entries_[e];
    ctr_entry_ = static_cast<unsigned>(e);
    ctr_hold_ = true;
    issued_++;
    while (ctr_hold_) {
      issue(false);
      tick();
    }
  }

  // A failed counter line met from the retry list. Every demand walk slot is held by a cold
  // walk whose fills DRAM keeps back, and four more cold pages and then thirty reads of page X
  // wait on the retry list. Once
  // the slots free, one of them starts X's walk, a few join its list and the line fails.
  // The line must be fetched and logged once, and every read of X must fail.
  void retry_fail() {
    uint64_t base = region_.pages() / 2 + 80000;
    for (unsigned round = 0; round < 4; round++) {
      uint64_t page_x = base + 5000 * round;
      uint64_t counter_x = ctr_addr(page_x);
      watched_ = counter_x;
      if (verbose_) std::printf("round %u page %llu from cycle %llu\n", round, (unsigned long long)page_x, (unsigned long long)cycle_);
      if (round % 2 == 0) {
        dram(counter_x)[7 + round] ^= 0x20;
        expected_logs_.insert({3, counter_x});
      } else {
        poison_.insert(counter_x);
        expected_logs_.insert({6, counter_x});
      }
      failed_pages_.insert(page_x);

      burst_hold_ = true;
      burst_release_ = cycle_ + 300 + 100 * round;
      burst_lag_ = 0;
      for (unsigned k = 0; k < 2 * kDemandWalks; k++) {
        send_ctr(Op::CtrRead, region_.prot_base + (page_x + 600 * (k + 1)) * 4096, false);
      }
      for (int i = 0; i < 20; i++) tick();
      for (unsigned k = 0; k < 30; k++) send_ctr(Op::CtrRead, region_.prot_base + page_x * 4096 + 64 * k, true);
      check(cycle_ < burst_release_, "thirty reads sent while the walk slots are held", cycle_);
      while (cycle_ < burst_release_ + 20) {
        issue(false);
        tick();
      }
      burst_hold_ = false;
      drain("after reads of a failed counter line on the retry list");
      check(first_read_[counter_x] >= burst_release_, "page X's walk waited for the held walks", cycle_);
      check(reads_of_[counter_x] == 1, "failed counter line fetched once", cycle_);
      if (reads_of_[counter_x] != 1 && failed < 30) {
        std::printf("  round %u counter line %llx fetched %llu times\n", round, (unsigned long long)counter_x,
                    (unsigned long long)reads_of_[counter_x]);
      }
      poison_.erase(counter_x);
    }
    std::printf("retry fail: 4 failed counter lines, 30 reads of each sent while the walk slots were held\n");
  }

  // Streams of cold pages, stopped by the invalidation of a new build or by an internal-key
  // commit while the prefetches ahead of the last page may still wait for their pass. Once
  // either is pending no prefetch may start (a_pf_no_build in sme_mcache_pf_chk), and the
  // commit's wait for an idle cache must end.
  void stream_stops() {
    unsigned ahead = 0;
    for (unsigned round = 0; round < 12; round++) {
      uint64_t first = region_.pages() / 2 + 100000 + 64 * round;
      for (unsigned p = 0; p < 6; p++) {
        send_ctr(Op::CtrRead, region_.prot_base + (first + p) * 4096, false);
        if (p == 5) break;
        uint64_t start = cycle_;
        while (outstanding() > 0 && cycle_ - start < 5000) {
          issue(false);
          tick();
        }
      }
      for (unsigned i = 0; i < 3 * (round / 2); i++) tick();
      for (uint64_t p = first + 6; p < first + 8; p++) ahead += reads_of_.count(ctr_addr(p)) != 0;

      // The invalidation comes before the stream's last answer, and what was handed back
      // meanwhile goes again on the new build, where a never-written page reads the same
      if (round % 2 == 0) {
        invalidate();
        rebuild();
        drain("after a stream stopped by an invalidation");
        continue;
      }
      internal_pending_ = true;
      uint64_t start = cycle_;
      while ((outstanding() > 0 || top_->meta_busy) && cycle_ - start < 20000) {
        issue(false);
        tick();
      }
      check(!top_->meta_busy, "cache idle for an internal-key commit", cycle_);
      internal_pending_ = false;
      drain("after a stream stopped by an internal-key commit");
      invalidate();
      rebuild();
    }
    std::printf("stream stops: 12 streams, %u counter lines ahead fetched before the stop\n", ahead);
    check(ahead > 0, "streams prefetched the pages ahead", cycle_);
  }

  void invalidate() {
    inval_req_ = true;
    inval_done_ = false;
    uint64_t start = cycle_;
    while (!inval_done_ && cycle_ - start < 100000) tick();
    check(inval_done_, "invalidation done", cycle_);
    inval_req_ = false;
    writes_closed_ = true;
    for (int i = 0; i < 500; i++) tick();
    writes_closed_ = false;
  }

  // A new build: every counter line and node back to zero under version 0
  void rebuild() {
    for (auto it = mem_.begin(); it != mem_.end();) {
      if (is_tree_line(it->first)) it = mem_.erase(it);
      else ++it;
    }
    last_version_.clear();
    engine_written_.clear();
    minors_.clear();
    failed_pages_.clear();
    poison_.clear();
    errors_.clear();
  }

  void check_logs() {
    std::map<std::pair<unsigned, uint64_t>, unsigned> seen;
    for (const auto& entry : logs_) {
      bool allowed = expected_logs_.count(entry) != 0;
      check(allowed, "log entry names a faulty line", cycle_);
      if (!allowed && failed < 30) {
        std::printf("  log class %u line %llx\n", entry.first, (unsigned long long)entry.second);
      }
      seen[entry]++;
    }
    // Every faulty line is fetched by one walk only, so it is logged once
    for (const auto& [entry, count] : seen) {
      check(count == 1, "faulty line logged exactly once", cycle_);
      if (count != 1 && failed < 30) {
        std::printf("  log class %u line %llx logged %u times\n", entry.first, (unsigned long long)entry.second,
                    count);
      }
    }
    for (const auto& entry : expected_logs_) {
      check(seen.count(entry) != 0, "faulty line logged", cycle_);
      if (!seen.count(entry) && failed < 30) {
        std::printf("  missing log class %u line %llx\n", entry.first, (unsigned long long)entry.second);
      }
    }
    std::printf("wait lists: %llu answers from a fill, %llu handed back (%llu by the pipeline), %llu sent again\n",
                (unsigned long long)ans_count_, (unsigned long long)again_count_,
                (unsigned long long)rsp_again_count_, (unsigned long long)resent_);
    check(again_count_ == resent_, "every request handed back was sent again", cycle_);
    std::printf("seed %u: %llu requests, %llu increments, %llu metadata reads, %llu metadata writes, %u replays, "
                "%zu log entries, %llu cycles, %llu GHASH grants after %llu waiting cycles, %llu MAC list "
                "answers, %llu MAC requests handed back\n",
                seed_, (unsigned long long)issued_, (unsigned long long)counted_incs_,
                (unsigned long long)dram_reads_, (unsigned long long)dram_writes_, replays_, logs_.size(),
                (unsigned long long)cycle_, (unsigned long long)ghash_grants_, (unsigned long long)ghash_waits_,
                (unsigned long long)mac_answers_, (unsigned long long)mac_agains_);
    check(mac_answers_ > 0, "MAC reads were answered from a wait list", cycle_);
    std::printf("counter-line fetches out at once: at most %zu\n", most_counter_reads_);
    check(most_counter_reads_ == kDemandWalks, "counter-line fetches reached the demand walk slots", cycle_);
    check(ghash_waits_ > 0, "metadata GHASH requests waited behind other clients", cycle_);
  }

  unsigned seed_;
  unsigned size_sel_;
  uint64_t requests_;
  std::mt19937_64 rng_;
  Vsme_meta_tb* top_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t progress_ = 0;
  Key key_{};
  std::array<Block, 6> power_{};
  RegionMap region_;

  std::map<uint64_t, Line> mem_;
  std::map<uint64_t, uint64_t> last_version_;
  std::set<uint64_t> engine_written_;
  std::set<uint64_t> poison_;
  std::set<uint64_t> errors_;
  std::vector<Event> reads_[2];
  std::vector<Event> bresp_[2];
  std::set<unsigned> read_idx_[2];
  std::deque<std::pair<uint64_t, std::pair<Block, uint8_t>>> aes_;

  std::array<Entry, kEntries> entries_{};
  std::map<uint64_t, std::array<uint8_t, 64>> minors_;
  std::map<uint64_t, uint64_t> slots_;
  // The last write of each MAC slot, for the report of a wrong write-back
  struct SlotWrite {
    uint64_t before = 0;
    uint64_t presented = 0;
    uint64_t taken = 0;
    bool landing = false;
  };
  std::map<uint64_t, SlotWrite> slot_writes_;
  std::map<uint64_t, uint64_t> busy_until_;
  std::set<uint64_t> failed_pages_;
  std::deque<uint64_t> probe_pages_;
  std::deque<unsigned> mac_queue_;
  std::vector<uint64_t> working_;
  uint64_t hot_page_ = 0;

  bool ctr_hold_ = false;
  std::deque<unsigned> resend_;
  std::map<uint64_t, uint64_t> page_hold_;
  uint64_t ans_count_ = 0;
  uint64_t again_count_ = 0;
  uint64_t rsp_again_count_ = 0;
  uint64_t resent_ = 0;
  Entry ctr_req_;
  unsigned ctr_entry_ = 0;
  bool mac_hold_ = false;
  Entry mac_req_;
  unsigned mac_entry_ = 0;
  uint64_t mac_value_ = 0;
  uint64_t mac_answers_ = 0;
  uint64_t mac_agains_ = 0;
  bool ghash_storm_ = false;
  std::deque<uint64_t> ghash_due_[4];
  uint64_t ghash_waits_ = 0;
  uint64_t ghash_grants_ = 0;
  bool inval_req_ = false;
  bool internal_pending_ = false;
  std::map<uint64_t, uint64_t> reads_of_;
  std::map<uint64_t, uint64_t> first_read_;
  uint64_t watched_ = 0;
  std::set<unsigned> counter_reads_;
  size_t most_counter_reads_ = 0;
  bool inval_done_ = false;
  bool writes_closed_ = false;
  bool replay_ = false;
  bool burst_hold_ = false;
  uint64_t burst_release_ = 0;
  uint64_t burst_lag_ = 0;
  bool verbose_ = std::getenv("META_VERBOSE") != nullptr;
  unsigned replays_ = 0;

  uint64_t issued_ = 0;
  uint64_t mac_fetches_ = 0;
  uint64_t counted_incs_ = 0;
  uint64_t dram_reads_ = 0;
  uint64_t dram_writes_ = 0;
  std::vector<std::pair<unsigned, uint64_t>> logs_;
  std::set<std::pair<unsigned, uint64_t>> expected_logs_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  unsigned seed = 1;
  unsigned size_sel = 0;
  uint64_t requests = 20000;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = static_cast<unsigned>(std::stoul(arg.substr(6)));
    if (arg.rfind("+size=", 0) == 0) size_sel = static_cast<unsigned>(std::stoul(arg.substr(6)));
    if (arg.rfind("+requests=", 0) == 0) requests = std::stoull(arg.substr(10));
  }
  Bench bench(seed, size_sel, requests);
  bench.run();
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
