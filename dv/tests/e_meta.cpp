// Directed integrity cases that need the bus attacker or the metadata layout
#include <algorithm>
#include <cstdlib>
#include <string>

#include "Vsme_top.h"
#include "e_integrity.h"
#include "sme_tb_port.h"
#include "verilated.h"

using namespace sme_tb;
using namespace b_tests;
using namespace e_tests;

namespace {

// Written lines spread over many pages of the upper half of the region, read to push metadata out
struct Pressure {
  std::vector<uint64_t> lines;

  void setup(Tb& tb, LogPoller& poller, int count) {
    std::set<uint64_t> pages;
    while (pages.size() < static_cast<size_t>(count)) pages.insert(tb.rand(131072, 262143));
    for (uint64_t page : pages) lines.push_back(data_line(page, static_cast<unsigned>(tb.rand(0, 63))));
    for (uint64_t line : lines) {
      while (tb.cache.pending() >= 32) {
        poller.poll();
        tb.tick();
      }
      write_lines(tb, static_cast<uint16_t>(tb.rand(0, 15)), line, 1, kGcmKey);
    }
    settle(tb, poller, 2000000);
  }

  // Reads every pressure line, or stops early once done() holds
  void apply(Tb& tb, LogPoller& poller, const std::function<bool()>& done = nullptr) {
    for (uint64_t line : lines) {
      if (done && done()) break;
      while (tb.cache.pending() >= 48) {
        poller.poll();
        tb.tick();
      }
      read_lines(tb, static_cast<uint16_t>(tb.rand(0, 15)), line, 1, kGcmKey);
    }
    settle(tb, poller);
  }
};

// Every read of the list must return its last plaintext with OKAY
void expect_clean(Tb& tb, AttackScore& score, const char* what) {
  for (const LineResult& result : score.take())
    tb.check(result.resp == RESP_OKAY && result.correct, "%s: read of line 0x%010llx: resp %u, data %s", what,
             static_cast<unsigned long long>(result.line), result.resp, result.correct ? "correct" : "wrong");
}

void expect_no_log(Tb& tb, LogPoller& poller, const char* what) {
  for (const LogEntry& entry : poller.take())
    tb.check(false, "%s: unexpected log entry class %u addr 0x%010llx key ID %u", what, entry.log_class,
             static_cast<unsigned long long>(entry.addr), entry.keyid);
}

struct IntegrityBench {
  Tb& tb;
  Bench bench;
  LogPoller poller;
  MetaLayout layout = region_layout();
  std::unique_ptr<AttackScore> score;
  Pressure pressure;

  explicit IntegrityBench(Tb& bench_tb) : tb(bench_tb), bench(bench_tb), poller(bench_tb) {
    tb.set_watchdog(tb.cycle() + 2500000);
    tb.set_hang_limit(100000);
    tb.dram.config.read_lat_min = 60;
    tb.dram.config.read_lat_max = 100;
    build_integrity(bench, 9000 + tb.seed());
    score = std::make_unique<AttackScore>(tb);
  }

  void write(uint64_t line) { write_lines(tb, static_cast<uint16_t>(tb.rand(0, 15)), line, 1, kGcmKey); }
  void read(uint64_t line) { read_lines(tb, static_cast<uint16_t>(tb.rand(0, 15)), line, 1, kGcmKey); }
  void settle_all() { settle(tb, poller); }

};

}  // namespace

// Controller poison on a tree node: every line waiting on the walk fails with META_POISON logged,
// nothing locks down, and the lines read back once the poison is gone
SME_SHARED_TEST(e_node_poison, IntegrityBench, bench, 1, 2) {
  bench.bench.score.write_reg(REG_CTRL, 2);
  bench.pressure.setup(tb, bench.poller, 2048);

  for (int level = 1; level <= bench.layout.node_levels(); level++) {
    uint64_t page = tb.rand(0, 131071);
    std::vector<uint64_t> lines;
    for (int n = 0; n < 4; n++) lines.push_back(data_line(page, static_cast<unsigned>(16 * n + tb.rand(0, 15))));
    for (uint64_t line : lines) bench.write(line);
    bench.settle_all();
    bench.pressure.apply(tb, bench.poller);
    expect_clean(tb, *bench.score, "writes and pressure");
    expect_no_log(tb, bench.poller, "writes and pressure");

    uint64_t node = bench.layout.node_line(lines[0], level);
    tb.dram.set_read_fault(node, DramModel::READ_POISON);
    uint64_t before = tb.cycle();
    for (uint64_t line : lines) bench.read(line);
    bench.settle_all();
    tb.dram.set_read_fault(node, DramModel::READ_OK);

    bool fetched = tb.dram.last_read(node) >= before;
    std::vector<LineResult> results = bench.score->take();
    std::vector<LogEntry> entries = bench.poller.take();
    tb.note("level %d node 0x%010llx: fetched %d, %zu of %zu reads failed, %zu log entries", level,
            static_cast<unsigned long long>(node), fetched, std::count_if(results.begin(), results.end(), [](auto& r) {
              return r.resp == RESP_SLVERR;
            }),
            results.size(), entries.size());
    for (const LineResult& result : results) {
      if (fetched)
        tb.check(result.resp == RESP_SLVERR, "level %d: read of line 0x%010llx under a poisoned node returned OKAY",
                 level, static_cast<unsigned long long>(result.line));
      else
        tb.check(result.correct, "level %d: line 0x%010llx read wrong with the node cached", level,
                 static_cast<unsigned long long>(result.line));
    }
    if (fetched) tb.check(!entries.empty(), "level %d: poisoned node fetched but nothing logged", level);
    for (const LogEntry& entry : entries)
      tb.check(entry.log_class == LOG_META_POISON && entry.keyid == 0,
               "level %d: log entry class %u key ID %u, expected META_POISON with key ID 0", level, entry.log_class,
               entry.keyid);

    uint32_t status = tb.apb_read(REG_STATUS).data;
    tb.check(!(status & 0x8), "controller poison on a node locked integrity mode down (SME_STATUS 0x%08x)", status);
    for (uint64_t line : lines) bench.read(line);
    bench.settle_all();
    expect_clean(tb, *bench.score, "reads after the poison");
    expect_no_log(tb, bench.poller, "reads after the poison");
  }
}

// A MAC line that only the newest write made partly valid is pushed out while a sibling's read
// needs another slot of it. The sibling must read its own data. Even rounds issue the read at a
// random point of the sweep. Odd rounds issue it at the MAC line's write-back AW and hold that
// write's B for 200 to 300 cycles, so the read meets the line in the write-back buffer.
// +mac_rounds=N runs N of the 24 rounds, as make test does.
SME_SHARED_TEST(e_mac_partial_writeback, IntegrityBench, bench, 1, 2) {
  std::string arg = tb.top().contextp()->commandArgsPlusMatch("mac_rounds=");
  int rounds = 24;
  if (!arg.empty()) rounds = int(std::strtol(arg.c_str() + arg.find('=') + 1, nullptr, 0));
  if (rounds < 1 || rounds > 24) tb.fail("+mac_rounds=%d is not 1 to 24", rounds);
  // 24 rounds of two cold sweeps take about 150,000 cycles each, so the test runs to about
  // 4 million cycles in all and needs a longer watchdog than the other tests here
  tb.set_watchdog(tb.cycle() + 5000000);
  bench.pressure.setup(tb, bench.poller, 2048);
  const int write_lat_min = tb.dram.config.write_lat_min;
  const int write_lat_max = tb.dram.config.write_lat_max;
  int at_write_back = 0;
  int met = 0;

  for (int round = 0; round < rounds; round++) {
    uint64_t page = tb.rand(0, 131071);
    unsigned group = static_cast<unsigned>(tb.rand(0, 7));
    uint64_t first = data_line(page, 8 * group);
    uint64_t sibling = data_line(page, 8 * group + 1 + static_cast<unsigned>(tb.rand(0, 6)));
    bench.write(first);
    bench.write(sibling);
    bench.settle_all();
    bench.pressure.apply(tb, bench.poller);

    // only the first slot is valid in the cache now; push it out and read the sibling in the middle
    bench.write(first);
    bench.settle_all();
    uint64_t mac = bench.layout.mac_line(first);
    uint64_t mac_write = tb.dram.last_write(mac);
    if (round % 2 == 1) {
      // The B of the MAC line's write is the one that follows every write already out on its ID
      BurstPtr read;
      uint64_t aw_cycle = 0, b_cycle = 0;
      uint16_t aw_id = 0;
      int ahead = 0;
      std::map<uint16_t, int> out;
      tb.dram.config.write_lat_min = 200;
      tb.dram.config.write_lat_max = 300;
      tb.on_cycle.push_back([&](const Snapshot& snap) {
        if (snap.m.b.fire()) {
          if (aw_cycle && !b_cycle && snap.m.b.id == aw_id && ahead-- == 0) b_cycle = snap.cycle;
          out[snap.m.b.id]--;
        }
        if (!snap.m.aw.fire()) return;
        if (!aw_cycle && line_of(snap.m.aw.addr) == mac) {
          aw_cycle = snap.cycle;
          aw_id = snap.m.aw.id;
          ahead = out[aw_id];
          read = read_lines(tb, static_cast<uint16_t>(tb.rand(0, 15)), sibling, 1, kGcmKey);
        }
        out[snap.m.aw.id]++;
      });
      size_t hook = tb.on_cycle.size() - 1;
      bench.pressure.apply(tb, bench.poller);
      tb.on_cycle[hook] = [](const Snapshot&) {};
      tb.dram.config.write_lat_min = write_lat_min;
      tb.dram.config.write_lat_max = write_lat_max;
      if (!read) bench.read(sibling);
      bench.settle_all();

      // A round counts when the read was taken before the B and the MAC line was fetched after it
      ++at_write_back;
      bool hit = read && b_cycle && read->addr_cycle < b_cycle && tb.dram.last_read(mac) > b_cycle;
      if (hit) ++met;
      tb.note("round %d: MAC line 0x%010llx %s, sibling read %s", round, static_cast<unsigned long long>(mac),
              aw_cycle ? strf("AW at %llu, B at %llu", static_cast<unsigned long long>(aw_cycle),
                              static_cast<unsigned long long>(b_cycle))
                             .c_str()
                       : "not written back in the sweep",
              hit ? strf("taken at %llu, MAC line fetched at %llu", static_cast<unsigned long long>(read->addr_cycle),
                         static_cast<unsigned long long>(tb.dram.last_read(mac)))
                        .c_str()
                  : "did not meet the write-back");
    } else {
      size_t offset = static_cast<size_t>(tb.rand(0, bench.pressure.lines.size() - 1));
      size_t issued = 0;
      bench.pressure.apply(tb, bench.poller, [&] {
        if (issued++ == offset) bench.read(sibling);
        return false;
      });
      if (issued <= offset) bench.read(sibling);
      bench.settle_all();
      tb.note("round %d: MAC line 0x%010llx written back %s", round, static_cast<unsigned long long>(mac),
              tb.dram.last_write(mac) > mac_write ? "during the sweep" : "not yet");
    }
    expect_clean(tb, *bench.score, "sibling read across the MAC write-back");
    expect_no_log(tb, bench.poller, "sibling read across the MAC write-back");
  }
  tb.note("%d of %d write-back rounds had the sibling read meet its MAC line's write in flight", met, at_write_back);
  tb.check(at_write_back == 0 || met > 0,
           "in none of %d rounds was the sibling read taken while its partly valid MAC line's write awaited its B",
           at_write_back);
}

namespace {

// A dirty counter line whose eviction walk finds its level-1 parent poisoned or tampered with.
// failures is how many parent fetches of eviction walks fail: 1 must be retried and pass, 2 must
// lock integrity mode down with EVICT_FAIL.
void evict_parent_fail(Tb& tb, IntegrityBench& bench, bool tamper, int failures) {
  bench.pressure.setup(tb, bench.poller, 3072);
  std::vector<uint64_t> pressure = bench.pressure.lines;

  for (int attempt = 0; attempt < 8; attempt++) {
    uint64_t page = tb.rand(0, 131071);
    uint64_t line = data_line(page, static_cast<unsigned>(tb.rand(0, 63)));
    bench.write(line);
    bench.settle_all();
    bench.read(line);
    bench.settle_all();
    expect_clean(tb, *bench.score, "line written before the eviction");

    // eviction walks answer their parent fetch with a failure until the count runs out
    uint64_t parent = bench.layout.node_line(line, 1);
    Line good = tb.dram.peek(parent);
    int eviction_fetches = 0;
    int failed_fetches = 0;
    bool restored = false;
    tb.dram.on_read = [&](uint64_t addr, uint16_t id, uint8_t, bool) {
      if (addr != parent || ((id >> 7) & 3) != 2) return;
      eviction_fetches++;
      if (failed_fetches < failures) {
        failed_fetches++;
        // the next fetch sees the next answer
        if (failed_fetches == failures) {
          tb.dram.set_read_fault(parent, DramModel::READ_OK);
          tb.dram.poke(parent, good);
          restored = true;
        }
      }
    };
    bench.score->allow_refused = failures > 1;
    if (tamper)
      tb.dram.flip_node(line, 1, static_cast<int>(tb.rand(0, 511)), tb.seed());
    else
      tb.dram.set_read_fault(parent, DramModel::READ_POISON);
    bench.pressure.apply(tb, bench.poller, [&] { return eviction_fetches > failures || failed_fetches >= 2; });
    bench.settle_all();
    tb.dram.on_read = nullptr;
    // Once restored, the node may have been written back with a bumped version, and
    // putting the old image back would replay it
    if (!restored) {
      tb.dram.set_read_fault(parent, DramModel::READ_OK);
      tb.dram.poke(parent, good);
    }

    std::vector<LogEntry> entries = bench.poller.take();
    std::vector<LineResult> results = bench.score->take();
    if (eviction_fetches == 0) {
      // the parent was cached when the line left, so nothing was fetched; try another page
      tb.note("attempt %d: no eviction walk fetched node 0x%010llx", attempt, static_cast<unsigned long long>(parent));
      for (const LineResult& result : results)
        tb.check(result.resp == RESP_OKAY && result.correct, "pressure read of 0x%010llx failed",
                 static_cast<unsigned long long>(result.line));
      tb.check(entries.empty(), "log entries without a failed fetch");
      bench.score->allow_refused = false;
      continue;
    }
    uint32_t status = tb.apb_read(REG_STATUS).data;
    tb.note("attempt %d: node 0x%010llx fetched %d times by eviction walks, %zu log entries, SME_STATUS 0x%08x",
            attempt, static_cast<unsigned long long>(parent), eviction_fetches, entries.size(), status);
    bool evict_fail = std::any_of(entries.begin(), entries.end(), [](auto& e) { return e.log_class == LOG_EVICT_FAIL; });

    if (failures == 1) {
      tb.check(eviction_fetches >= 2, "the eviction walk was not retried after its parent failed");
      tb.check(!(status & 0x8), "one failed parent fetch locked integrity mode down");
      tb.check(!evict_fail, "EVICT_FAIL logged after one failure");
      unsigned first_class = tamper ? LOG_NODE_TAG : LOG_META_POISON;
      tb.check(entries.size() <= 1, "%zu log entries after one failed parent fetch", entries.size());
      for (const LogEntry& entry : entries)
        tb.check(entry.log_class == first_class, "log entry class %u after one failed parent fetch, expected %u",
                 entry.log_class, first_class);
      for (const LineResult& result : results)
        tb.check(result.resp == RESP_OKAY && result.correct, "pressure read of 0x%010llx failed",
                 static_cast<unsigned long long>(result.line));
      // the dirty line was kept: it reads back its data, with no minor rolled back
      bench.read(line);
      for (int n = 0; n < 200; n++) bench.read(pressure[static_cast<size_t>(n)]);
      bench.settle_all();
      expect_clean(tb, *bench.score, "line after the retried eviction");
      for (const LogEntry& entry : bench.poller.take())
        tb.check(false, "log entry class %u after the retry", entry.log_class);
      return;
    }

    tb.check(evict_fail, "two failed parent fetches logged no EVICT_FAIL");
    tb.check((status & 0x8) != 0, "two failed parent fetches did not lock integrity mode down (SME_STATUS 0x%08x)",
             status);
    BurstPtr refused = read_lines(tb, 1, line, 1, kGcmKey);
    tb.run_until([&] { return refused->done; }, 20000, "a read of a GCM key ID under lockdown");
    tb.check(refused->beats[0].resp == RESP_SLVERR && !refused->beats[0].poison,
             "read of a GCM key ID under lockdown: resp %u poison %d, expected SLVERR without poison",
             refused->beats[0].resp, refused->beats[0].poison);
    return;
  }
  tb.fail("no eviction walk fetched the parent of a dirty counter line in 8 attempts");
}

}  // namespace

// Counterexample 5 of the metadata protocol, and the retry rule behind it
SME_SHARED_TEST(e_evict_parent_poison_once, IntegrityBench, bench, 1) { evict_parent_fail(tb, bench, false, 1); }
SME_SHARED_TEST(e_evict_parent_tamper_once, IntegrityBench, bench, 1) { evict_parent_fail(tb, bench, true, 1); }
SME_SHARED_TEST(e_evict_parent_fail_twice, IntegrityBench, bench, 1) { evict_parent_fail(tb, bench, false, 2); }

namespace {

// A dirty counter line whose level-1 parent has a flipped bit, so that its eviction walk fails
// twice and the line stays in the write-back buffer. A read of the victim's page is issued at the
// first eviction fetch of the parent and waits on that entry. It must end with SLVERR and poison,
// and a read of the page after the lockdown must end too.
void evict_stuck_wait(Tb& tb, IntegrityBench& bench) {
  bench.pressure.setup(tb, bench.poller, 3072);
  const std::vector<uint64_t>& pressure = bench.pressure.lines;

  for (int attempt = 0; attempt < 8; attempt++) {
    uint64_t page = tb.rand(0, 131071);
    unsigned offset = static_cast<unsigned>(tb.rand(0, 63));
    uint64_t line = data_line(page, offset);
    uint64_t waiting_line = data_line(page, (offset + 1 + static_cast<unsigned>(tb.rand(0, 62))) % 64);
    bench.write(line);
    bench.write(waiting_line);
    bench.settle_all();
    bench.read(line);
    bench.settle_all();
    expect_clean(tb, *bench.score, "lines written before the eviction");

    uint64_t parent = bench.layout.node_line(line, 1);
    int eviction_fetches = 0;
    BurstPtr waiting;
    uint64_t first_fetch = 0;
    tb.on_cycle.push_back([&](const Snapshot& snap) {
      if (waiting || !snap.m.ar.fire() || line_of(snap.m.ar.addr) != parent || ((snap.m.ar.id >> 7) & 3) != 2) return;
      first_fetch = snap.cycle;
      waiting = read_lines(tb, static_cast<uint16_t>(tb.rand(0, 15)), waiting_line, 1, kGcmKey);
    });
    tb.dram.on_read = [&](uint64_t addr, uint16_t id, uint8_t, bool) {
      if (addr == parent && ((id >> 7) & 3) == 2) eviction_fetches++;
    };
    bench.score->allow_refused = true;
    const Injection& flip = tb.dram.flip_node(line, 1, static_cast<int>(tb.rand(0, 511)), tb.seed());

    // pressure until the parent has failed twice, then the waiting read must end
    for (uint64_t pressure_line : pressure) {
      if (eviction_fetches >= 2) break;
      while (tb.cache.pending() >= 48) {
        bench.poller.poll();
        tb.tick();
      }
      bench.read(pressure_line);
    }
    if (waiting) {
      uint64_t limit = tb.cycle() + 50000;
      while (!waiting->done && tb.cycle() < limit) {
        bench.poller.poll();
        tb.tick();
      }
      if (!waiting->done) {
        std::vector<LogEntry> entries = bench.poller.take();
        std::string classes;
        for (const LogEntry& entry : entries) classes += " " + std::to_string(entry.log_class);
        tb.fail("read of 0x%010llx issued at cycle %llu, at the first eviction fetch of node 0x%010llx, has not "
                "ended after %d eviction fetches of the node and 50,000 cycles (SME_STATUS 0x%08x, log classes:%s)",
                static_cast<unsigned long long>(waiting_line), static_cast<unsigned long long>(first_fetch),
                static_cast<unsigned long long>(parent), eviction_fetches, tb.apb_read(REG_STATUS).data,
                classes.c_str());
      }
    }
    bench.settle_all();
    tb.on_cycle.back() = [](const Snapshot&) {};
    tb.dram.on_read = nullptr;

    std::vector<LogEntry> entries = bench.poller.take();
    std::vector<LineResult> results = bench.score->take();
    if (eviction_fetches == 0) {
      tb.note("attempt %d: no eviction walk fetched node 0x%010llx", attempt, static_cast<unsigned long long>(parent));
      tb.dram.repair(flip);
      for (const LineResult& result : results)
        tb.check(result.resp == RESP_OKAY && result.correct, "pressure read of 0x%010llx failed",
                 static_cast<unsigned long long>(result.line));
      tb.check(entries.empty(), "log entries without a failed fetch");
      bench.score->allow_refused = false;
      continue;
    }
    uint32_t status = tb.apb_read(REG_STATUS).data;
    tb.note("attempt %d: node 0x%010llx fetched %d times by eviction walks from cycle %llu, waiting read ended at "
            "%llu, %zu log entries, SME_STATUS 0x%08x",
            attempt, static_cast<unsigned long long>(parent), eviction_fetches,
            static_cast<unsigned long long>(first_fetch),
            static_cast<unsigned long long>(waiting && waiting->done ? waiting->beats[0].cycle : 0), entries.size(),
            status);
    tb.check(waiting && waiting->done, "no read of the victim's page was issued while the eviction walk ran");
    tb.check(waiting->beats[0].resp == RESP_SLVERR && waiting->beats[0].poison,
             "read of 0x%010llx waiting on the stuck write-back entry: resp %u poison %d, expected SLVERR with poison",
             static_cast<unsigned long long>(waiting_line), waiting->beats[0].resp, waiting->beats[0].poison);
    bool evict_fail =
        std::any_of(entries.begin(), entries.end(), [](auto& e) { return e.log_class == LOG_EVICT_FAIL; });
    tb.check(evict_fail, "two failed parent fetches logged no EVICT_FAIL");
    tb.check((status & 0x8) != 0, "two failed parent fetches did not lock integrity mode down (SME_STATUS 0x%08x)",
             status);

    BurstPtr later = read_lines(tb, 1, waiting_line, 1, kGcmKey);
    tb.run_until([&] { return later->done; }, 20000, "a later read of the victim's page");
    tb.check(later->beats[0].resp == RESP_SLVERR, "later read of the victim's page under lockdown: resp %u",
             later->beats[0].resp);
    return;
  }
  tb.fail("no eviction walk fetched the parent of a dirty counter line in 8 attempts");
}

}  // namespace

// A read that waits on a write-back entry whose eviction walk fails twice
SME_SHARED_TEST(e_evict_stuck_wait, IntegrityBench, bench, 1) { evict_stuck_wait(tb, bench); }

namespace {

// Rebuild of the region without reset. Counterexample 3 keeps an eviction write-back in flight
// when the build starts, counterexample 4 leaves a dirty counter line in the cache.
void rebuild(Tb& tb, IntegrityBench& bench, bool write_back_in_flight) {
  bench.pressure.setup(tb, bench.poller, 2048);
  uint64_t line = data_line(tb.rand(0, 131071), static_cast<unsigned>(tb.rand(0, 63)));
  bench.write(line);
  bench.write(line);
  bench.settle_all();

  if (write_back_in_flight) {
    // slow writes, so the counter line's write-back is still waiting when the build starts
    tb.dram.config.aw_stall = 0.9;
    tb.dram.config.write_lat_min = 200;
    tb.dram.config.write_lat_max = 300;
    bench.pressure.apply(tb, bench.poller, [&] { return tb.dram.writes_outstanding() > 8; });
  }

  // no key ID may be in GCM mode, and the internal key must be new
  KeyCommandPtr zeroize = tb.keys.issue(KCMD_ZEROIZE, kGcmKey);
  tb.keys.issue(KCMD_LOAD_DATA, 0, 0, make_key(50000 + tb.seed()));
  KeyCommandPtr internal = tb.keys.issue(KCMD_COMMIT_INTERNAL);
  tb.run_until([&] { return internal->done; }, 200000, "ZEROIZE and COMMIT_INTERNAL");
  tb.check(zeroize->status == KSTAT_OK && internal->status == KSTAT_OK, "ZEROIZE %u, COMMIT_INTERNAL %u",
           zeroize->status, internal->status);
  int writes_at_build = tb.dram.writes_outstanding();
  ApbResult build = tb.apb_write(REG_REGION_CTRL, 3);
  tb.check(!build.slverr, "second region build refused");
  tb.dram.config.aw_stall = 0;
  tb.dram.config.write_lat_min = 2;
  tb.dram.config.write_lat_max = 10;
  uint32_t status = 0;
  uint64_t start = tb.cycle();
  do {
    tb.tick(500);
    status = tb.apb_read(REG_STATUS).data;
    tb.check(tb.cycle() - start < 1500000, "second build not finished (SME_STATUS 0x%08x)", status);
  } while (!(status & 0x4) || (status & 0x10));
  tb.note("second build started with %d DRAM writes outstanding", writes_at_build);
  tb.check(bench.bench.model.build_region(), "the model refused the second region build the engine ran");

  // the old line is gone: zeros, then a first write takes minor 1 under major 0
  tb.keys.issue(KCMD_LOAD_DATA, 0, 0, make_key(60000 + tb.seed()));
  KeyCommandPtr commit = tb.keys.issue(KCMD_COMMIT, kGcmKey, MODE_GCM);
  tb.run_until([&] { return commit->done; }, 200000, "GCM COMMIT after the rebuild");
  tb.check(commit->status == KSTAT_OK, "GCM COMMIT after the rebuild answered %u", commit->status);
  bench.score = std::make_unique<AttackScore>(tb);
  bench.read(line);
  bench.settle_all();
  expect_clean(tb, *bench.score, "first read after the rebuild");

  BurstPtr write = write_lines(tb, 1, line, 1, kGcmKey);
  bench.settle_all();
  sme_ref::Iv iv = sme_ref::gcm_data_iv(static_cast<uint32_t>(bench.layout.line_index(line)), 0, 1);
  sme_ref::Aad aad = sme_ref::gcm_data_aad(line, kGcmKey);
  Line cipher{};
  uint64_t tag = sme_ref::gcm_encrypt(make_key(60000 + tb.seed()), iv, aad.data(), aad.size(), &write->data[0], &cipher);
  // the MAC line may still be in the cache, so push it out before looking at DRAM
  bench.pressure.apply(tb, bench.poller);
  Line mac = tb.dram.peek(bench.layout.mac_line(line));
  uint64_t slot = 0;
  for (int k = 0; k < 8; k++) slot |= uint64_t(mac[bench.layout.mac_slot(line) * 8 + k]) << (8 * k);
  tb.check(tb.dram.peek(line) == cipher, "line after the rebuild is not GCM under major 0 minor 1");
  tb.check((slot & ((uint64_t{1} << 56) - 1)) == tag && ((slot >> 56) & 0x7F) == kGcmKey && !(slot >> 63),
           "MAC slot 0x%016llx after the rebuild, expected tag 0x%014llx key ID %u",
           static_cast<unsigned long long>(slot), static_cast<unsigned long long>(tag), kGcmKey);
  bench.read(line);
  bench.settle_all();
  expect_clean(tb, *bench.score, "reads after the rebuild");
  expect_no_log(tb, bench.poller, "rebuild");
}

}  // namespace

SME_SHARED_TEST(e_rebuild_write_back_in_flight, IntegrityBench, bench, 1) { rebuild(tb, bench, true); }
SME_SHARED_TEST(e_rebuild_dirty_cache, IntegrityBench, bench, 1) { rebuild(tb, bench, false); }

// Counterexample 6: a dirty counter line and then its node evicted as the write-back B comes
// back. The write latency is swept so the B lands at different clocks; nothing may hang.
SME_SHARED_TEST(e_evict_node_behind_b, IntegrityBench, bench, 1) {
  bench.pressure.setup(tb, bench.poller, 2048);
  const int latencies[][2] = {{2, 2}, {3, 3}, {5, 5}, {2, 10}, {30, 40}, {100, 150}};
  for (auto& latency : latencies) {
    tb.dram.config.write_lat_min = latency[0];
    tb.dram.config.write_lat_max = latency[1];

    // eight pages under one level-1 node, so counter lines and their node go dirty together
    uint64_t first_page = tb.rand(0, 131071 / 8) * 8;
    std::vector<uint64_t> lines;
    for (uint64_t page = first_page; page < first_page + 8; page++)
      lines.push_back(data_line(page, static_cast<unsigned>(tb.rand(0, 63))));
    for (uint64_t line : lines) bench.write(line);
    bench.settle_all();
    bench.pressure.apply(tb, bench.poller);
    for (uint64_t line : lines) bench.read(line);
    bench.settle_all();
    expect_clean(tb, *bench.score, "lines under a node evicted behind a B");
    expect_no_log(tb, bench.poller, "evictions behind a B");
  }
}

namespace {

void integrity_traffic(IntegrityBench& bench, uint64_t first_page, int count) {
  for (int n = 0; n < count; n++) {
    uint64_t line = data_line(first_page + bench.tb.rand(0, 63), static_cast<unsigned>(bench.tb.rand(0, 63)));
    if (bench.tb.chance(0.5))
      bench.write(line);
    else
      bench.read(line);
  }
}

// After a reset nothing is programmed: a read and a write of the GCM key ID in the first cycle are
// refused, and a bypass key ID programmed right after works on the former region
void after_reset(Tb& tb) {
  Bench plain(tb);
  // The new model starts at the reset, and DRAM keeps whatever the traffic before it left
  for (auto& [line, data] : tb.dram.image())
    if (line < kMetaBase || line >= kMetaBase + kProtSize / 4) plain.model.preload(line, data, tb.dram.poisoned(line));
  BurstPtr read = read_lines(tb, 0x30, kProtBase, 2, kGcmKey);
  BurstPtr write = write_lines(tb, 0x31, kProtBase + 0x1000, 2, kGcmKey);
  tb.release_reset();
  tb.wait_running();
  tb.drain();
  tb.check(read->done && write->done, "first-cycle bursts did not finish");
  for (auto& beat : read->beats)
    tb.check(beat.resp == RESP_SLVERR && !beat.poison && beat.data == Line{},
             "first-cycle read of the former GCM key ID: resp %u poison %d", beat.resp, beat.poison);
  tb.check(write->bresp == RESP_SLVERR, "first-cycle write of the former GCM key ID: B %u", write->bresp);
  tb.note("first AR at +%lld, first AW at +%lld cycles from the first ready",
          static_cast<long long>(read->addr_cycle - tb.run_cycle()),
          static_cast<long long>(write->addr_cycle - tb.run_cycle()));

  plain.score.read_reg(REG_STATUS);
  plain.score.read_reg(REG_REGION_CTRL);
  plain.score.read_reg(REG_LOG_STATUS);
  program(plain, 1, MODE_BYPASS, 77);
  write_lines(tb, 1, kProtBase + 0x2000, 8, 1);
  read_lines(tb, 2, kProtBase + 0x2000, 8, 1);
  read_lines(tb, 3, kProtBase, 4, 1);
  finish_plain(plain);
}

}  // namespace

// Reset while demand walks are fetching nodes, then an access in the first cycle after
SME_TEST(e_reset_mid_walk, 1, 2) {
  {
    IntegrityBench bench(tb);
    bench.pressure.setup(tb, bench.poller, 1024);
    integrity_traffic(bench, tb.rand(0, 2047) * 64, 64);
    bench.settle_all();
    bench.pressure.apply(tb, bench.poller);

    // new pages, so their walks go to DRAM; reset while their fetches are out
    integrity_traffic(bench, tb.rand(0, 2047) * 64, 32);
    uint64_t start = tb.cycle();
    tb.run_until([&] { return tb.dram.reads_outstanding() > 0 && tb.cycle() - start > tb.seed() * 7; }, 20000,
                 "the walks' DRAM reads");
    tb.note("reset with %d DRAM reads outstanding", tb.dram.reads_outstanding());
    tb.assert_reset();
    tb.tick(static_cast<int>(tb.rand(1, 8)));
  }
  after_reset(tb);
}

// Reset in the middle of a region build, then an access in the first cycle after; the region
// comes back disabled and unbuilt, and a new build finishes
SME_TEST(e_reset_mid_build, 1, 2) {
  {
    Bench bench(tb);
    tb.set_watchdog(tb.cycle() + 6000000);
    tb.set_hang_limit(100000);
    enable_region(bench, kProtBase, 0, kMetaBase);
    bench.score.key_cmd(KCMD_LOAD_DATA, 0, 0, make_key(123 + tb.seed()));
    uint8_t status = bench.score.key_cmd(KCMD_COMMIT_INTERNAL);
    tb.check(status == KSTAT_OK, "COMMIT_INTERNAL answered %u", status);
    ApbResult build = tb.apb_write(REG_REGION_CTRL, 3);
    tb.check(!build.slverr, "region build refused: SME_REGION_CTRL write of ENABLE and BUILD got PSLVERR");
    uint32_t state = tb.apb_read(REG_STATUS).data;
    tb.check((state & 0x10) && !(state & 0x4), "region build accepted, but SME_STATUS reads 0x%08x right after it", state);
    tb.tick(static_cast<int>(20000 * tb.seed()));
    state = tb.apb_read(REG_STATUS).data;
    tb.check((state & 0x10) && !(state & 0x4), "build not running at the reset (SME_STATUS 0x%08x)", state);
    tb.assert_reset();
    tb.tick(3);
  }
  after_reset(tb);

  // a fresh build after the reset
  Bench bench(tb);
  build_integrity(bench, 321 + tb.seed());
  AttackScore score(tb);
  LogPoller poller(tb);
  for (int n = 0; n < 16; n++) read_lines(tb, 1, kProtBase + uint64_t(n) * 0x10000, 1, kGcmKey);
  settle(tb, poller);
  for (const LineResult& result : score.take())
    tb.check(result.resp == RESP_OKAY && result.correct, "read of a never-written line after the rebuild failed");
  tb.check(poller.take().empty(), "log entries after the rebuild");
}
