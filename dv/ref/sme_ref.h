// Sangamon-MEE transaction-level reference model
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <optional>
#include <string>
#include <vector>

namespace sme_ref {

// Sizes
constexpr unsigned kLineBytes = 64;
constexpr unsigned kAddrBits = 40;
constexpr uint64_t kAddrMask = (uint64_t{1} << kAddrBits) - 1;
constexpr unsigned kMaxKeys = 128;
constexpr unsigned kPageLines = 64;
constexpr unsigned kLogDepth = 16;
constexpr uint64_t kGiB = uint64_t{1} << 30;
constexpr uint64_t kNoCycle = ~uint64_t{0};
// A DRAM write error back at least this many cycles before its burst's B is first offered makes
// that B SLVERR, unless an earlier B waited for BREADY in between
constexpr uint64_t kWriteErrorMargin = 4;

enum class Mode : uint8_t { Off = 0, Bypass = 1, Xts = 2, Gcm = 3 };
enum class KeyCmd : uint8_t { Nop = 0, LoadData = 1, LoadTweak = 2, Commit = 3, CommitInternal = 4, Zeroize = 5 };
enum class KeyStatus : uint8_t { Ok = 0, BadCmd = 1, BadKeyId = 2, NotStaged = 3, NotBuilt = 4, InUse = 5 };
enum class BurstType : uint8_t { Fixed = 0, Incr = 1, Wrap = 2, Reserved = 3 };
enum class Resp : uint8_t { Okay = 0, ExOkay = 1, SlvErr = 2, DecErr = 3 };
enum class Refusal : uint8_t { None = 0, KeyId, Shape, Area, Lockdown };
enum class ReadFault : uint8_t { None = 0, Poison, Error };

enum class LogClass : uint8_t {
  None = 0,
  Protocol = 1,
  DataTag = 2,
  CtrTag = 3,
  NodeTag = 4,
  DataPoison = 5,
  MetaPoison = 6,
  DramRdErr = 7,
  DramWrErr = 8,
  RekeyTag = 9,
  RekeyKey = 10,
  EvictFail = 11,
  MetaWrErr = 12
};

using Line = std::array<uint8_t, kLineBytes>;
using Key = std::array<uint8_t, 32>;
using Iv = std::array<uint8_t, 12>;
using Aad = std::array<uint8_t, 16>;
using Strobe = uint64_t;  // bit k enables byte k
constexpr Strobe kAllStrobes = ~Strobe{0};

const char* name(Mode mode);
const char* name(KeyStatus status);
const char* name(Refusal refusal);
const char* name(LogClass log_class);

// Register map
namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kCtrl = 0x004;
constexpr uint32_t kStatus = 0x008;
constexpr uint32_t kProtBaseLo = 0x010;
constexpr uint32_t kProtBaseHi = 0x014;
constexpr uint32_t kProtSize = 0x018;
constexpr uint32_t kMetaBaseLo = 0x01C;
constexpr uint32_t kMetaBaseHi = 0x020;
constexpr uint32_t kRegionCtrl = 0x024;
constexpr uint32_t kLogStatus = 0x040;
constexpr uint32_t kLogAddrLo = 0x044;
constexpr uint32_t kLogAddrHi = 0x048;
constexpr uint32_t kLogInfo = 0x04C;
constexpr uint32_t kLogPop = 0x050;
constexpr uint32_t kIrqStatus = 0x060;
constexpr uint32_t kIrqEnable = 0x064;
constexpr uint32_t kStatCtrl = 0x070;
constexpr uint32_t kStatRdBypass = 0x080;
constexpr uint32_t kStatWrBypass = 0x084;
constexpr uint32_t kStatRdXts = 0x088;
constexpr uint32_t kStatWrXts = 0x08C;
constexpr uint32_t kStatRdGcm = 0x090;
constexpr uint32_t kStatWrGcm = 0x094;
constexpr uint32_t kStatMetaHit = 0x098;
constexpr uint32_t kStatMetaMiss = 0x09C;
constexpr uint32_t kStatWalks = 0x0A0;
constexpr uint32_t kStatEvictions = 0x0A4;
constexpr uint32_t kStatRekeys = 0x0A8;
constexpr uint32_t kStatPoison = 0x0AC;
constexpr uint32_t kStatSlvErr = 0x0B0;
constexpr uint32_t kStatPfIssued = 0x0B4;
constexpr uint32_t kStatPfDropped = 0x0B8;
constexpr uint32_t kStatPfUsed = 0x0BC;
constexpr uint32_t kStatErrBase = 0x0C0;  // SME_STAT_ERR_n at kStatErrBase + 4 * n, n = 1 to 12
inline constexpr uint32_t stat_err(unsigned log_class) { return kStatErrBase + 4 * log_class; }

constexpr uint32_t kIdValue = 0x534D4501;
constexpr uint32_t kCtrlCfgLock = 1u << 0;
constexpr uint32_t kCtrlLockdownEn = 1u << 1;
constexpr uint32_t kStatusRun = 1u << 0;
constexpr uint32_t kStatusRegionValid = 1u << 1;
constexpr uint32_t kStatusBuilt = 1u << 2;
constexpr uint32_t kStatusLockdown = 1u << 3;
constexpr uint32_t kStatusBuilding = 1u << 4;
constexpr uint32_t kRegionEnable = 1u << 0;
constexpr uint32_t kRegionBuild = 1u << 1;
constexpr uint32_t kInfoValid = 1u << 31;
constexpr uint32_t kIrqLog = 1u << 0;
constexpr uint32_t kIrqLogOverflow = 1u << 1;

inline uint32_t stat_err(LogClass log_class) { return kStatErrBase + 4 * static_cast<uint32_t>(log_class); }
// Statistics counters whose value depends on timing or cache size, which the model cannot predict
inline bool stat_timing(uint32_t addr) {
  return addr == kStatMetaHit || addr == kStatMetaMiss || addr == kStatWalks || addr == kStatEvictions ||
         addr == kStatPfIssued || addr == kStatPfDropped || addr == kStatPfUsed;
}
}  // namespace reg

// Line and field helpers
uint64_t get_bits(const Line& line, unsigned lsb, unsigned width);
void set_bits(Line& line, unsigned lsb, unsigned width, uint64_t value);
Line merge(const Line& old_data, const Line& new_data, Strobe strobes);
std::string hex(const Line& line);
Line line_of(uint64_t seed);  // deterministic fill for tests

// XTS, one line is one data unit, tweak = line byte address (little-endian)
Line xts_encrypt(const Key& data_key, const Key& tweak_key, uint64_t line_addr, const Line& plain);
Line xts_decrypt(const Key& data_key, const Key& tweak_key, uint64_t line_addr, const Line& cipher);

// GCM data lines. Tags are 56 bits, tag byte k in bits 8k+7 to 8k of the value.
Iv gcm_data_iv(uint32_t line_index, uint64_t major, unsigned minor);
Aad gcm_data_aad(uint64_t line_addr, unsigned keyid);
uint64_t gcm_encrypt(const Key& key, const Iv& iv, const uint8_t* aad, size_t aad_bytes, const Line* plain,
                     Line* cipher);
bool gcm_decrypt(const Key& key, const Iv& iv, const uint8_t* aad, size_t aad_bytes, const Line* cipher,
                 uint64_t tag, Line* plain);

// GCM metadata tags (counter lines and tree nodes)
Iv meta_iv(uint64_t meta_line_addr, uint64_t version);
uint64_t meta_tag(const Key& internal_key, uint64_t meta_line_addr, uint64_t version, const Line& content);
bool meta_tag_ok(const Key& internal_key, uint64_t meta_line_addr, uint64_t version, const Line& stored);
// A counter line or node as the region build writes it: zero content, tag under version 0
Line built_meta_line(const Key& internal_key, uint64_t meta_line_addr);

// Metadata line layouts
struct MacSlot {
  uint64_t tag = 0;
  unsigned keyid = 0;
  bool reserved = false;
};
struct CounterLine {
  uint64_t major = 0;
  std::array<uint8_t, kPageLines> minor{};
  uint16_t reserved = 0;
  uint64_t tag = 0;
};
struct TreeNode {
  std::array<uint64_t, 8> version{};
  uint8_t reserved = 0;
  uint64_t tag = 0;
};
MacSlot get_mac_slot(const Line& mac_line, unsigned slot);
void set_mac_slot(Line& mac_line, unsigned slot, const MacSlot& value);
Line pack(const CounterLine& counter);
CounterLine unpack_counter(const Line& line);
Line pack(const TreeNode& node);
TreeNode unpack_node(const Line& line);

// Protected region and carve-out map
enum class MetaKind : uint8_t { None = 0, Mac, Counter, Node, Unused };

struct RegionMap {
  uint64_t prot_base = 0;
  uint64_t prot_size = 0;  // bytes, 1 to 16 GiB
  uint64_t meta_base = 0;

  uint64_t pages() const { return prot_size / (kPageLines * kLineBytes); }
  unsigned node_levels() const;
  uint64_t level_nodes(unsigned level) const;  // level 0 = counter lines
  bool in_region(uint64_t addr) const;
  bool in_meta(uint64_t addr) const;  // the whole quarter-size carve-out
  uint32_t line_index(uint64_t addr) const;
  uint64_t mac_line_addr(uint64_t addr) const;
  unsigned mac_slot(uint64_t addr) const;
  uint64_t counter_line_addr(uint64_t addr) const;
  uint64_t level_base(unsigned level) const;
  uint64_t node_addr(unsigned level, uint64_t index) const;
  uint64_t meta_end() const;  // first byte past the used metadata
  // Which part of the carve-out holds this address; level is 0 for counter lines
  MetaKind meta_kind(uint64_t addr, unsigned* level = nullptr) const;
  // Data line address of MAC slot s of a MAC line
  uint64_t mac_data_line(uint64_t mac_line_addr, unsigned slot) const;
  // Page index of a counter line
  uint64_t counter_page(uint64_t counter_line_addr) const;
};

// AXI request as seen at the slave port
struct AxReq {
  uint16_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 6;
  uint8_t burst = static_cast<uint8_t>(BurstType::Incr);
  bool lock = false;
  uint8_t keyid = 0;
};
bool shape_ok(const AxReq& req);
std::vector<uint64_t> burst_lines(const AxReq& req);  // one 64-byte aligned address per beat

// Region and control registers
class Registers {
 public:
  struct Access {
    bool slverr = false;
    uint32_t rdata = 0;
    bool exact = true;  // false for a statistics counter whose value depends on timing
  };
  struct LogEntry {
    LogClass log_class = LogClass::None;
    uint64_t addr = 0;
    unsigned keyid = 0;
    bool operator<(const LogEntry& other) const;
    bool operator==(const LogEntry& other) const;
  };

  void reset();
  Access write(uint32_t addr, uint32_t data, uint8_t strb);
  Access read(uint32_t addr) const;
  // False when the queue was full and the entry was lost
  bool push_log(const LogEntry& entry);
  // Drops one entry equal to this one, wherever it sits (the engine may order entries differently)
  void drop_log(const LogEntry& entry);
  bool irq() const { return (irq_status_ & irq_enable_) != 0; }

  bool enabled() const { return enable_; }
  bool cfg_locked() const { return cfg_lock_; }
  bool lockdown_enabled() const { return lockdown_en_; }
  bool built() const { return built_; }
  bool building() const { return building_; }
  bool lockdown() const { return lockdown_; }
  void set_built(bool built) { built_ = built; }
  void set_building(bool building) { building_ = building; }
  void set_lockdown(bool lockdown) { lockdown_ = lockdown; }
  RegionMap region() const;
  bool valid_region(const RegionMap& region, unsigned size_sel) const;
  const std::deque<LogEntry>& log() const { return log_; }
  uint32_t log_lost() const { return log_lost_; }

 private:
  bool cfg_lock_ = false;
  bool lockdown_en_ = false;
  bool enable_ = false;
  bool built_ = false;
  bool building_ = false;
  bool lockdown_ = false;
  uint32_t prot_base_lo_ = 0;
  uint32_t prot_base_hi_ = 0;
  uint32_t prot_size_ = 0;
  uint32_t meta_base_lo_ = 0;
  uint32_t meta_base_hi_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  std::deque<LogEntry> log_;
  uint32_t log_lost_ = 0;
};

// Key table and key port
struct KeyEntry {
  Mode mode = Mode::Off;
  Key data{};
  Key tweak{};
};

class KeyTable {
 public:
  explicit KeyTable(unsigned num_keys = kMaxKeys) : num_keys_(num_keys) { reset(); }
  void reset();
  // Applies one accepted command and returns the status the port must give
  KeyStatus command(KeyCmd cmd, unsigned keyid, Mode mode, const Key& key, bool region_built,
                    bool building = false);
  const KeyEntry& entry(unsigned keyid) const;
  const Key& internal_key() const { return internal_; }
  unsigned num_keys() const { return num_keys_; }
  bool internal_committed_since_build() const { return internal_fresh_; }
  void mark_build() { internal_fresh_ = false; }

 private:
  unsigned num_keys_;
  std::vector<KeyEntry> entries_;
  Key staged_data_{};
  Key staged_tweak_{};
  bool data_loaded_ = false;
  bool tweak_loaded_ = false;
  Key internal_{};
  bool internal_fresh_ = false;
};

// GCM counters and MAC slots as the engine must keep them
class GcmState {
 public:
  struct Counter {
    uint64_t major = 0;
    unsigned minor = 0;
    bool zero() const { return major == 0 && minor == 0; }
  };

  void reset(const RegionMap& region);
  const RegionMap& region() const { return region_; }
  Counter counter(uint64_t addr) const;
  MacSlot slot(uint64_t addr) const;
  CounterLine counter_line(uint64_t page) const;  // tag left zero, it depends on the version
  uint64_t overflows() const { return overflows_; }

  // Next counter of a write. False when the minor would pass 63, so the page must be re-encrypted.
  bool next_counter(uint64_t addr, Counter& next) const;
  // Encrypts one line under the given counter and records counter and slot
  Line seal(uint64_t addr, unsigned keyid, const Key& key, const Counter& counter, const Line& plain);
  // Re-encryption of a page: major + 1, every minor 0. Returns the new major.
  uint64_t bump_major(uint64_t page);
  // A line that failed re-encryption: zero tag, keeps failing
  void poison_slot(uint64_t addr, const Counter& counter);
  // Sets one line's counter and slot, and records the slot in its history
  void set_line(uint64_t addr, const Counter& counter, const MacSlot& slot);
  // Sets one line's minor without touching its slot
  void set_minor(uint64_t addr, unsigned minor);
  // A slot value the engine may also write for a line, recorded in its history only
  void allow_slot(uint64_t addr, const MacSlot& slot);
  // Every slot value a line has held since the build, oldest first
  const std::vector<MacSlot>& slot_history(uint64_t addr) const;

 private:
  RegionMap region_;
  std::map<uint64_t, uint64_t> major_;  // page index -> major
  std::map<uint64_t, uint8_t> minor_;   // line address -> minor
  std::map<uint64_t, MacSlot> slots_;   // line address -> slot
  std::map<uint64_t, std::vector<MacSlot>> slot_history_;
  uint64_t overflows_ = 0;
};

// Opens one GCM data line: checks slot key ID, reserved bit and tag, or returns zeros for a
// zero counter. Returns the failure class or None.
LogClass gcm_open(const RegionMap& region, uint64_t addr, unsigned keyid, const Key& key,
                  const GcmState::Counter& counter, const MacSlot& slot, const Line& cipher, Line& plain);

// Log class of a failed metadata fetch. Poison wins when an error response comes with it.
LogClass meta_fetch_class(bool poison, bool error);

// (key, IV) uniqueness monitor
class IvMonitor {
 public:
  // Returns false if this pair was seen before
  bool use(const Key& key, const Iv& iv);
  size_t size() const { return seen_.size(); }

 private:
  std::map<std::pair<Key, Iv>, uint64_t> seen_;
};

// Statistics counters. Line counts per mode, POISON, SLVERR, REKEYS and ERR_n are predicted
// exactly. Only the sum of META_HIT and META_MISS is known, and WALKS and EVICTIONS depend on
// timing, so reads of those come back marked inexact.
class Stats {
 public:
  void clear() { *this = Stats{}; }
  static bool mapped(uint32_t addr);
  Registers::Access read(uint32_t addr) const;

  void line(bool write, Mode mode);
  void meta_lookup(unsigned count = 1) { meta_lookups_ += count; }
  void rekey() { rekeys_++; }
  void read_beat(Resp resp, bool poison);
  void b_response(Resp resp);
  void failure(LogClass log_class);

  uint32_t lines(bool write, Mode mode) const { return (write ? writes_ : reads_)[static_cast<unsigned>(mode) & 3]; }
  uint32_t meta_lookups() const { return meta_lookups_; }
  uint32_t rekeys() const { return rekeys_; }
  uint32_t poison() const { return poison_; }
  uint32_t slverr() const { return slverr_; }
  uint32_t failures(LogClass log_class) const { return failures_[static_cast<unsigned>(log_class) & 15]; }
  // Any GCM line since the last clear, so metadata counters may have moved
  bool gcm_seen() const { return gcm_seen_; }

 private:
  std::array<uint32_t, 4> reads_{};
  std::array<uint32_t, 4> writes_{};
  uint32_t meta_lookups_ = 0;
  uint32_t rekeys_ = 0;
  uint32_t poison_ = 0;
  uint32_t slverr_ = 0;
  std::array<uint32_t, 16> failures_{};
  bool gcm_seen_ = false;
};

// Slave-port transaction model. Feed it the handshakes in the order they happen. Within one
// clock, give R and B beats first, then AR and AW, then W, then key-port commands.
class Model {
 public:
  struct DramLine {
    Line data{};
    bool poison = false;
    // GCM lines only: the counter and MAC slot that went with this ciphertext
    bool gcm = false;
    uint64_t major = 0;
    unsigned minor = 0;
    MacSlot slot;
    // Written by a re-encryption, before any later write of the line
    bool rekey = false;
  };
  struct ReadBeat {
    std::vector<Line> candidates;  // allowed plaintexts, empty for a failed or refused line
    Resp resp = Resp::Okay;
    bool poison = false;
    bool last = false;
    uint64_t line_addr = 0;
  };

  explicit Model(unsigned num_keys = kMaxKeys);
  void reset();

  // Key port: call at the command handshake, compare the response with the return value
  KeyStatus key_command(KeyCmd cmd, unsigned keyid, Mode mode, const Key& key);
  const KeyTable& keys() const { return keys_; }

  // APB
  Registers::Access apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  Registers::Access apb_read(uint32_t addr) const;
  const Registers& regs() const { return regs_; }
  bool irq() const { return regs_.irq(); }
  const Stats& stats() const { return stats_; }

  // DRAM behaviour that the harness's controller model also follows
  void set_dram_init(std::function<Line(uint64_t)> init) { dram_init_ = std::move(init); }
  void set_read_fault(uint64_t line_addr, ReadFault fault);
  void set_write_fault(uint64_t line_addr, bool fault);
  void set_stored_poison_fails_read(bool on) { stored_poison_fails_ = on; }
  void set_write_fault_keeps_old(bool on) { write_fault_keeps_old_ = on; }

  // Slave-port checks
  Refusal check(const AxReq& req) const;

  // Handshakes
  void accept_read(const AxReq& req);
  void accept_write(const AxReq& req);
  void write_beat(const Line& data, Strobe strobes, bool last, bool poison);

  // Response checks: empty string when the beat matches
  std::string check_read_beat(uint16_t id, const Line& data, Resp resp, bool poison, bool last);
  // offer_cycle is the cycle in which BVALID of this B first rose. Without it, a burst with a DRAM
  // write error may get either response.
  std::string check_b(uint16_t id, Resp resp, uint64_t offer_cycle = kNoCycle, uint64_t stall_cycle = kNoCycle);
  // The controller's error response to a write of this data line came back at the master port
  void write_error_back(uint64_t line_addr, uint64_t cycle);
  void set_write_error_margin(uint64_t cycles) { write_error_margin_ = cycles; }

  // Anything still expected at the end of a test
  size_t reads_pending() const;
  size_t writes_pending() const;
  std::string pending_summary() const;

  // Expected DRAM image of every line the model knows (written or read)
  std::map<uint64_t, DramLine> dram_image() const;
  // Lines whose contents the model cannot predict (a faulted DRAM write)
  // The carve-out of a built region counts as unknown here, its writes are checked as they happen
  bool dram_unknown(uint64_t line_addr) const;
  void reset_dram();
  // The test knows the controller holds no write (drained before a reset)
  void dram_quiet();
  // The ciphertext the model expects for one line right now
  DramLine dram_line(uint64_t line_addr) const;
  // Direct preload, for tests that set DRAM contents behind the engine
  void preload(uint64_t line_addr, const Line& data, bool poison = false);

  // Expected error log, as a multiset (order between concurrent events is free)
  std::vector<Registers::LogEntry> log_expected() const;
  void log_popped(const Registers::LogEntry& entry);
  std::string compare_log(const std::vector<Registers::LogEntry>& seen) const;

  // Region build. SME_REGION_CTRL.BUILD starts it through apb_write; the test ends it once the
  // engine shows BUILT. build_region() does both at once.
  bool build_region();
  void finish_build();
  bool building() const { return regs_.building(); }
  const GcmState& gcm() const { return gcm_; }

  // Every DRAM write of a GCM data line the engine owes, in order per line
  struct DataWrite {
    uint64_t line_addr = 0;
    Line cipher{};
    bool encrypted = false;  // false for the constant line of a failed re-encryption
    unsigned keyid = 0;
    Key key{};
    Iv iv{};
    bool poison = false;
    Line plain{};
    DramLine prior;  // the line as it stood before this write
    bool rekey = false;  // written by a re-encryption, so it cannot move past another one
  };
  bool take_data_write(uint64_t line_addr, DataWrite& write);
  size_t data_writes_owed() const;

  // A write to a page under re-encryption that has not taken its counter is held and runs after
  // the re-encryption, and one that has runs before, which the ports cannot show. Such writes
  // stay unsettled until the line's next DRAM write tells which side each one fell on. Call this
  // with every DRAM write of a GCM data line before take_data_write. It returns false when the
  // line had nothing unsettled or the data matches neither side; take_data_write then settles
  // the line in the order of the W beats.
  bool settle_data_write(uint64_t line_addr, const Line& cipher);
  // For a failed match: which plaintext of the page, under which counter, the data decrypts to
  bool floating(uint64_t line_addr) const { return floating_.count(line_addr) != 0; }
  std::string explain_float_write(uint64_t line_addr, const Line& cipher) const;
  size_t lines_unsettled() const { return floating_.size(); }
  uint64_t rekeys() const { return stats_.rekeys(); }

  // Directed metadata failure: the next accepted line of this address fails with this class,
  // logged at the metadata line (the test knows the engine must fetch it)
  void expect_meta_failure(uint64_t line_addr, LogClass log_class, uint64_t meta_line_addr);
  // The same for a group of lines behind one failed fetch, which is logged once for the group
  void expect_meta_failure_once(uint64_t line_addr, LogClass log_class, uint64_t meta_line_addr);
  // The next re-encryption that fetches this MAC line gets it poisoned, or an error response, or both
  void expect_rekey_mac_poison(uint64_t mac_line_addr) { expect_rekey_mac_fault(mac_line_addr, true, false); }
  void expect_rekey_mac_fault(uint64_t mac_line_addr, bool poison, bool error);
  // The next re-encryption write of this line gets an error response, and DRAM keeps the old line
  void expect_rekey_write_error(uint64_t line_addr);
  // The controller answered a write-back of this counter or MAC line with an error response. What
  // the data lines under it read from then on is left open, so a read of one may also fail.
  // The design logs a metadata write error as META_WRERR.
  void meta_write_error(uint64_t meta_line_addr, LogClass log_class = LogClass::MetaWrErr);
  // A tag failure at a data line under such a metadata line, or at the metadata line itself, is
  // counted and accepted as the log entry of such a read
  bool accept_open_entry(const Registers::LogEntry& entry);
  // Changes a stored line behind the engine and keeps its counter and slot
  void tamper(uint64_t line_addr, const Line& data);
  // Changes a stored line's MAC slot behind the engine, as the attacker does to its MAC line
  void tamper_slot(uint64_t line_addr, const MacSlot& slot);

 private:
  struct Snapshot {
    Refusal refusal = Refusal::None;
    Mode mode = Mode::Off;
    KeyEntry key;
  };
  struct MetaFailure {
    LogClass log_class = LogClass::None;
    uint64_t meta_line_addr = 0;
    bool once = false;
  };
  void log_meta_failure(const MetaFailure& failure);
  std::set<uint64_t> meta_logged_once_;
  struct ReadLine {
    uint64_t line_addr = 0;
    uint64_t seq_at_accept = 0;
    bool last = false;
    Snapshot state;
    unsigned keyid = 0;
    MetaFailure meta;
  };
  struct WriteBurst {
    AxReq req;
    Snapshot state;
    std::vector<uint64_t> lines;
    unsigned beats = 0;
    bool wlast_bad = false;
    bool failed = false;
    bool failed_unknown = false;
    bool write_fault = false;
    std::vector<uint64_t> errors_owed;  // faulted lines whose error response has not come back
    uint64_t error_back = kNoCycle;     // cycle of the first error response that came back
  };
  struct History {
    uint64_t base_seq = 0;
    std::deque<DramLine> versions;  // versions[i] holds seq base_seq + i
    unsigned readers = 0;
  };

  Snapshot snapshot(const AxReq& req) const;
  History& history(uint64_t line_addr);
  const DramLine& current(uint64_t line_addr);
  void store(uint64_t line_addr, const DramLine& value);
  // A line of a page under re-encryption with writes that may fall on either side of it
  struct FloatWrite {
    Line plain{};
    unsigned keyid = 0;
    Key key{};
    bool poison = false;
    bool may_precede = false;  // in flight while the hold could still let it go first
    bool queued_at_open = false;  // W beat before the overflowing one
  };
  struct FloatLine {
    uint64_t old_major = 0;
    uint64_t new_major = 0;
    DramLine base;  // the line before its first unsettled write
    unsigned base_keyid = 0;
    Key base_key{};
    Line base_plain{};
    LogClass base_fail = LogClass::None;
    std::vector<FloatWrite> writes;
    size_t ahead = 0;  // writes already seen at DRAM ahead of the re-encryption
    bool write_error = false;  // the re-encryption write of the line gets an error response
  };

  void apply_write_line(WriteBurst& burst, unsigned beat, const Line& data, Strobe strobes, bool poison);
  void rekey_page(uint64_t line_addr, unsigned keyid, const KeyEntry& key, const Line& plain, bool poison,
                  const WriteBurst* burst);
  DramLine seal_line(uint64_t line_addr, unsigned keyid, const Key& key, const GcmState::Counter& counter,
                     const Line& plain, bool poison) const;
  struct Rekeyed {
    DramLine line;
    LogClass fail = LogClass::None;
    unsigned keyid = 0;
    Key key{};
    Line plain{};
  };
  Rekeyed rekey_outcome(uint64_t line_addr, const FloatLine& line) const;
  DramLine kept_after_write_error(uint64_t line_addr, const FloatLine& line, const DramLine& written) const;
  static LogClass fetch_fail(ReadFault fault);
  void float_ahead(uint64_t line_addr, FloatLine& line);
  void settle_line(uint64_t line_addr, size_t ahead);
  bool start_build();
  void owe_data_write(uint64_t line_addr, const Line& cipher, unsigned keyid, const Key& key,
                      const GcmState::Counter& counter, bool encrypted, bool poison, const Line& plain);
  MetaFailure take_meta_failure(uint64_t line_addr);
  void log(LogClass log_class, uint64_t addr, unsigned keyid);
  ReadFault read_fault(uint64_t line_addr, const DramLine& stored) const;
  Line decrypt_for(const ReadLine& line, const DramLine& stored, LogClass& fail) const;

  KeyTable keys_;
  Registers regs_;
  Stats stats_;
  GcmState gcm_;
  std::function<Line(uint64_t)> dram_init_;
  std::map<uint64_t, History> lines_;
  std::map<uint64_t, ReadFault> read_faults_;
  std::map<uint64_t, bool> write_faults_;
  std::map<uint64_t, bool> unknown_;
  std::set<uint64_t> recent_writes_;
  bool stored_poison_fails_ = true;
  bool write_fault_keeps_old_ = true;
  struct EarlyBeat {
    Line data;
    Strobe strobes;
    bool last;
    bool poison;
  };
  std::map<uint16_t, std::deque<ReadLine>> reads_;
  std::deque<std::shared_ptr<WriteBurst>> w_queue_;  // bursts still taking W beats, in AW order
  std::deque<EarlyBeat> early_beats_;
  std::map<uint16_t, std::deque<std::shared_ptr<WriteBurst>>> b_queue_;
  std::deque<std::shared_ptr<WriteBurst>> write_errors_out_;  // in W beat order
  uint64_t write_error_margin_ = kWriteErrorMargin;
  std::multiset<Registers::LogEntry> log_expected_;
  std::map<uint64_t, std::deque<DataWrite>> data_writes_;
  std::map<uint64_t, MetaFailure> meta_failures_;
  std::map<uint64_t, LogClass> rekey_mac_faults_;
  std::set<uint64_t> rekey_write_errors_;
  std::set<uint64_t> meta_write_errors_;  // counter and MAC lines whose write-back failed
  std::set<uint64_t> open_lines_;         // data lines under them
  std::map<uint64_t, FloatLine> floating_;
  std::map<uint64_t, const WriteBurst*> holds_;  // page -> overflowing burst still without its B
  std::vector<std::pair<uint64_t, uint64_t>> meta_ranges_;  // carve-outs of the builds so far
};

}  // namespace sme_ref
