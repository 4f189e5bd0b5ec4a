// Refused bursts, WLAST errors, controller poison and error responses
#include "a_common.h"

using namespace sme_tb;
using namespace a_tests;

namespace {

constexpr uint64_t kProtBase = 0x40000000;  // 1 GiB region
constexpr uint64_t kMetaBase = 0x80000000;  // 256 MiB carve-out
constexpr uint64_t kPlain = 0x200000;

BurstPtr shaped(Tb& tb, bool write, uint16_t id, uint64_t addr, uint8_t len, uint8_t keyid,
                uint8_t burst = BURST_INCR, uint8_t size = 6, uint8_t lock = 0) {
  auto b = std::make_shared<Burst>();
  b->write = write;
  b->id = id;
  b->addr = addr;
  b->len = len;
  b->keyid = keyid;
  b->burst = burst;
  b->size = size;
  b->lock = lock;
  if (write) b->data = random_lines(tb, len + 1);
  return b;
}

}  // namespace

// Every refusal of "Checks at the slave port", as reads and writes, between legal bursts
SME_TEST(a_refusals, 1, 2) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
  tb.check(!setup_region(score, kProtBase, 0, kMetaBase), "region setup refused");
  noisy_ports(tb, 0.2);

  struct Case {
    const char* what;
    uint64_t addr;
    uint8_t len, keyid, burst, size, lock;
  };
  std::vector<Case> cases = {
      {"key ID off", kPlain, 3, 3, BURST_INCR, 6, 0},
      {"key ID off, FIXED", kPlain, 3, 4, BURST_FIXED, 6, 0},
      {"FIXED", kPlain, 3, 1, BURST_FIXED, 6, 0},
      {"reserved burst", kPlain, 0, 1, BURST_RSVD, 6, 0},
      {"size 32 bytes", kPlain, 1, 1, BURST_INCR, 5, 0},
      {"size 128 bytes", kPlain, 1, 2, BURST_INCR, 7, 0},
      {"size 1 byte", kPlain, 0, 1, BURST_INCR, 0, 0},
      {"AxLOCK", kPlain, 0, 1, BURST_INCR, 6, 1},
      {"INCR over 4 KiB", kPlain + 0xFC0, 1, 1, BURST_INCR, 6, 0},
      {"INCR over 4 KiB, unaligned", kPlain + 0xFC1, 1, 2, BURST_INCR, 6, 0},
      {"INCR of 64 over 4 KiB", kPlain + 0x40, 63, 1, BURST_INCR, 6, 0},
      {"WRAP of 3", kPlain, 2, 1, BURST_WRAP, 6, 0},
      {"WRAP of 6", kPlain, 5, 2, BURST_WRAP, 6, 0},
      {"WRAP of 32", kPlain, 31, 1, BURST_WRAP, 6, 0},
      {"WRAP of 1", kPlain, 0, 1, BURST_WRAP, 6, 0},
      {"WRAP unaligned", kPlain + 0x48, 3, 1, BURST_WRAP, 6, 0},
      {"bypass in carve-out", kMetaBase + 0x1000, 1, 1, BURST_INCR, 6, 0},
      {"XTS in carve-out top", kMetaBase + 0xFFFFFC0, 0, 2, BURST_INCR, 6, 0},
      {"bypass in region", kProtBase, 3, 1, BURST_INCR, 6, 0},
      {"XTS in region end", kProtBase + 0x3FFFFFC0, 0, 2, BURST_INCR, 6, 0},
      {"off key in carve-out with bad shape", kMetaBase, 2, 3, BURST_WRAP, 6, 0},
      {"bad shape in region", kProtBase + 0x40, 1, 2, BURST_FIXED, 6, 0},
  };
  if (tb.num_keys() < 128) cases.push_back({"key ID above NUM_KEYS", kPlain, 1, 127, BURST_INCR, 6, 0});

  // Refused bursts alone must not touch DRAM
  DramStats before = tb.dram.stats();
  for (const Case& c : cases) {
    tb.cache.push(shaped(tb, false, 0x11, c.addr, c.len, c.keyid, c.burst, c.size, c.lock));
    tb.cache.push(shaped(tb, true, 0x12, c.addr, c.len, c.keyid, c.burst, c.size, c.lock));
  }
  tb.drain();
  tb.check(tb.dram.stats().reads == before.reads && tb.dram.stats().writes == before.writes,
           "refused bursts reached DRAM (%llu reads, %llu writes)",
           (unsigned long long)(tb.dram.stats().reads - before.reads),
           (unsigned long long)(tb.dram.stats().writes - before.writes));

  // Refused and legal bursts interleaved on shared IDs, in random order
  for (int round = 0; round < 6; ++round) {
    for (const Case& c : cases) {
      uint16_t id = uint16_t(tb.rand(0, 3));
      bool write = tb.chance(0.5);
      tb.cache.push(shaped(tb, write, id, c.addr, c.len, c.keyid, c.burst, c.size, c.lock));
      uint64_t legal = kPlain + tb.rand(0, 15) * 4096 + tb.rand(0, 48) * 64;
      tb.cache.push(shaped(tb, tb.chance(0.5), id, legal, uint8_t(tb.rand(0, 15)),
                           uint8_t(tb.rand(1, 2))));
    }
  }
  score.finish();
  score.check_log();
}

// WLAST early, late, missing or repeated, in bypass and XTS
SME_TEST(a_wlast, 1, 2) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
  noisy_ports(tb, 0.2);

  for (int n = 0; n < 40; ++n) {
    uint8_t len = uint8_t(tb.rand(0, 15));
    uint64_t addr = kPlain + tb.rand(0, 7) * 4096 + tb.rand(0, 63 - len) * 64;
    auto b = shaped(tb, true, uint16_t(tb.rand(0, 3)), addr, len, uint8_t(tb.rand(1, 2)));
    b->wlast.assign(len + 1, 0);
    switch (n % 4) {
      case 0:  // early
        if (len > 0) b->wlast[tb.rand(0, len - 1)] = 1;
        break;
      case 1:  // missing, all beats low
        break;
      case 2:  // on every beat
        b->wlast.assign(len + 1, 1);
        break;
      default:  // early and on the last
        b->wlast[len] = 1;
        if (len > 0) b->wlast[tb.rand(0, len - 1)] = 1;
        break;
    }
    tb.cache.push(b);

    // A legal burst behind it shows that beats are still counted by AxLEN
    tb.cache.push(shaped(tb, true, 5, kPlain + 0x10000 + uint64_t(n) * 0x400, 3, 1));
    tb.cache.read(6, addr, len, b->keyid);
    if (n % 8 == 7) score.check_log();
  }
  score.finish();
  score.check_log();
}

// Controller poison and error responses on reads, also under read-modify-write
SME_TEST(a_dram_read_faults, 1, 2) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
  noisy_ports(tb, 0.2);

  // Known contents first
  for (int page = 0; page < 4; ++page)
    tb.cache.write(0, kPlain + page * 4096, 63, uint8_t(1 + page % 2), random_lines(tb, 64));
  score.finish();

  std::vector<uint64_t> faulty;
  for (int page = 0; page < 4; ++page)
    for (int line = 0; line < 64; ++line)
      if (tb.chance(0.08)) {
        uint64_t addr = kPlain + page * 4096 + line * 64;
        score.set_read_fault(addr, tb.chance(0.5) ? sme_ref::ReadFault::Poison
                                                  : sme_ref::ReadFault::Error);
        faulty.push_back(addr);
      }

  Traffic traffic(tb);
  traffic.base = kPlain;
  traffic.pages = 4;
  traffic.max_len = 15;
  traffic.partial_share = 0.5;
  // The log is read often enough that it never overflows
  for (int page = 0; page < 4; ++page) {
    traffic.keyids = {uint8_t(1 + page % 2)};
    traffic.base = kPlain + page * 4096;
    traffic.pages = 1;
    for (int chunk = 0; chunk < 10; ++chunk) {
      traffic.run(4, 8);
      score.check_log();
    }
  }
  score.finish();

  // Faults cleared: the lines read normally again
  for (uint64_t addr : faulty) score.set_read_fault(addr, sme_ref::ReadFault::None);
  for (int page = 0; page < 4; ++page) tb.cache.read(1, kPlain + page * 4096, 63, uint8_t(1 + page % 2));
  score.finish();
  score.check_log();
}

// Write error responses from the controller are logged, and the line keeps its old contents
SME_TEST(a_dram_write_errors, 1) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
  noisy_ports(tb, 0.2);

  for (int page = 0; page < 2; ++page)
    tb.cache.write(0, kPlain + page * 4096, 63, uint8_t(1 + page), random_lines(tb, 64));
  score.finish();

  for (int page = 0; page < 2; ++page)
    for (int line = 0; line < 64; line += int(tb.rand(3, 9)))
      score.set_write_fault(kPlain + page * 4096 + line * 64, true);

  Traffic traffic(tb);
  traffic.max_len = 15;
  traffic.partial_share = 0.4;
  traffic.write_share = 0.7;
  for (int page = 0; page < 2; ++page) {
    traffic.keyids = {uint8_t(1 + page)};
    traffic.base = kPlain + page * 4096;
    traffic.pages = 1;
    traffic.run(40, 8);
  }
  score.finish();
  score.check_log();
}

// WUSER poison is carried to DRAM, and a later read of the line fails
SME_TEST(a_write_poison, 1) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));

  for (int n = 0; n < 24; ++n) {
    uint8_t keyid = uint8_t(1 + n % 2);
    uint64_t addr = kPlain + uint64_t(n) * 0x200;
    auto b = shaped(tb, true, 0, addr, 7, keyid);
    b->poison.assign(8, 0);
    b->poison[tb.rand(0, 7)] = 1;
    if (n % 3 == 0) b->strb.assign(8, kAllStrobes), b->strb[tb.rand(0, 7)] = tb.rng()();
    tb.cache.push(b);
    tb.drain();
    tb.cache.read(1, addr, 7, keyid);
  }
  score.finish();
  score.check_log();
}

// Random traffic over lines with standing controller faults
SME_TEST(a_faults_random, 1, 2) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
  noisy_ports(tb, 0.3);

  for (int page = 0; page < 4; ++page)
    for (int line = 0; line < 64; ++line) {
      uint64_t addr = kPlain + page * 4096 + line * 64;
      if (tb.chance(0.04)) score.set_read_fault(addr, sme_ref::ReadFault::Poison);
      else if (tb.chance(0.04)) score.set_read_fault(addr, sme_ref::ReadFault::Error);
      else if (tb.chance(0.03)) score.set_write_fault(addr, true);
    }

  Traffic traffic(tb);
  traffic.keyids = {1, 2};
  traffic.base = kPlain;
  traffic.pages = 4;
  traffic.max_len = 31;
  for (int chunk = 0; chunk < 100; ++chunk) {
    traffic.run(3, 16);
    score.check_log();
  }
  score.finish();
}

// Read and write failures together at full rate with the log left unread: every one is
// either in the log or counted as lost
SME_TEST(a_log_flood, 1, 2) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));

  constexpr uint64_t kReads = kPlain + 0x100000;
  constexpr uint64_t kWrites = kPlain + 0x200000;
  constexpr int kPages = 4;
  for (int page = 0; page < kPages; ++page)
    for (int line = 0; line < 64; ++line) {
      score.set_read_fault(kReads + page * 4096 + line * 64,
                           tb.chance(0.5) ? sme_ref::ReadFault::Poison : sme_ref::ReadFault::Error);
      score.set_write_fault(kWrites + page * 4096 + line * 64, true);
    }

  for (int page = 0; page < kPages; ++page) {
    tb.cache.read(uint16_t(page), kReads + page * 4096, 63, uint8_t(1 + page % 2));
    tb.cache.write(uint16_t(8 + page), kWrites + page * 4096, 63, uint8_t(1 + page % 2),
                   random_lines(tb, 64));
  }
  score.finish();
  score.check_log();
  tb.check(model.regs().log_lost() == 2 * kPages * 64 - sme_ref::kLogDepth,
           "model counts %u lost entries", model.regs().log_lost());
}
