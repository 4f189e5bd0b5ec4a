// Refused bursts at the slave port, their precedence, and WLAST mismatches
#include "b_common.h"

using namespace sme_tb;
using namespace b_tests;

namespace {

struct Shape {
  const char* what;
  uint64_t addr;
  uint8_t len;
  uint8_t size;
  uint8_t burst;
  uint8_t lock;
};

BurstPtr custom(Tb& tb, bool write, uint16_t id, unsigned keyid, const Shape& shape) {
  auto burst = std::make_shared<Burst>();
  burst->write = write;
  burst->id = id;
  burst->addr = shape.addr;
  burst->len = shape.len;
  burst->size = shape.size;
  burst->burst = shape.burst;
  burst->lock = shape.lock;
  burst->keyid = static_cast<uint8_t>(keyid);
  if (write) burst->data = random_lines(tb, shape.len + 1);
  return tb.cache.push(burst);
}

// Every shape that the port must refuse, based at a page
std::vector<Shape> bad_shapes(uint64_t page) {
  std::vector<Shape> shapes = {
      {"FIXED", page, 3, 6, BURST_FIXED, 0},
      {"reserved burst type", page, 3, 6, BURST_RSVD, 0},
      {"AxLOCK", page, 0, 6, BURST_INCR, 1},
      {"INCR over 4 KiB", page + 0xFC0, 1, 6, BURST_INCR, 0},
      {"INCR of 64 over 4 KiB", page + 0x40, 63, 6, BURST_INCR, 0},
      {"unaligned INCR over 4 KiB", page + 0xF81, 2, 6, BURST_INCR, 0},
      {"INCR of 256 beats", page, 255, 6, BURST_INCR, 0},
      {"INCR of 65 beats", page, 64, 6, BURST_INCR, 0},
      {"WRAP 1 beat", page, 0, 6, BURST_WRAP, 0},
      {"WRAP 3 beats", page, 2, 6, BURST_WRAP, 0},
      {"WRAP 5 beats", page, 4, 6, BURST_WRAP, 0},
      {"WRAP 12 beats", page, 11, 6, BURST_WRAP, 0},
      {"WRAP 32 beats", page, 31, 6, BURST_WRAP, 0},
      {"unaligned WRAP", page + 0x48, 3, 6, BURST_WRAP, 0},
      {"unaligned WRAP by one byte", page + 1, 1, 6, BURST_WRAP, 0},
  };
  for (uint8_t size = 0; size < 8; size++)
    if (size != 6) shapes.push_back({"AxSIZE other than 6", page + 0x100, 1, size, BURST_INCR, 0});
  return shapes;
}

}  // namespace

// Each refused shape alone, on bypass and XTS key IDs, between good bursts
SME_TEST(b_refuse_shapes, 1, 2) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 1500000);
  noisy_ports(tb, 0.1);
  program(bench, 1, MODE_BYPASS, 1);
  program(bench, 2, MODE_XTS, 2);

  uint64_t page = 0x800000;
  for (unsigned keyid : {1u, 2u}) {
    for (const Shape& shape : bad_shapes(page)) {
      write_lines(tb, 1, page + 0x400, 2, keyid);
      custom(tb, true, 2, keyid, shape);
      custom(tb, false, 3, keyid, shape);
      read_lines(tb, 4, page + 0x400, 2, keyid);
      tb.drain();
    }
    page += 0x1000;
  }

  // a stream that mixes refused and good bursts on one ID, to check per-ID order
  for (int n = 0; n < 200; n++) {
    auto shapes = bad_shapes(page);
    unsigned keyid = tb.chance(0.5) ? 1 : 2;
    if (tb.chance(0.4)) {
      custom(tb, tb.chance(0.5), 7, keyid, shapes[tb.rand(0, shapes.size() - 1)]);
    } else if (tb.chance(0.5)) {
      write_lines(tb, 7, page + tb.rand(0, 32) * 64, static_cast<int>(tb.rand(1, 8)), keyid);
    } else {
      read_lines(tb, 7, page + tb.rand(0, 32) * 64, static_cast<int>(tb.rand(1, 8)), keyid);
    }
    if (tb.cache.pending() > 24) tb.run_until([&] { return tb.cache.pending() < 12; }, 50000, "traffic");
  }
  finish(bench);
}

// Key ID and area refusals, and the precedence between all four checks
SME_TEST(b_refuse_precedence, 1) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 1500000);
  noisy_ports(tb, 0.1);
  unsigned num_keys = static_cast<unsigned>(tb.num_keys());
  program(bench, 1, MODE_BYPASS, 1);
  program(bench, 2, MODE_XTS, 2);
  program(bench, 3, MODE_XTS, 3);
  bench.score.key_cmd(KCMD_ZEROIZE, 3);

  // 1 GiB region at 4 GiB, carve-out at 5 GiB
  const uint64_t prot = 0x1'0000'0000ull;
  const uint64_t meta = 0x1'4000'0000ull;
  enable_region(bench, prot, 0, meta);

  const uint64_t plain = 0x900000;
  const Shape good_plain{"good", plain, 3, 6, BURST_INCR, 0};
  const Shape good_prot{"in region", prot + 0x1000, 3, 6, BURST_INCR, 0};
  const Shape region_end{"region end", prot + (1ull << 30) - 0x40, 0, 6, BURST_INCR, 0};
  const Shape past_region{"past region", prot + (1ull << 30), 0, 6, BURST_INCR, 0};
  const Shape before_region{"before region", prot - 0x40, 0, 6, BURST_INCR, 0};
  const Shape carve{"carve-out", meta + 0x40, 1, 6, BURST_INCR, 0};
  const Shape carve_end{"carve-out end", meta + (1ull << 28) - 0x40, 0, 6, BURST_INCR, 0};
  const Shape past_carve{"past carve-out", meta + (1ull << 28), 0, 6, BURST_INCR, 0};
  const Shape fixed_carve{"FIXED in carve-out", meta, 1, 6, BURST_FIXED, 0};
  const Shape size_region{"AxSIZE 5 in region", prot, 1, 5, BURST_INCR, 0};
  const Shape wrap_region{"WRAP 16 in region", prot + 0x400, 15, 6, BURST_WRAP, 0};

  std::vector<unsigned> keyids = {0, 1, 2, 3, 127};
  if (num_keys < 128) keyids.push_back(num_keys);
  for (unsigned keyid : keyids) {
    for (const Shape* shape : {&good_plain, &good_prot, &region_end, &past_region, &before_region, &carve, &carve_end,
                               &past_carve, &fixed_carve, &size_region, &wrap_region}) {
      custom(tb, true, 1, keyid, *shape);
      custom(tb, false, 2, keyid, *shape);
      tb.drain();
    }
  }

  // without ENABLE all of memory is plain
  bench.score.write_reg(REG_REGION_CTRL, 0);
  for (const Shape* shape : {&good_prot, &carve, &fixed_carve}) {
    custom(tb, true, 1, 2, *shape);
    custom(tb, false, 2, 2, *shape);
    custom(tb, false, 3, 3, *shape);
    tb.drain();
  }
  finish(bench);
}

// WLAST early, late and missing, on bypass, XTS and refused bursts
SME_TEST(b_wlast, 1, 2) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 1500000);
  noisy_ports(tb, 0.1);
  program(bench, 1, MODE_BYPASS, 1);
  program(bench, 2, MODE_XTS, 2);

  uint64_t base = 0xA00000;
  for (int round = 0; round < 60; round++) {
    unsigned keyid = round % 3 == 0 ? 1 : 2;
    int beats = static_cast<int>(tb.rand(1, 16));
    uint64_t addr = base + (round % 16) * 0x1000 + tb.rand(0, 48) * 64;
    if ((addr & 0xFFF) + beats * 64 > 0x1000) beats = static_cast<int>((0x1000 - (addr & 0xFFF)) / 64);
    std::vector<uint64_t> strobes;
    for (int k = 0; k < beats; k++) strobes.push_back(tb.chance(0.2) ? partial_strobes(tb) : kAllStrobes);
    BurstPtr burst = write_lines(tb, static_cast<uint16_t>(round % 4), addr, beats, keyid, BURST_INCR, strobes);

    // WLAST pattern: early at a random beat, missing on the last, or set on every beat
    burst->wlast.assign(beats, 0);
    switch (round % 4) {
      case 0:
        burst->wlast[tb.rand(0, beats - 1)] = 1;
        break;
      case 1:
        break;
      case 2:
        burst->wlast.assign(beats, 1);
        break;
      default:
        burst->wlast[beats - 1] = 1;
    }

    read_lines(tb, 9, addr, beats, keyid);
    if (round % 8 == 7) {
      tb.drain();
      check_log(bench);
    }
  }
  finish(bench);
}

// A refused burst with a WLAST mismatch is still only refused: SLVERR and no log entry
SME_TEST(b_wlast_refused, 1) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 1000000);
  program(bench, 2, MODE_XTS, 2);
  const uint64_t base = 0xB00000;

  std::vector<Shape> shapes = {
      {"unprogrammed key ID", base, 3, 6, BURST_INCR, 0},
      {"FIXED", base + 0x1000, 3, 6, BURST_FIXED, 0},
      {"INCR over 4 KiB", base + 0x2FC0, 3, 6, BURST_INCR, 0},
      {"WRAP 3 beats", base + 0x3000, 2, 6, BURST_WRAP, 0},
  };
  for (size_t n = 0; n < shapes.size(); n++) {
    for (int pattern = 0; pattern < 3; pattern++) {
      BurstPtr burst = custom(tb, true, 1, n == 0 ? 5 : 2, shapes[n]);
      burst->wlast.assign(shapes[n].len + 1, pattern == 2 ? 1 : 0);
      if (pattern == 0) burst->wlast[1] = 1;
      write_lines(tb, 2, base + 0x4000 + n * 0x100, 2, 2);
      tb.drain();
      check_log(bench);
    }
  }
  finish(bench);
}
