// Bad and noisy input end to end: malformed requests, controller poison, tag failures, a
// hammered line and resets in the middle of a walk or a re-encryption
#include <memory>

#include "g_common.h"
#include "sme_tb_port.h"

using namespace sme_tb;
using namespace g_tests;

namespace {

constexpr uint8_t kOffKey = 3;
constexpr uint8_t kZeroizedKey = 6;
constexpr unsigned kDramClassMeta = 1;
constexpr unsigned kDramClassRekey = 3;

// One 1 GiB region at 1 GiB, bypass and XTS pages below it, and a GCM key ID, with traffic of
// all three modes on pages of their own
struct Noisy {
  Tb& tb;
  Bench bench;
  Region region;
  Traffic traffic;

  explicit Noisy(Tb& noisy_tb) : tb(noisy_tb), bench(noisy_tb), traffic(noisy_tb) {
    bench.settle_rekey_writes();
    tb.set_watchdog(tb.cycle() + 6000000);
    tb.set_hang_limit(100000);
    program_plain_keys(bench, tb.seed());
    build_region(bench, region, tb.seed());
    commit_gcm(bench, kGcmKey, 500 + tb.seed());
    traffic.keyids = {kBypassKey, kXtsKey, kGcmKey};
    for (uint64_t page = 0; page < 4; page++) {
      traffic.pages[kBypassKey].push_back(kPlainBase + page * kPageBytes);
      traffic.pages[kXtsKey].push_back(kPlainBase + (4 + page) * kPageBytes);
      traffic.pages[kGcmKey].push_back(region.page(page));
    }
    noisy_ports(tb, 0.2);
  }

  // Keeps up to max_out bursts queued or running until count more have been issued
  void run(int count, size_t max_out = 24) {
    for (int issued = 0; issued < count;) {
      while (issued < count && tb.cache.pending() < max_out) {
        traffic.issue();
        issued++;
      }
      tb.tick();
    }
  }

  void finish(const MetaActivity& activity) {
    bench.score.finish(800000);
    tb.tick(100);
    check_stats(bench, activity, "at the end");
    bench.score.check_log();
    bench.monitor.finish();
  }

  // The last step of every test
  void report() { report_stats(bench); }
};

BurstPtr shaped(Tb& tb, bool write, uint64_t addr, uint8_t len, uint8_t keyid, uint8_t burst_type = BURST_INCR,
                uint8_t size = 6, uint8_t lock = 0) {
  auto burst = std::make_shared<Burst>();
  burst->write = write;
  burst->id = uint16_t(tb.rand(0, 7));
  burst->addr = addr;
  burst->len = len;
  burst->keyid = keyid;
  burst->burst = burst_type;
  burst->size = size;
  burst->lock = lock;
  if (write) {
    burst->data = random_lines(tb, len + 1);
    burst->strb.assign(size_t(len) + 1, kAllStrobes);
  }
  return burst;
}

// A WLAST that disagrees with AxLEN: early on one beat, or missing
void spoil_wlast(Tb& tb, Burst& burst) {
  burst.wlast.assign(size_t(burst.len) + 1, 0);
  if (burst.len > 0 && tb.chance(0.7)) burst.wlast[tb.rand(0, burst.len - 1)] = 1;
}

// One request of every refused kind, each a read or a write at random
BurstPtr malformed(Noisy& noisy, unsigned kind) {
  Tb& tb = noisy.tb;
  const Region& region = noisy.region;
  bool write = tb.chance(0.5);
  uint64_t plain = kPlainBase + tb.rand(0, 7) * kPageBytes;
  uint64_t protected_page = region.page(tb.rand(0, 3));
  uint8_t key = tb.chance(0.5) ? kBypassKey : kXtsKey;
  switch (kind) {
    case 0:
      return shaped(tb, write, plain, uint8_t(tb.rand(0, 7)), kOffKey);
    case 1:
      return shaped(tb, write, plain, uint8_t(tb.rand(0, 7)), kZeroizedKey);
    case 2: {
      // key ID at or above NUM_KEYS where the build has fewer than 128
      uint8_t keyid = tb.num_keys() < 128 ? uint8_t(tb.rand(tb.num_keys(), 127)) : kOffKey;
      return shaped(tb, write, plain, 1, keyid);
    }
    case 3:
      return shaped(tb, write, plain, uint8_t(tb.rand(0, 3)), key, BURST_FIXED);
    case 4:
      return shaped(tb, write, protected_page, 1, kGcmKey, BURST_RSVD);
    case 5: {
      static const uint8_t sizes[] = {0, 2, 5, 7};
      return shaped(tb, write, plain, uint8_t(tb.rand(0, 3)), key, BURST_INCR, sizes[tb.rand(0, 3)]);
    }
    case 6:
      return shaped(tb, write, tb.chance(0.5) ? plain : protected_page, 0, tb.chance(0.5) ? key : kGcmKey,
                    BURST_INCR, 6, 1);
    case 7: {
      // INCR over a 4 KiB boundary, aligned or not
      uint8_t len = uint8_t(tb.rand(1, 15));
      uint64_t addr = plain + kPageBytes - 64 * tb.rand(1, len);
      if (tb.chance(0.3)) addr += tb.rand(1, 63);
      return shaped(tb, write, addr, len, key);
    }
    case 8: {
      uint8_t len = uint8_t(tb.rand(1, 15));
      return shaped(tb, write, protected_page + kPageBytes - 64 * tb.rand(1, len), len, kGcmKey);
    }
    case 9: {
      static const uint8_t lengths[] = {0, 2, 4, 5, 6, 8, 31, 63};
      return shaped(tb, write, plain, lengths[tb.rand(0, 7)], key, BURST_WRAP);
    }
    case 10:
      return shaped(tb, write, protected_page + 0x100 + tb.rand(1, 63), 3, kGcmKey, BURST_WRAP);
    case 11:
      return shaped(tb, write, region.meta() + tb.rand(0, 4095) * 64, 0, key);
    case 12:
      return shaped(tb, write, region.meta() + region.size() / 4 - 64, 0, kGcmKey);
    case 13:
      return shaped(tb, write, plain, uint8_t(tb.rand(0, 7)), kGcmKey);
    case 14:
      return shaped(tb, write, protected_page + tb.rand(0, 7) * 64, uint8_t(tb.rand(0, 7)), key);
    case 15: {
      // refused and with a bad WLAST as well: refused only
      BurstPtr burst = shaped(tb, true, plain, uint8_t(tb.rand(1, 7)), kOffKey);
      spoil_wlast(tb, *burst);
      return burst;
    }
    default: {
      // a legal burst of any mode whose WLAST disagrees
      BurstPtr burst = noisy.traffic.make(true);
      spoil_wlast(tb, *burst);
      return burst;
    }
  }
}
constexpr unsigned kMalformedKinds = 17;

// Watches the master port for an AR of one DRAM ID class
struct ArWatch {
  std::shared_ptr<uint64_t> cycle = std::make_shared<uint64_t>(0);

  ArWatch(Tb& tb, unsigned id_class) {
    auto seen = cycle;
    tb.on_cycle.push_back([seen, id_class](const Snapshot& snap) {
      if (snap.m.ar.fire() && (snap.m.ar.id >> 7) == id_class && *seen == 0) *seen = snap.cycle;
    });
  }
  bool seen() const { return *cycle != 0; }
};

// Requests waiting in reset, so they are presented from the first cycle the engine runs: a read
// and a write of the former GCM key ID and a bypass read, all refused because keys are gone
void reset_with_first_cycle_access(Noisy& noisy, int cycles) {
  Tb& tb = noisy.tb;
  tb.assert_reset();
  noisy_ports(tb, 0);
  tb.tick(cycles);
  BurstPtr read = tb.cache.read(0x20, noisy.region.page(0), 1, kGcmKey);
  BurstPtr write = tb.cache.write(0x21, noisy.region.page(1), 0, kGcmKey, {tb.random_line()});
  BurstPtr plain = tb.cache.read(0x22, kPlainBase, 3, kBypassKey);
  tb.release_reset();
  tb.wait_running();
  tb.drain();
  tb.check(read->done && write->done && plain->done, "first-cycle bursts did not finish");
  tb.note("first AR at +%lld, first AW at +%lld cycles from the first ready",
          static_cast<long long>(read->addr_cycle - tb.run_cycle()),
          static_cast<long long>(write->addr_cycle - tb.run_cycle()));
  noisy_ports(tb, 0.2);

  // the scoreboard has checked each of them against the model; after reset only their SLVERR
  // responses may have been counted, and the log is empty
  check_stats(noisy.bench, MetaActivity{}, "after the reset");
  noisy.bench.score.check_log();
  noisy.bench.score.read_reg(REG_STATUS);
  noisy.bench.score.read_reg(REG_REGION_CTRL);
}

// Plain traffic after a reset with a few failing lines, so the counters and log start again
void after_reset_traffic(Noisy& noisy) {
  Tb& tb = noisy.tb;
  program_plain_keys(noisy.bench, tb.seed() + 7);
  tb.key_cmd(KCMD_LOAD_DATA, 0, 0, make_key(77));
  uint8_t status = tb.key_cmd(KCMD_COMMIT, kGcmKey, MODE_GCM);
  tb.check(status == KSTAT_NOT_BUILT, "GCM COMMIT after the reset answered %u, expected NOT_BUILT", status);

  noisy.bench.score.set_read_fault(kPlainBase + 0x40, sme_ref::ReadFault::Poison);
  noisy.bench.score.set_read_fault(kPlainBase + 4 * kPageBytes + 0x80, sme_ref::ReadFault::Error);
  noisy.traffic.keyids = {kBypassKey, kXtsKey};
  noisy.run(200);
  tb.cache.read(0x23, kPlainBase, 3, kBypassKey);
  tb.cache.read(0x24, kPlainBase + 4 * kPageBytes, 3, kXtsKey);
  noisy.finish(MetaActivity{});
}

}  // namespace

// Malformed requests of every refused kind and WLAST errors mixed into legal traffic of all three
// modes, then lockdown after a tag failure, with GCM bursts refused from then on
SME_SHARED_TEST(g_noisy_refusals, Noisy, noisy, 1, 2) {
  noisy.bench.score.program_key(kZeroizedKey, MODE_XTS, make_key(60), make_key(61));
  tb.key_cmd(KCMD_ZEROIZE, kZeroizedKey);

  for (int round = 0; round < 3; round++) {
    for (int burst = 0; burst < 150; burst++) {
      while (tb.cache.pending() >= 24) tb.tick();
      if (tb.chance(0.35))
        tb.cache.push(malformed(noisy, unsigned(tb.rand(0, kMalformedKinds - 1))));
      else
        noisy.traffic.issue();
    }
    noisy.bench.score.check_log();
  }
  for (unsigned kind = 0; kind < kMalformedKinds; kind++) tb.cache.push(malformed(noisy, kind));
  noisy.bench.score.finish(800000);

  // DATA_TAG with LOCKDOWN_EN: GCM bursts are refused from then on, the other modes go on
  noisy.bench.score.write_reg(REG_CTRL, 2);
  uint64_t victim = noisy.region.page(2) + 0x140;
  tb.cache.write(1, victim, 0, kGcmKey, {tb.random_line()});
  tb.drain();
  tb.dram.flip_bit(victim, int(tb.rand(0, 511)));
  noisy.bench.model.tamper(victim, tb.dram.peek(victim));
  tb.cache.read(1, victim, 0, kGcmKey);
  tb.drain();
  tb.tick(64);
  noisy.bench.score.read_reg(REG_STATUS);
  tb.check(noisy.bench.model.regs().lockdown(), "the tag failure did not lock down the model");
  for (int burst = 0; burst < 150; burst++) {
    while (tb.cache.pending() >= 24) tb.tick();
    if (tb.chance(0.35))
      tb.cache.push(malformed(noisy, unsigned(tb.rand(0, kMalformedKinds - 1))));
    else
      noisy.traffic.issue();
  }

  MetaActivity activity;
  activity.walks = true;
  noisy.finish(activity);
  const sme_ref::Stats& stats = noisy.bench.model.stats();
  tb.check(stats.failures(sme_ref::LogClass::Protocol) > 0 && stats.slverr() > 100,
           "the stimulus made %u WLAST errors and %u SLVERR responses",
           stats.failures(sme_ref::LogClass::Protocol), stats.slverr());
  noisy.report();
}

// Controller poison and error responses on data lines of all three modes and on counter lines and
// nodes, beside data, counter and node tag failures, each in its own log class
SME_SHARED_TEST(g_noisy_poison, Noisy, noisy, 1) {
  sme_ref::Model& model = noisy.bench.model;
  const sme_ref::RegionMap map = noisy.bench.monitor.region();

  // every line written first, so no GCM line reads as never written
  for (auto& [keyid, pages] : noisy.traffic.pages)
    for (uint64_t page : pages) tb.cache.write(uint16_t(keyid), page, 63, keyid, random_lines(tb, 64));
  noisy.bench.score.finish(800000);
  clear_stats(noisy.bench);

  // data lines: poison and error responses, and lines stored with WUSER poison. The log is read
  // every few bursts so that it never overflows, because after an overflow which entries were
  // kept depends on the order of the failures.
  for (auto& [keyid, pages] : noisy.traffic.pages)
    for (uint64_t page : pages)
      for (uint64_t line = 0; line < 64; line++) {
        if (tb.chance(0.02)) noisy.bench.score.set_read_fault(page + line * 64, sme_ref::ReadFault::Poison);
        else if (tb.chance(0.01)) noisy.bench.score.set_read_fault(page + line * 64, sme_ref::ReadFault::Error);
      }
  for (uint8_t keyid : noisy.traffic.keyids) {
    BurstPtr burst = shaped(tb, true, noisy.traffic.pages[keyid][3] + 0x800, 3, keyid);
    burst->poison.assign(4, 0);
    burst->poison[tb.rand(0, 3)] = 1;
    tb.cache.push(burst);
    tb.cache.read(9, burst->addr, 3, keyid);
    noisy.bench.score.check_log();
  }
  for (int round = 0; round < 60; round++) {
    noisy.run(4, 8);
    noisy.bench.score.check_log();
  }

  // metadata of pages nobody touched since the build, far apart so that no walk shares them
  auto cold_line = [&](int index) { return noisy.region.page(20000 + 4096 * uint64_t(index)) + 64 * tb.rand(0, 63); };
  uint64_t line = cold_line(0);
  uint64_t counter = map.counter_line_addr(line);
  tb.dram.poison_next_read(counter);
  model.expect_meta_failure(line, sme_ref::LogClass::MetaPoison, counter);
  tb.cache.read(2, line, 0, kGcmKey);
  tb.drain();
  tb.cache.read(2, line, 0, kGcmKey);

  line = cold_line(1);
  uint64_t node = map.node_addr(1, map.line_index(line) / 64 / 8);
  tb.dram.poison_next_read(node);
  model.expect_meta_failure(line, sme_ref::LogClass::MetaPoison, node);
  tb.cache.read(3, line, 0, kGcmKey);
  tb.drain();

  line = cold_line(2);
  counter = map.counter_line_addr(line);
  tb.dram.poison_next_read(counter);
  model.expect_meta_failure(line, sme_ref::LogClass::MetaPoison, counter);
  tb.cache.write(4, line, 0, kGcmKey, {tb.random_line()});
  tb.drain();
  tb.cache.read(4, line, 0, kGcmKey);
  tb.drain();

  // tag failures: a flipped tag bit of a counter line and of a level-1 node, and a flipped data bit
  line = cold_line(3);
  counter = map.counter_line_addr(line);
  Line saved = tb.dram.peek(counter);
  tb.dram.flip_bit(counter, int(tb.rand(456, 511)));
  model.expect_meta_failure(line, sme_ref::LogClass::CtrTag, counter);
  tb.cache.read(5, line, 0, kGcmKey);
  tb.drain();
  tb.dram.poke(counter, saved);
  tb.cache.read(5, line, 0, kGcmKey);

  line = cold_line(4);
  node = map.node_addr(1, map.line_index(line) / 64 / 8);
  saved = tb.dram.peek(node);
  tb.dram.flip_bit(node, int(tb.rand(456, 511)));
  model.expect_meta_failure(line, sme_ref::LogClass::NodeTag, node);
  tb.cache.read(6, line, 0, kGcmKey);
  tb.drain();
  tb.dram.poke(node, saved);
  tb.cache.read(6, line, 0, kGcmKey);

  uint64_t victim = noisy.region.page(1) + 0x300;
  noisy.bench.score.set_read_fault(victim, sme_ref::ReadFault::None);
  tb.dram.flip_bit(victim, int(tb.rand(0, 511)));
  model.tamper(victim, tb.dram.peek(victim));
  tb.cache.read(7, victim, 0, kGcmKey);
  tb.drain();
  noisy.bench.score.check_log();
  for (int round = 0; round < 20; round++) {
    noisy.run(4, 8);
    noisy.bench.score.check_log();
  }

  MetaActivity activity;
  activity.walks = true;
  noisy.finish(activity);
  const sme_ref::Stats& stats = model.stats();
  using sme_ref::LogClass;
  tb.check(stats.failures(LogClass::DataPoison) > 5 && stats.failures(LogClass::DramRdErr) > 0 &&
               stats.failures(LogClass::MetaPoison) == 3 && stats.failures(LogClass::CtrTag) == 1 &&
               stats.failures(LogClass::NodeTag) == 1 && stats.failures(LogClass::DataTag) >= 1,
           "the stimulus made %u DATA_POISON, %u DRAM_RDERR, %u META_POISON, %u CTR_TAG, %u NODE_TAG and %u "
           "DATA_TAG failures",
           stats.failures(LogClass::DataPoison), stats.failures(LogClass::DramRdErr),
           stats.failures(LogClass::MetaPoison), stats.failures(LogClass::CtrTag), stats.failures(LogClass::NodeTag),
           stats.failures(LogClass::DataTag));
  noisy.report();
}

// One GCM line written 200 times while traffic of all three modes runs: its page is re-encrypted
// at the 64th, 128th and 192nd write
SME_SHARED_TEST(g_noisy_hammer, Noisy, noisy, 1) {
  uint64_t page = noisy.region.page(100);
  uint64_t hammered = page + 0x5C0;
  tb.cache.write(1, page, 15, kGcmKey, random_lines(tb, 16));
  tb.drain();

  for (int write = 0; write < 200; write++) {
    uint64_t strobes = write % 7 == 6 ? 0x00FF00FF00FF00FFull : kAllStrobes;
    tb.cache.write(uint16_t(8 + write % 4), hammered, 0, kGcmKey, {tb.random_line()}, {strobes});
    if (write % 16 == 15) tb.cache.read(12, page, 31, kGcmKey);
    if (tb.chance(0.5)) noisy.traffic.issue();
    while (tb.cache.pending() > 12) tb.tick();
  }
  tb.cache.read(13, page, 63, kGcmKey);

  MetaActivity activity;
  activity.walks = true;
  noisy.finish(activity);
  tb.check(noisy.bench.model.stats().rekeys() == 3, "the model counted %u re-encryptions in 200 writes, expected 3",
           noisy.bench.model.stats().rekeys());
  noisy.report();
}

// Reset while demand walks fetch metadata, an access in the first cycle after, then log and
// statistics from zero
SME_SHARED_TEST(g_noisy_reset_walk, Noisy, noisy, 1, 2) {
  noisy.run(100);
  noisy.bench.score.finish(800000);

  // reads and writes of pages nobody has touched, so their walks go to DRAM
  ArWatch walk(tb, kDramClassMeta);
  for (int n = 0; n < 16; n++) {
    uint64_t line = noisy.region.page(30000 + 512 * uint64_t(n)) + 64 * tb.rand(0, 63);
    if (n % 2)
      tb.cache.write(uint16_t(n), line, 0, kGcmKey, {tb.random_line()});
    else
      tb.cache.read(uint16_t(n), line, 0, kGcmKey);
  }
  tb.run_until([&] { return walk.seen(); }, 20000, "a metadata read on the master port");
  tb.tick(int(tb.rand(1, 40)));
  tb.check(tb.dram.reads_outstanding() > 0, "no DRAM read outstanding at the reset");
  tb.note("reset %llu cycles after the first metadata AR, %d DRAM reads outstanding",
          static_cast<unsigned long long>(tb.cycle() - *walk.cycle), tb.dram.reads_outstanding());
  reset_with_first_cycle_access(noisy, int(tb.rand(1, 8)));
  after_reset_traffic(noisy);
  noisy.report();
}

// Reset while a page is re-encrypted, an access in the first cycle after, then log and statistics
// from zero
SME_SHARED_TEST(g_noisy_reset_rekey, Noisy, noisy, 1, 2) {
  uint64_t page = noisy.region.page(200);
  uint64_t hammered = page + 0x80;
  // the burst takes minor 1 of the hammered line and 62 more writes take it to 63
  tb.cache.write(1, page, 31, kGcmKey, random_lines(tb, 32));
  for (int write = 0; write < 62; write++) {
    tb.cache.write(uint16_t(2 + write % 4), hammered, 0, kGcmKey, {tb.random_line()});
    if (tb.chance(0.3)) noisy.traffic.issue();
    while (tb.cache.pending() > 12) tb.tick();
  }
  noisy.bench.score.finish(800000);

  tb.check(noisy.bench.model.gcm().counter(hammered).minor == 63, "the hammered line is at minor %u, expected 63",
           noisy.bench.model.gcm().counter(hammered).minor);
  ArWatch rekey(tb, kDramClassRekey);
  tb.cache.write(6, hammered, 0, kGcmKey, {tb.random_line()});
  tb.run_until([&] { return rekey.seen(); }, 20000, "a re-encryption read on the master port after the 64th write");
  tb.tick(int(tb.rand(1, 100)));
  tb.note("reset %llu cycles after the first re-encryption AR", static_cast<unsigned long long>(tb.cycle() - *rekey.cycle));
  reset_with_first_cycle_access(noisy, int(tb.rand(1, 8)));
  after_reset_traffic(noisy);
  noisy.report();
}
