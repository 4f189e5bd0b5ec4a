// Line fields, metadata layout and burst shapes
#include <cstdio>

#include "sme_ref.h"

namespace sme_ref {

const char* name(Mode mode) {
  static const char* names[] = {"off", "bypass", "xts", "gcm"};
  return names[static_cast<unsigned>(mode) & 3];
}

const char* name(KeyStatus status) {
  static const char* names[] = {"OK", "BAD_CMD", "BAD_KEYID", "NOT_STAGED", "NOT_BUILT", "IN_USE"};
  unsigned index = static_cast<unsigned>(status);
  return index < 6 ? names[index] : "?";
}

const char* name(Refusal refusal) {
  static const char* names[] = {"none", "keyid", "shape", "area", "lockdown"};
  unsigned index = static_cast<unsigned>(refusal);
  return index < 5 ? names[index] : "?";
}

const char* name(LogClass log_class) {
  static const char* names[] = {"NONE",        "PROTOCOL",   "DATA_TAG",   "CTR_TAG",
                                "NODE_TAG",    "DATA_POISON", "META_POISON", "DRAM_RDERR",
                                "DRAM_WRERR",  "REKEY_TAG",  "REKEY_KEY",  "EVICT_FAIL",
                                "META_WRERR"};
  unsigned index = static_cast<unsigned>(log_class);
  return index < 13 ? names[index] : "?";
}

// Field access

uint64_t get_bits(const Line& line, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned k = 0; k < width; k++) {
    unsigned bit = lsb + k;
    value |= uint64_t((line[bit / 8] >> (bit % 8)) & 1) << k;
  }
  return value;
}

void set_bits(Line& line, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned k = 0; k < width; k++) {
    unsigned bit = lsb + k;
    uint8_t mask = static_cast<uint8_t>(1u << (bit % 8));
    if ((value >> k) & 1)
      line[bit / 8] |= mask;
    else
      line[bit / 8] &= static_cast<uint8_t>(~mask);
  }
}

Line merge(const Line& old_data, const Line& new_data, Strobe strobes) {
  Line out = old_data;
  for (unsigned k = 0; k < kLineBytes; k++)
    if ((strobes >> k) & 1) out[k] = new_data[k];
  return out;
}

std::string hex(const Line& line) {
  // byte 63 first, as the 512-bit bus reads
  std::string text;
  char buffer[4];
  for (int k = kLineBytes - 1; k >= 0; k--) {
    std::snprintf(buffer, sizeof buffer, "%02x", line[k]);
    text += buffer;
  }
  return text;
}

Line line_of(uint64_t seed) {
  Line line{};
  uint64_t state = seed * 0x9E3779B97F4A7C15ull + 0x632BE59BD9B4E019ull;
  for (unsigned k = 0; k < kLineBytes; k += 8) {
    state ^= state >> 29;
    state *= 0xBF58476D1CE4E5B9ull;
    state ^= state >> 32;
    for (unsigned b = 0; b < 8; b++) line[k + b] = static_cast<uint8_t>(state >> (8 * b));
  }
  return line;
}

// Metadata lines

MacSlot get_mac_slot(const Line& mac_line, unsigned slot) {
  MacSlot value;
  value.tag = get_bits(mac_line, 64 * slot, 56);
  value.keyid = static_cast<unsigned>(get_bits(mac_line, 64 * slot + 56, 7));
  value.reserved = get_bits(mac_line, 64 * slot + 63, 1) != 0;
  return value;
}

void set_mac_slot(Line& mac_line, unsigned slot, const MacSlot& value) {
  set_bits(mac_line, 64 * slot, 56, value.tag);
  set_bits(mac_line, 64 * slot + 56, 7, value.keyid);
  set_bits(mac_line, 64 * slot + 63, 1, value.reserved ? 1 : 0);
}

Line pack(const CounterLine& counter) {
  Line line{};
  for (unsigned i = 0; i < kPageLines; i++) set_bits(line, 6 * i, 6, counter.minor[i]);
  set_bits(line, 384, 58, counter.major);
  set_bits(line, 442, 14, counter.reserved);
  set_bits(line, 456, 56, counter.tag);
  return line;
}

CounterLine unpack_counter(const Line& line) {
  CounterLine counter;
  for (unsigned i = 0; i < kPageLines; i++) counter.minor[i] = static_cast<uint8_t>(get_bits(line, 6 * i, 6));
  counter.major = get_bits(line, 384, 58);
  counter.reserved = static_cast<uint16_t>(get_bits(line, 442, 14));
  counter.tag = get_bits(line, 456, 56);
  return counter;
}

Line pack(const TreeNode& node) {
  Line line{};
  for (unsigned j = 0; j < 8; j++) set_bits(line, 56 * j, 56, node.version[j]);
  set_bits(line, 448, 8, node.reserved);
  set_bits(line, 456, 56, node.tag);
  return line;
}

TreeNode unpack_node(const Line& line) {
  TreeNode node;
  for (unsigned j = 0; j < 8; j++) node.version[j] = get_bits(line, 56 * j, 56);
  node.reserved = static_cast<uint8_t>(get_bits(line, 448, 8));
  node.tag = get_bits(line, 456, 56);
  return node;
}

// Region map

unsigned RegionMap::node_levels() const {
  unsigned levels = 0;
  uint64_t count = pages();
  while (count > 64) {
    count = (count + 7) / 8;
    levels++;
  }
  return levels;
}

uint64_t RegionMap::level_nodes(unsigned level) const {
  uint64_t count = pages();
  for (unsigned k = 0; k < level; k++) count = (count + 7) / 8;
  return count;
}

bool RegionMap::in_region(uint64_t addr) const { return addr >= prot_base && addr - prot_base < prot_size; }

bool RegionMap::in_meta(uint64_t addr) const { return addr >= meta_base && addr - meta_base < prot_size / 4; }

uint32_t RegionMap::line_index(uint64_t addr) const {
  return static_cast<uint32_t>((addr - prot_base) / kLineBytes) & 0x0FFFFFFFu;
}

uint64_t RegionMap::mac_line_addr(uint64_t addr) const { return meta_base + (line_index(addr) / 8) * kLineBytes; }

unsigned RegionMap::mac_slot(uint64_t addr) const { return line_index(addr) % 8; }

uint64_t RegionMap::counter_line_addr(uint64_t addr) const {
  return meta_base + prot_size / 8 + (line_index(addr) / kPageLines) * kLineBytes;
}

uint64_t RegionMap::level_base(unsigned level) const {
  uint64_t base = meta_base + prot_size / 8;
  for (unsigned k = 0; k < level; k++) base += level_nodes(k) * kLineBytes;
  return base;
}

uint64_t RegionMap::node_addr(unsigned level, uint64_t index) const { return level_base(level) + index * kLineBytes; }

uint64_t RegionMap::meta_end() const { return level_base(node_levels() + 1); }

MetaKind RegionMap::meta_kind(uint64_t addr, unsigned* level) const {
  if (!in_meta(addr)) return MetaKind::None;
  if (addr < level_base(0)) return MetaKind::Mac;
  unsigned levels = node_levels();
  for (unsigned k = 0; k <= levels; k++) {
    if (addr < level_base(k + 1)) {
      if (level) *level = k;
      return k == 0 ? MetaKind::Counter : MetaKind::Node;
    }
  }
  return MetaKind::Unused;
}

uint64_t RegionMap::mac_data_line(uint64_t mac_line_addr, unsigned slot) const {
  return prot_base + (((mac_line_addr - meta_base) / kLineBytes) * 8 + slot) * kLineBytes;
}

uint64_t RegionMap::counter_page(uint64_t counter_line_addr) const {
  return (counter_line_addr - level_base(0)) / kLineBytes;
}

// Bursts

bool shape_ok(const AxReq& req) {
  if (req.burst != static_cast<uint8_t>(BurstType::Incr) && req.burst != static_cast<uint8_t>(BurstType::Wrap))
    return false;
  if (req.size != 6 || req.lock) return false;
  if (req.burst == static_cast<uint8_t>(BurstType::Incr)) {
    uint64_t last = (req.addr & ~uint64_t{63}) + uint64_t{req.len} * kLineBytes;
    return (last >> 12) == (req.addr >> 12);
  }
  bool len_ok = req.len == 1 || req.len == 3 || req.len == 7 || req.len == 15;
  return len_ok && (req.addr % kLineBytes) == 0;
}

std::vector<uint64_t> burst_lines(const AxReq& req) {
  std::vector<uint64_t> lines;
  uint64_t start = req.addr & kAddrMask & ~uint64_t{63};
  unsigned beats = unsigned{req.len} + 1;
  bool wrap = req.burst == static_cast<uint8_t>(BurstType::Wrap) && shape_ok(req);
  uint64_t window = uint64_t{beats} * kLineBytes;
  uint64_t window_base = wrap ? start - start % window : start;
  for (unsigned i = 0; i < beats; i++) {
    if (wrap)
      lines.push_back(window_base + (start - window_base + uint64_t{i} * kLineBytes) % window);
    else
      lines.push_back((start + uint64_t{i} * kLineBytes) & kAddrMask);
  }
  return lines;
}

}  // namespace sme_ref
