// Key staging across ZEROIZE, and commits while bursts of the key ID wait in the slave port
#include <algorithm>
#include <map>
#include <numeric>

#include "b_common.h"

using namespace sme_tb;
using namespace b_tests;

namespace {

const char* status_name(uint8_t status) { return sme_ref::name(sme_ref::KeyStatus(status)); }

// One command, checked against the status the test expects as well as the model
void expect_status(Bench& bench, uint8_t cmd, unsigned keyid, uint8_t mode, const sme_ref::Key& key,
                   uint8_t expected, const char* step) {
  uint8_t status = bench.score.key_cmd(cmd, static_cast<uint8_t>(keyid), mode, key);
  bench.tb.check(status == expected, "%s: command %u key ID %u mode %u answered %s, expected %s", step, cmd,
                 keyid, mode, status_name(status), status_name(expected));
}

void load_halves(Bench& bench, const sme_ref::Key& data_key, const sme_ref::Key& tweak_key) {
  expect_status(bench, KCMD_LOAD_DATA, 0, 0, data_key, KSTAT_OK, "LOAD_DATA");
  expect_status(bench, KCMD_LOAD_TWEAK, 0, 0, tweak_key, KSTAT_OK, "LOAD_TWEAK");
}

// Distinct key IDs below NUM_KEYS, different on every seed
std::vector<unsigned> pick_keyids(Tb& tb, unsigned count) {
  std::vector<unsigned> pool(static_cast<size_t>(tb.num_keys()));
  std::iota(pool.begin(), pool.end(), 0u);
  std::shuffle(pool.begin(), pool.end(), tb.rng());
  pool.resize(count);
  return pool;
}

// Full-line writes whose plaintext the test keeps, so it can check DRAM and read data itself
struct KnownLines {
  std::map<uint64_t, Line> plain;
  std::vector<BurstPtr> reads;

  void write(Tb& tb, uint16_t id, uint64_t addr, int beats, unsigned keyid) {
    BurstPtr burst = write_lines(tb, id, addr, beats, keyid);
    std::vector<uint64_t> lines = burst->line_addrs();
    for (int beat = 0; beat < beats; beat++) plain[lines[beat]] = burst->data[beat];
  }

  void read(Tb& tb, uint16_t id, uint64_t addr, int beats, unsigned keyid, uint8_t type = BURST_INCR) {
    reads.push_back(read_lines(tb, id, addr, beats, keyid, type));
  }

  void check_reads(Tb& tb) {
    for (auto& burst : reads) {
      tb.check(burst->done, "read 0x%010llx of key ID %u never finished", (unsigned long long)burst->addr,
               burst->keyid);
      std::vector<uint64_t> lines = burst->line_addrs();
      for (int beat = 0; beat < burst->beat_count(); beat++) {
        auto found = plain.find(lines[beat]);
        if (found == plain.end()) continue;
        const ReadBeat& seen = burst->beats[beat];
        tb.check(seen.resp == RESP_OKAY && seen.data == found->second,
                 "read of key ID %u line 0x%010llx: resp %u data\n  seen     %s\n  expected %s", burst->keyid,
                 (unsigned long long)lines[beat], seen.resp, hex_line(seen.data).c_str(),
                 hex_line(found->second).c_str());
      }
    }
    reads.clear();
  }

  void check_dram(Tb& tb, const sme_ref::Key& data_key, const sme_ref::Key& tweak_key) {
    for (auto& [line, text] : plain) {
      Line expected = sme_ref::xts_encrypt(data_key, tweak_key, line, text);
      Line stored = tb.dram.peek(line);
      tb.check(stored == expected, "DRAM line 0x%010llx is not XTS under the staged halves\n  seen     %s\n  expected %s",
               (unsigned long long)line, hex_line(stored).c_str(), hex_line(expected).c_str());
    }
  }
};

void expect_refused(Tb& tb, const BurstPtr& burst, const char* why) {
  tb.check(burst->done, "burst of key ID %u never finished", burst->keyid);
  if (burst->write) {
    tb.check(burst->bresp == RESP_SLVERR, "write of key ID %u (%s): B %u, expected SLVERR", burst->keyid, why,
             burst->bresp);
    return;
  }
  for (auto& beat : burst->beats)
    tb.check(beat.resp == RESP_SLVERR, "read of key ID %u (%s): resp %u, expected SLVERR", burst->keyid, why,
             beat.resp);
}

}  // namespace

// LOAD_DATA and LOAD_TWEAK, a ZEROIZE of another key ID, then a COMMIT that must still find both
// halves; after any COMMIT the halves are gone.
SME_TEST(c_key_staging_zeroize, 1, 2, 3, 4) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 1500000);
  noisy_ports(tb, 0.1);
  unsigned num_keys = static_cast<unsigned>(tb.num_keys());
  uint64_t seed = tb.seed();

  std::vector<unsigned> keyids = pick_keyids(tb, 4);
  unsigned victim = keyids[0];
  unsigned fresh = keyids[1];
  unsigned spare = keyids[2];
  unsigned neighbour = keyids[3];
  tb.note("victim %u fresh %u spare %u neighbour %u", victim, fresh, spare, neighbour);

  // traffic on the key IDs that stay programmed
  program(bench, victim, seed % 2 ? MODE_XTS : MODE_BYPASS, 10 * seed + 1);
  program(bench, neighbour, MODE_XTS, 10 * seed + 2);
  uint64_t base = 0x800000 + (seed % 4) * 0x10000;
  write_lines(tb, 1, base + 0x1000, 8, victim);
  write_lines(tb, 2, base + 0x2000, 8, neighbour);
  tb.drain();

  // staging around the zeroize, in an order that depends on the seed
  sme_ref::Key data_key = make_key(1000 + 2 * seed);
  sme_ref::Key tweak_key = make_key(1001 + 2 * seed);
  const sme_ref::Key junk = make_key(5000 + seed);
  switch (seed % 4) {
    case 0:
      load_halves(bench, data_key, tweak_key);
      expect_status(bench, KCMD_ZEROIZE, victim, 0, junk, KSTAT_OK, "ZEROIZE after both loads");
      break;
    case 1:
      expect_status(bench, KCMD_LOAD_TWEAK, 0, 0, tweak_key, KSTAT_OK, "LOAD_TWEAK");
      expect_status(bench, KCMD_ZEROIZE, victim, MODE_XTS, junk, KSTAT_OK, "ZEROIZE between loads");
      expect_status(bench, KCMD_LOAD_DATA, 0, 0, data_key, KSTAT_OK, "LOAD_DATA");
      break;
    case 2:
      load_halves(bench, data_key, tweak_key);
      expect_status(bench, KCMD_ZEROIZE, victim, 0, junk, KSTAT_OK, "ZEROIZE after both loads");
      expect_status(bench, KCMD_ZEROIZE, victim, 0, junk, KSTAT_OK, "second ZEROIZE");
      expect_status(bench, KCMD_ZEROIZE, spare, 0, junk, KSTAT_OK, "ZEROIZE of an unprogrammed key ID");
      break;
    default:
      expect_status(bench, KCMD_LOAD_DATA, 0, 0, data_key, KSTAT_OK, "LOAD_DATA");
      expect_status(bench, KCMD_ZEROIZE, victim, MODE_BYPASS, junk, KSTAT_OK, "ZEROIZE between loads");
      expect_status(bench, KCMD_LOAD_TWEAK, 0, 0, tweak_key, KSTAT_OK, "LOAD_TWEAK");
      if (num_keys < 128)
        expect_status(bench, KCMD_ZEROIZE, num_keys, 0, junk, KSTAT_BAD_KEYID, "ZEROIZE past NUM_KEYS");
  }
  expect_status(bench, KCMD_COMMIT, fresh, MODE_XTS, junk, KSTAT_OK, "COMMIT after a ZEROIZE");

  // lines under the new key ID, checked against XTS with the staged halves
  KnownLines known;
  uint64_t window = base + 0x4000;
  known.write(tb, 3, window, 8, fresh);
  known.write(tb, 4, window + 0x200, 4, fresh);
  known.write(tb, 5, window + 0x300, 1, fresh);
  known.write(tb, 6, window + 0x340, 1, fresh);
  write_lines(tb, 7, window + 0x400, 2, fresh, BURST_INCR, {partial_strobes(tb), partial_strobes(tb)});
  tb.drain();
  known.read(tb, 8, window, 8, fresh);
  known.read(tb, 9, window + 0x200, 4, fresh, BURST_WRAP);
  known.read(tb, 10, window + 0x300, 2, fresh);
  read_lines(tb, 11, window + 0x400, 2, fresh);
  BurstPtr victim_read = read_lines(tb, 12, base + 0x1000, 4, victim);
  BurstPtr victim_write = write_lines(tb, 13, base + 0x1000, 2, victim);
  read_lines(tb, 14, base + 0x2000, 8, neighbour);
  tb.drain();
  known.check_reads(tb);
  known.check_dram(tb, data_key, tweak_key);
  expect_refused(tb, victim_read, "zeroized");
  expect_refused(tb, victim_write, "zeroized");

  // the successful COMMIT took the halves with it
  expect_status(bench, KCMD_COMMIT, spare, MODE_XTS, junk, KSTAT_NOT_STAGED, "COMMIT after an OK COMMIT");

  // so does every refused one
  load_halves(bench, make_key(2000 + seed), make_key(2001 + seed));
  expect_status(bench, KCMD_COMMIT, spare, MODE_OFF, junk, KSTAT_BAD_CMD, "COMMIT with mode off");
  expect_status(bench, KCMD_COMMIT, spare, MODE_XTS, junk, KSTAT_NOT_STAGED, "COMMIT after BAD_CMD");
  if (num_keys < 128) {
    load_halves(bench, make_key(2002 + seed), make_key(2003 + seed));
    expect_status(bench, KCMD_COMMIT, num_keys, MODE_XTS, junk, KSTAT_BAD_KEYID, "COMMIT past NUM_KEYS");
    expect_status(bench, KCMD_COMMIT, spare, MODE_XTS, junk, KSTAT_NOT_STAGED, "COMMIT after BAD_KEYID");
  }
  expect_status(bench, KCMD_LOAD_DATA, 0, 0, make_key(2004 + seed), KSTAT_OK, "LOAD_DATA");
  expect_status(bench, KCMD_COMMIT, spare, MODE_XTS, junk, KSTAT_NOT_STAGED, "COMMIT with the data half only");
  expect_status(bench, KCMD_LOAD_TWEAK, 0, 0, make_key(2005 + seed), KSTAT_OK, "LOAD_TWEAK");
  expect_status(bench, KCMD_COMMIT, spare, MODE_XTS, junk, KSTAT_NOT_STAGED, "COMMIT with the tweak half only");
  BurstPtr spare_read = read_lines(tb, 15, window, 2, spare);
  tb.drain();
  expect_refused(tb, spare_read, "never committed");

  // a bypass COMMIT consumes staged halves too
  load_halves(bench, make_key(2006 + seed), make_key(2007 + seed));
  expect_status(bench, KCMD_COMMIT, spare, MODE_BYPASS, junk, KSTAT_OK, "COMMIT to bypass");
  expect_status(bench, KCMD_COMMIT, spare, MODE_XTS, junk, KSTAT_NOT_STAGED, "COMMIT after a bypass COMMIT");
  read_lines(tb, 16, window, 8, spare);
  write_lines(tb, 17, base + 0x6000, 4, spare);

  // none of that touched the fresh key ID
  known.read(tb, 18, window, 8, fresh);
  known.read(tb, 19, window + 0x300, 2, fresh);
  tb.drain();
  known.check_reads(tb);
  known.check_dram(tb, data_key, tweak_key);

  finish(bench);
}

namespace {

struct Round {
  unsigned number;
  uint8_t mode;
  int offset;
  uint64_t first_accept;
  KeyCommandPtr commit;
  std::vector<BurstPtr> bursts;
};

// The first burst of the key ID is a read, so it queues behind the long read of the other key ID
std::vector<BurstPtr> short_bursts(Tb& tb, unsigned keyid, uint64_t read_page, uint64_t write_page) {
  std::vector<BurstPtr> bursts;
  int count = static_cast<int>(tb.rand(6, 10));
  for (int n = 0; n < count; n++) {
    int beats = static_cast<int>(tb.rand(1, 4));
    if (n > 0 && tb.chance(0.5)) {
      uint64_t addr = write_page + tb.rand(0, 63 - beats + 1) * 64;
      std::vector<uint64_t> strobes;
      for (int k = 0; k < beats; k++) strobes.push_back(tb.chance(0.15) ? partial_strobes(tb) : kAllStrobes);
      bursts.push_back(write_lines(tb, static_cast<uint16_t>(5 + n % 4), addr, beats, keyid, BURST_INCR, strobes));
    } else {
      uint64_t addr = read_page + tb.rand(0, 63 - beats + 1) * 64;
      bursts.push_back(read_lines(tb, static_cast<uint16_t>(1 + n % 4), addr, beats, keyid));
    }
  }
  return bursts;
}

uint64_t finish_cycle(const Burst& burst) {
  if (burst.write) return burst.b_cycle;
  return burst.beats.empty() ? 0 : burst.beats.back().cycle;
}

}  // namespace

// COMMIT of key ID K at 0 to 20 clocks after the first short burst of K was accepted, while that
// burst and more of K wait behind a 64-line read of another key ID. Seeds 1 and 4 keep XTS with a
// new key, 2 and 5 start in XTS and alternate with bypass, 3 and 6 start in bypass.
SME_TEST(c_key_commit_queued, 1, 2, 3, 4, 5, 6) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 3000000);
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;
  tb.dram.config.reorder = true;
  tb.cache.r_stall = 0.1;
  tb.cache.b_stall = 0.1;
  uint64_t seed = tb.seed();
  unsigned variant = static_cast<unsigned>(seed % 3);

  std::vector<unsigned> keyids = pick_keyids(tb, 2);
  unsigned keyid = keyids[0];
  unsigned other = keyids[1];
  uint8_t mode = variant == 2 ? MODE_BYPASS : MODE_XTS;
  program(bench, keyid, mode, 100 * seed);
  program(bench, other, MODE_XTS, 100 * seed + 1);
  tb.note("key ID %u starts in mode %u, long bursts on key ID %u", keyid, mode, other);

  // every line the bursts touch holds data
  uint64_t base = 0xA00000 + (seed % 4) * 0x10000;
  uint64_t pages[2] = {base, base + 0x1000};
  uint64_t other_page = base + 0x4000;
  for (uint64_t page : pages)
    for (int n = 0; n < 4; n++) write_lines(tb, static_cast<uint16_t>(n), page + n * 0x400, 16, keyid);
  write_lines(tb, 4, other_page, 64, other);
  write_lines(tb, 5, other_page + 0x1000, 64, other);
  tb.drain();

  // offsets 0 and 20 always, the rest random
  const unsigned rounds = 14;
  std::vector<int> offsets = {0, 20};
  while (offsets.size() < rounds) offsets.push_back(static_cast<int>(tb.rand(0, 20)));
  std::shuffle(offsets.begin(), offsets.end(), tb.rng());

  std::vector<Round> history;
  uint64_t key_seed = 1000 * seed;
  for (unsigned number = 0; number < rounds; number++) {
    Round round{number, mode, offsets[number], 0, nullptr, {}};
    if (variant != 0) round.mode = mode == MODE_XTS ? MODE_BYPASS : MODE_XTS;

    // halves staged ahead, so only the COMMIT meets the traffic
    load_halves(bench, make_key(key_seed), make_key(key_seed + 1));
    key_seed += 2;

    // long bursts of the other key ID, then short ones of K right behind
    uint64_t read_page = pages[number % 2];
    uint64_t write_page = pages[1 - number % 2];
    read_lines(tb, 0x40, other_page, 64, other);
    if (number % 2) write_lines(tb, 0x41, other_page + 0x1000, 64, other);
    round.bursts = short_bursts(tb, keyid, read_page, write_page);

    BurstPtr first = round.bursts.front();
    tb.run_until([&] { return first->accepted; }, 20000, "the first short burst to be accepted");
    round.first_accept = first->addr_cycle;
    tb.tick(round.offset);
    round.commit = tb.keys.issue(KCMD_COMMIT, static_cast<uint8_t>(keyid), round.mode);
    tb.drain(400000);

    tb.check(round.commit->done, "round %u: COMMIT of key ID %u never answered", number, keyid);
    tb.check(round.commit->status == KSTAT_OK, "round %u: COMMIT of key ID %u mode %u answered %s, expected OK",
             number, keyid, round.mode, status_name(round.commit->status));
    mode = round.mode;

    // the lines just written, read back under the new state
    for (int n = 0; n < 4; n++) read_lines(tb, static_cast<uint16_t>(9 + n), write_page + n * 0x400, 16, keyid);
    tb.drain(400000);
    history.push_back(round);
  }
  finish(bench, 600000);

  // what each round exercised
  unsigned before = 0;
  unsigned waiting = 0;
  unsigned after = 0;
  for (const Round& round : history) {
    unsigned round_before = 0;
    unsigned round_waiting = 0;
    unsigned round_after = 0;
    uint64_t accept = round.commit->accept_cycle;
    for (const BurstPtr& burst : round.bursts) {
      if (burst->addr_cycle <= accept) {
        round_before++;
        if (finish_cycle(*burst) > accept) round_waiting++;
      } else {
        round_after++;
      }
    }
    tb.note("round %u mode %u offset %d: COMMIT accepted %llu cycles after the first burst, %u bursts before it "
            "(%u unfinished), %u after",
            round.number, round.mode, round.offset, (unsigned long long)(accept - round.first_accept), round_before,
            round_waiting, round_after);
    before += round_before;
    waiting += round_waiting;
    after += round_after;
  }
  tb.check(waiting > 0, "no burst of key ID %u was still in the engine when its COMMIT was accepted", keyid);
  tb.note("bursts of key ID %u: %u accepted before a COMMIT (%u unfinished), %u after", keyid, before, waiting, after);
}
