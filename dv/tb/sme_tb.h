// Top-level testbench harness for sme_top
#pragma once

#include <array>
#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <typeinfo>
#include <vector>

class Vsme_top;
class VerilatedContext;

namespace sme_tb {

using Line = std::array<uint8_t, 64>;

constexpr uint64_t kLineBytes = 64;
constexpr uint64_t kAllStrobes = ~0ull;
constexpr uint64_t kAddrMask = (1ull << 40) - 1;

inline uint64_t line_of(uint64_t addr) { return addr & ~(kLineBytes - 1) & kAddrMask; }

enum : uint8_t { BURST_FIXED = 0, BURST_INCR = 1, BURST_WRAP = 2, BURST_RSVD = 3 };
enum : uint8_t { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };
enum : uint8_t { MODE_OFF = 0, MODE_BYPASS = 1, MODE_XTS = 2, MODE_GCM = 3 };

enum : uint8_t {
  KCMD_NOP = 0,
  KCMD_LOAD_DATA = 1,
  KCMD_LOAD_TWEAK = 2,
  KCMD_COMMIT = 3,
  KCMD_COMMIT_INTERNAL = 4,
  KCMD_ZEROIZE = 5
};

enum : uint8_t {
  KSTAT_OK = 0,
  KSTAT_BAD_CMD = 1,
  KSTAT_BAD_KEYID = 2,
  KSTAT_NOT_STAGED = 3,
  KSTAT_NOT_BUILT = 4
};

enum : uint8_t {
  LOG_NONE = 0,
  LOG_PROTOCOL = 1,
  LOG_DATA_TAG = 2,
  LOG_CTR_TAG = 3,
  LOG_NODE_TAG = 4,
  LOG_DATA_POISON = 5,
  LOG_META_POISON = 6,
  LOG_DRAM_RDERR = 7,
  LOG_DRAM_WRERR = 8,
  LOG_REKEY_TAG = 9,
  LOG_REKEY_KEY = 10,
  LOG_EVICT_FAIL = 11,
  LOG_META_WRERR = 12
};

// Register offsets
enum : uint16_t {
  REG_ID = 0x000,
  REG_CTRL = 0x004,
  REG_STATUS = 0x008,
  REG_PROT_BASE_LO = 0x010,
  REG_PROT_BASE_HI = 0x014,
  REG_PROT_SIZE = 0x018,
  REG_META_BASE_LO = 0x01C,
  REG_META_BASE_HI = 0x020,
  REG_REGION_CTRL = 0x024,
  REG_LOG_STATUS = 0x040,
  REG_LOG_ADDR_LO = 0x044,
  REG_LOG_ADDR_HI = 0x048,
  REG_LOG_INFO = 0x04C,
  REG_LOG_POP = 0x050,
  REG_IRQ_STATUS = 0x060,
  REG_IRQ_ENABLE = 0x064
};

constexpr uint32_t kSmeId = 0x534D4501;

// Failure of a check: the test stops and is reported with the cycle
struct Failure : std::runtime_error {
  explicit Failure(const std::string& what) : std::runtime_error(what) {}
};

std::string strf(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string hex_line(const Line& line);

// Cache-side bursts

struct ReadBeat {
  Line data{};
  uint8_t resp = 0;
  bool last = false;
  bool poison = false;
  uint64_t cycle = 0;
};

struct Burst {
  uint64_t serial = 0;
  bool write = false;
  uint16_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 6;
  uint8_t burst = BURST_INCR;
  uint8_t lock = 0;
  uint8_t keyid = 0;

  // Writes: one entry per W beat, always len + 1 beats
  std::vector<Line> data;
  std::vector<uint64_t> strb;
  std::vector<uint8_t> poison;
  // WLAST as driven per beat; empty means only on beat len
  std::vector<uint8_t> wlast;

  // Filled in by the driver
  uint64_t addr_cycle = 0;
  std::vector<uint64_t> w_cycles;
  std::vector<ReadBeat> beats;
  uint8_t bresp = 0;
  uint64_t b_cycle = 0;
  uint64_t b_offer_cycle = 0;  // BVALID first high for this B
  uint64_t b_prior_stall = ~uint64_t{0};  // last cycle an earlier B waited for BREADY
  bool accepted = false;
  bool done = false;

  int beat_count() const { return int(len) + 1; }
  bool wlast_at(int beat) const;
  // Aligned line address of each beat under the AXI burst rules
  std::vector<uint64_t> line_addrs() const;
};

using BurstPtr = std::shared_ptr<Burst>;

class Tb;

struct Snapshot;

// AXI4 master on the cache side of the engine
class CacheDriver {
 public:
  // Valid gaps, as the chance of holding a channel idle in a cycle
  double ar_gap = 0.0;
  double aw_gap = 0.0;
  double w_gap = 0.0;
  // Backpressure, as the chance of RREADY or BREADY low in a cycle
  double r_stall = 0.0;
  double b_stall = 0.0;
  // Start W beats of a burst before its AW handshake
  bool w_early = false;

  // Handshake hooks, called in this order within a cycle: R, B, AR, AW, W
  std::function<void(Burst&)> on_ar;
  std::function<void(Burst&)> on_aw;
  std::function<void(Burst&, int beat)> on_w;
  std::function<void(Burst&, int beat)> on_r;
  std::function<void(Burst&)> on_b;
  std::function<void(Burst&)> on_done;

  BurstPtr read(uint16_t id, uint64_t addr, uint8_t len, uint8_t keyid,
                uint8_t burst = BURST_INCR);
  BurstPtr write(uint16_t id, uint64_t addr, uint8_t len, uint8_t keyid,
                 const std::vector<Line>& data,
                 const std::vector<uint64_t>& strb = {},
                 uint8_t burst = BURST_INCR);
  // Queues a burst prepared by the test (any shape, legal or not)
  BurstPtr push(BurstPtr burst);

  size_t pending() const;  // queued or running
  size_t pending_reads() const;
  size_t pending_writes() const;
  uint64_t completed() const { return completed_; }

 private:
  friend class Tb;
  void attach(Tb* tb) { tb_ = tb; }
  void edge(const Snapshot& snap);
  void drive(Vsme_top& top);
  void drop_all();

  Tb* tb_ = nullptr;
  uint64_t serial_ = 0;
  uint64_t completed_ = 0;
  std::deque<BurstPtr> ar_queue_;
  std::deque<BurstPtr> aw_queue_;
  std::deque<BurstPtr> w_queue_;  // bursts whose W beats are still to send
  int w_beat_ = 0;
  std::map<uint16_t, std::deque<BurstPtr>> reads_out_;
  std::map<uint16_t, std::deque<BurstPtr>> writes_out_;
  bool ar_valid_ = false;
  bool aw_valid_ = false;
  bool w_valid_ = false;
  bool r_ready_ = true;
  bool b_ready_ = true;
  bool b_offered_ = false;
  uint64_t b_offer_cycle_ = 0;
  uint64_t b_stall_cycle_ = ~uint64_t{0};
  uint64_t b_prior_stall_ = ~uint64_t{0};
};


// Metadata layout of the protected region, as the engine keeps it in the carve-out
struct MetaLayout {
  uint64_t prot_base = 0;
  uint64_t prot_size = 0;  // bytes, 1 to 16 GiB
  uint64_t meta_base = 0;

  uint64_t pages() const { return prot_size >> 12; }
  int node_levels() const;
  uint64_t level_nodes(int level) const;  // level 0 is the counter lines
  uint64_t level_base(int level) const;
  bool in_region(uint64_t addr) const { return addr >= prot_base && addr - prot_base < prot_size; }
  uint64_t line_index(uint64_t addr) const { return (line_of(addr) - prot_base) / kLineBytes; }
  uint64_t page_of(uint64_t addr) const { return line_index(addr) / 64; }
  uint64_t mac_line(uint64_t addr) const;
  int mac_slot(uint64_t addr) const { return int(line_index(addr) % 8); }
  uint64_t counter_line(uint64_t addr) const;
  // Node of the given level (1 and up) on the path of a data line, and the slot that holds
  // the version of the entry below it
  uint64_t node_index(uint64_t addr, int level) const;
  uint64_t node_line(uint64_t addr, int level) const;
  int node_slot(uint64_t addr, int level) const;
};

// Faults of the bus attacker, one class per injection
enum class Attack : uint8_t { DataFlip, MacFlip, CounterFlip, NodeFlip, Splice, Replay };
const char* attack_name(Attack kind);

// Lines of one data line captured for a later replay
struct Capture {
  uint64_t victim = 0;
  uint64_t cycle = 0;
  std::vector<std::pair<uint64_t, Line>> lines;  // data line, MAC line, counter line
};

struct Injection {
  uint64_t seed = 0;
  Attack kind = Attack::DataFlip;
  uint64_t addr = 0;    // stored line that was changed first
  uint64_t cycle = 0;
  uint64_t victim = 0;  // data line whose read must see the fault
  int level = 0;        // tree level of a node fault
  int bit = -1;         // flipped bit within the line, or -1
  uint64_t donor = 0;   // source line of a splice
  uint64_t captured = 0;  // cycle of the replayed copy
  // Lines as they were before the fault, so the image can be repaired
  std::vector<std::pair<uint64_t, Line>> before;
};

// Controller and DRAM on the master port

struct DramConfig {
  int read_lat_min = 60;
  int read_lat_max = 100;
  int write_lat_min = 2;
  int write_lat_max = 10;
  // Pick among due responses of different IDs at random
  bool reorder = true;
  double ar_stall = 0.0;
  double aw_stall = 0.0;
  double w_stall = 0.0;
  // Chance that a read returns RUSER poison, an error RRESP, or a write BRESP error
  double read_poison_rate = 0.0;
  double read_error_rate = 0.0;
  double write_error_rate = 0.0;
  // A line written with WUSER poison returns RUSER poison until it is rewritten
  bool keep_poison = true;
  // A write with an error response leaves the stored line unchanged
  bool error_drops_write = true;
  int max_reads = 256;
  int max_writes = 256;
};

struct DramStats {
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t read_poisons = 0;
  uint64_t read_errors = 0;
  uint64_t write_errors = 0;
  uint64_t busy_cycles = 0;  // cycles with an R or W transfer
  int max_reads_out = 0;
  int max_data_reads_out = 0;
  uint64_t cycles = 0;
  uint64_t read_occupancy = 0;  // reads outstanding, summed over cycles
};

class DramModel {
 public:
  DramConfig config;

  // Backdoor image access; lines never written read as zero
  Line peek(uint64_t addr) const;
  void poke(uint64_t addr, const Line& line, uint64_t strb = kAllStrobes);
  bool written(uint64_t addr) const;
  bool poisoned(uint64_t addr) const;
  void set_poisoned(uint64_t addr, bool poison);
  const std::map<uint64_t, Line>& image() const { return image_; }
  void clear();

  // Faults injected by the attacker on the bus
  void flip_bit(uint64_t addr, int bit);
  void flip_bits(uint64_t addr, const Line& mask);
  void splice(uint64_t from, uint64_t to);
  Line save(uint64_t addr) const { return peek(addr); }
  void restore(uint64_t addr, const Line& old) { poke(addr, old); }

  // Controller faults on every later access of one line, until cleared
  enum ReadFault : uint8_t { READ_OK = 0, READ_POISON = 1, READ_ERROR = 2 };
  void set_read_fault(uint64_t addr, ReadFault fault);
  void set_write_fault(uint64_t addr, bool fault);
  // Controller faults on the next accesses of one line
  void poison_next_read(uint64_t addr, int count = 1);
  void error_next_read(uint64_t addr, int count = 1);
  void error_next_write(uint64_t addr, int count = 1);
  // The next read of the line is answered this many cycles later than its drawn latency
  void delay_next_read(uint64_t addr, uint64_t cycles);
  // Moves the answer of a read of the line that is already out to the given cycle (it still
  // waits behind older reads of its ID); false when no such read waits
  bool set_read_due(uint64_t addr, uint64_t cycle);


  // Bus attacker on the stored image. Each call records its injection with the seed given.
  void set_layout(const MetaLayout& layout) { layout_ = layout; }
  const MetaLayout& layout() const { return layout_; }
  const Injection& flip_data(uint64_t victim, int bit, uint64_t seed);
  const Injection& flip_mac(uint64_t victim, int slot_bit, uint64_t seed);
  const Injection& flip_counter(uint64_t victim, int bit, uint64_t seed);
  const Injection& flip_node(uint64_t victim, int level, int bit, uint64_t seed);
  const Injection& splice_line(uint64_t victim, uint64_t donor, uint64_t seed);
  Capture capture(uint64_t victim) const;
  const Injection& replay(const Capture& old, uint64_t seed);
  // Writes back the lines an injection changed
  void repair(const Injection& injection);
  const std::vector<Injection>& injections() const { return injections_; }
  // Cycle of the last read or applied write of a line on the master port, 0 if none
  uint64_t last_read(uint64_t addr) const;
  uint64_t last_write(uint64_t addr) const;

  // Every write applied to the image and every read answered
  std::function<void(uint64_t addr, uint16_t id, const Line& data, uint64_t strb,
                     bool poison, uint8_t resp)>
      on_write;
  std::function<void(uint64_t addr, uint16_t id, uint8_t resp, bool poison)> on_read;
  // Every B handshake, with the line it answers
  std::function<void(uint64_t addr, uint16_t id, uint8_t resp, uint64_t cycle)> on_b;

  const DramStats& stats() const { return stats_; }
  void reset_stats() { stats_ = DramStats{}; }
  int reads_outstanding() const { return int(reads_.size()) + (r_busy_ ? 1 : 0); }
  int writes_outstanding() const;
  bool idle() const;

 private:
  friend class Tb;
  struct PendingRead {
    uint64_t seq;
    uint16_t id;
    uint64_t addr;
    uint64_t due;
    Line data;
    uint8_t resp;
    bool poison;
  };
  struct PendingB {
    uint64_t seq;
    uint16_t id;
    uint64_t addr;
    uint64_t due;
    uint8_t resp;
  };
  struct WriteAddr {
    uint16_t id;
    uint64_t addr;
    uint64_t cycle;
  };
  struct WriteBeat {
    Line data;
    uint64_t strb;
    bool poison;
    bool last;
    uint64_t cycle;
  };

  void attach(Tb* tb) { tb_ = tb; }
  void edge(const Snapshot& snap);
  void drive(Vsme_top& top);
  void drop_all();
  void commit_write();
  int take(std::map<uint64_t, int>& armed, uint64_t addr);

  Tb* tb_ = nullptr;
  std::map<uint64_t, Line> image_;
  std::set<uint64_t> poison_;
  std::map<uint64_t, int> poison_armed_;
  std::map<uint64_t, int> rderr_armed_;
  std::map<uint64_t, int> wrerr_armed_;
  std::map<uint64_t, uint64_t> delay_armed_;
  std::map<uint64_t, ReadFault> read_faults_;
  std::set<uint64_t> write_faults_;
  uint64_t seq_ = 0;
  std::deque<PendingRead> reads_;
  std::deque<WriteAddr> aw_;
  std::deque<WriteBeat> w_;
  std::deque<PendingB> bs_;
  std::map<uint64_t, int> writes_to_line_;  // AW accepted, B not yet taken
  bool r_busy_ = false;
  PendingRead r_cur_{};
  bool b_busy_ = false;
  PendingB b_cur_{};
  bool last_grant_read_ = false;
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  DramStats stats_;
  Injection& record(Attack kind, uint64_t addr, uint64_t victim, uint64_t seed);
  void save_before(Injection& injection, uint64_t addr);
  Injection& flip_stored(Attack kind, uint64_t addr, uint64_t victim, int bit, uint64_t seed);
  MetaLayout layout_;
  std::vector<Injection> injections_;
  std::map<uint64_t, uint64_t> last_read_;
  std::map<uint64_t, uint64_t> last_write_;
};

// APB4 requester for the registers

struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
  uint64_t cycle = 0;
};

class ApbDriver {
 public:
  struct Access {
    bool write;
    uint16_t addr;
    uint32_t data;
    uint8_t strb;
    std::function<void(const ApbResult&)> done;
  };
  void queue(const Access& access) { queue_.push_back(access); }
  bool busy() const { return active_ || !queue_.empty(); }

 private:
  friend class Tb;
  void edge(const Snapshot& snap);
  void drive(Vsme_top& top);
  void drop_all();
  Tb* tb_ = nullptr;
  std::deque<Access> queue_;
  bool active_ = false;
  bool enable_ = false;
  Access cur_{};
};

// Security processor on the key port

struct KeyCommand {
  uint8_t cmd = KCMD_NOP;
  uint8_t keyid = 0;
  uint8_t mode = 0;
  std::array<uint8_t, 32> key{};
  // Filled in by the driver
  uint64_t accept_cycle = 0;
  uint64_t rsp_cycle = 0;
  uint8_t status = 0xFF;
  bool accepted = false;
  bool done = false;
};

using KeyCommandPtr = std::shared_ptr<KeyCommand>;

class KeyPort {
 public:
  std::function<void(KeyCommand&)> on_accept;
  std::function<void(KeyCommand&)> on_rsp;

  KeyCommandPtr issue(uint8_t cmd, uint8_t keyid = 0, uint8_t mode = 0,
                      const std::array<uint8_t, 32>& key = {});
  bool busy() const { return !queue_.empty() || !waiting_.empty(); }

 private:
  friend class Tb;
  void edge(const Snapshot& snap);
  void drive(Vsme_top& top);
  void drop_all();
  Tb* tb_ = nullptr;
  std::deque<KeyCommandPtr> queue_;
  std::deque<KeyCommandPtr> waiting_;
  bool valid_ = false;
};

// Plusargs for the Verilator context, from main
void set_args(int argc, char** argv);

// Harness

class Tb {
 public:
  Tb(uint64_t seed, const std::string& test_name);
  ~Tb();
  Tb(const Tb&) = delete;
  Tb& operator=(const Tb&) = delete;

  Vsme_top& top() { return *top_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t seed() const { return seed_; }
  const std::string& test_name() const { return test_name_; }
  void set_test_name(const std::string& name) { test_name_ = name; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t rand(uint64_t lo, uint64_t hi);  // inclusive
  bool chance(double p);
  Line random_line();

  int num_keys() const;
  int num_trk() const;

  // Clock
  void tick(int cycles = 1);
  // Runs until pred() holds; a timeout fails the test with what and the cycle
  void run_until(const std::function<bool()>& pred, uint64_t limit, const std::string& what);
  // Runs until every driver and model is idle
  void drain(uint64_t limit = 200000);
  // Fails the test at the given cycle even if it is still running
  void set_watchdog(uint64_t cycle_limit) { watchdog_ = cycle_limit; }
  // Fails when nothing moves on any port for this many cycles with work pending
  void set_hang_limit(uint64_t cycles) { hang_limit_ = cycles; }

  // Reset: drives rst_n low, drops every outstanding transfer in the models
  void reset(int cycles = 8);
  void assert_reset();
  void release_reset();
  bool in_reset() const { return in_reset_; }
  // Waits for the engine to run (first ready after reset, at most 512 cycles)
  void wait_running();
  uint64_t run_cycle() const { return run_cycle_; }
  uint64_t release_cycle() const { return reset_release_cycle_; }
  std::vector<std::function<void()>> on_reset;
  // Called every clock the engine is out of reset, after the models have seen the handshakes
  std::vector<std::function<void(const Snapshot&)>> on_cycle;

  // Registers, blocking
  ApbResult apb_read(uint16_t addr);
  ApbResult apb_write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);

  // Key port, blocking; returns the status
  uint8_t key_cmd(uint8_t cmd, uint8_t keyid = 0, uint8_t mode = 0,
                  const std::array<uint8_t, 32>& key = {});
  // LOAD_DATA, LOAD_TWEAK (XTS) and COMMIT, each checked for OK
  void program_key(uint8_t keyid, uint8_t mode, const std::array<uint8_t, 32>& data_key,
                   const std::array<uint8_t, 32>& tweak_key = {});

  // Checks and reporting
  void check(bool cond, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
  [[noreturn]] void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  [[noreturn]] void fail_str(const std::string& msg);
  void count_check() { ++checks_; }
  uint64_t checks() const { return checks_; }
  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void measure(const std::string& name, double value);
  // A missed target does not stop the test. It fails the test once the body has ended, so the
  // checks after it still run, and only a known-issue line for that figure can waive it.
  void target_at_least(const std::string& name, double value, double target);
  void target_at_most(const std::string& name, double value, double target);
  const std::vector<std::string>& missed_targets() const { return missed_targets_; }

  CacheDriver cache;
  DramModel dram;
  ApbDriver apb;
  KeyPort keys;

  // Protocol checkers on both AXI ports, the key port and APB
  uint64_t protocol_errors() const { return protocol_errors_; }
  [[noreturn]] void protocol_error(const std::string& msg);

  // Coverage data of the run, when it was asked for. A forked run names its own file.
  void write_coverage();
  void set_coverage_file(const std::string& path) { coverage_file_ = path; }

 private:
  friend class CacheDriver;
  friend class DramModel;
  friend class ApbDriver;
  friend class KeyPort;
  struct Monitors;

  void sample(Snapshot& snap);
  void clear_outputs();
  void drive_inputs();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vsme_top> top_;
  std::unique_ptr<Monitors> monitors_;
  std::unique_ptr<Snapshot> snap_;
  std::mt19937_64 rng_;
  uint64_t seed_;
  std::string test_name_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t protocol_errors_ = 0;
  std::vector<std::string> missed_targets_;
  uint64_t watchdog_ = 2000000;
  uint64_t hang_limit_ = 20000;
  uint64_t last_activity_ = 0;
  uint64_t reset_release_cycle_ = 0;
  uint64_t run_cycle_ = 0;
  bool in_reset_ = true;
  int reset_edges_ = 0;
  bool running_ = false;
  std::string coverage_file_;

  void target(const std::string& name, double value, const char* relation, bool met, double target);
};

// Test registry, selected by +test=NAME +seed=N
using TestFn = std::function<void(Tb&)>;

// A shared test starts from a fixture, an object whose constructor programs the engine and
// builds the region. A run of several such tests builds the fixture once and forks a copy of
// the whole simulation for each of them (dv/tb/sme_tb_shared.cpp).
using FixtureMake = std::function<std::shared_ptr<void>(Tb&)>;
using FixtureBody = std::function<void(Tb&, void*)>;

struct TestInfo {
  std::string name;
  TestFn fn;
  std::vector<uint64_t> seeds;
  std::string fixture;  // empty for a test that does not share its start
  FixtureMake make;
  FixtureBody body;
};

std::vector<TestInfo>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, TestFn fn, std::vector<uint64_t> seeds);
};

// Fails at start-up when two fixture types carry one name
void register_fixture(const std::string& fixture, const std::type_info& type);

template <class Fixture>
struct SharedRegistrar {
  SharedRegistrar(const char* name, const char* fixture, void (*body)(Tb&, Fixture&), std::vector<uint64_t> seeds) {
    if (seeds.empty()) seeds.push_back(1);
    register_fixture(fixture, typeid(Fixture));
    FixtureMake make = [](Tb& tb) { return std::shared_ptr<void>(std::make_shared<Fixture>(tb)); };
    FixtureBody run = [body](Tb& tb, void* fixture_object) { body(tb, *static_cast<Fixture*>(fixture_object)); };
    TestFn fn = [make, run](Tb& tb) {
      std::shared_ptr<void> fixture_object = make(tb);
      run(tb, fixture_object.get());
    };
    test_registry().push_back({name, fn, seeds, fixture, make, run});
  }
};

}  // namespace sme_tb

// SME_TEST(name, seed, ...) defines a test run once per listed seed
#define SME_TEST(name, ...)                                                              \
  static void name(::sme_tb::Tb& tb);                                                    \
  static ::sme_tb::TestRegistrar registrar_##name(#name, name, {__VA_ARGS__});           \
  static void name(::sme_tb::Tb& tb)

// SME_SHARED_TEST(name, Fixture, var, seed, ...) defines a test that starts from a built
// Fixture, named var in its body
#define SME_SHARED_TEST(name, Fixture, var, ...)                                          \
  static void name(::sme_tb::Tb& tb, Fixture& var);                                      \
  static ::sme_tb::SharedRegistrar<Fixture> registrar_##name(#name, #Fixture, name, {__VA_ARGS__}); \
  static void name(::sme_tb::Tb& tb, Fixture& var)
