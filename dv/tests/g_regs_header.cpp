// The register header against the engine and the register table of the specification
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <regex>
#include <set>
#include <string>
#include <vector>

#include "../../include/sme_regs.h"
#include "g_common.h"

using namespace sme_tb;

namespace {

enum class Access { RO, RW, RW1C, WO };

// The register table as the specification gives it: offset, access, reset value and the bits a
// write of all ones leaves set (for RW1C, the bits an event can set)
struct SpecRegister {
  const char* name;
  uint16_t offset;
  Access access;
  uint32_t reset;
  uint32_t bits;
};

const SpecRegister kSpec[] = {
    {"ID", 0x000, Access::RO, 0x534D4501, 0},
    {"CTRL", 0x004, Access::RW, 0, 0x3},
    {"STATUS", 0x008, Access::RO, 0x1, 0},
    {"PROT_BASE_LO", 0x010, Access::RW, 0, 0xC0000000},
    {"PROT_BASE_HI", 0x014, Access::RW, 0, 0xFF},
    {"PROT_SIZE", 0x018, Access::RW, 0, 0x7},
    {"META_BASE_LO", 0x01C, Access::RW, 0, 0xF0000000},
    {"META_BASE_HI", 0x020, Access::RW, 0, 0xFF},
    {"REGION_CTRL", 0x024, Access::RW, 0, 0x1},
    {"LOG_STATUS", 0x040, Access::RO, 0, 0},
    {"LOG_ADDR_LO", 0x044, Access::RO, 0, 0},
    {"LOG_ADDR_HI", 0x048, Access::RO, 0, 0},
    {"LOG_INFO", 0x04C, Access::RO, 0, 0},
    {"LOG_POP", 0x050, Access::WO, 0, 0},
    {"IRQ_STATUS", 0x060, Access::RW1C, 0, 0x3},
    {"IRQ_ENABLE", 0x064, Access::RW, 0, 0x3},
    {"STAT_CTRL", 0x070, Access::WO, 0, 0},
    {"STAT_RD_BYPASS", 0x080, Access::RO, 0, 0},
    {"STAT_WR_BYPASS", 0x084, Access::RO, 0, 0},
    {"STAT_RD_XTS", 0x088, Access::RO, 0, 0},
    {"STAT_WR_XTS", 0x08C, Access::RO, 0, 0},
    {"STAT_RD_GCM", 0x090, Access::RO, 0, 0},
    {"STAT_WR_GCM", 0x094, Access::RO, 0, 0},
    {"STAT_META_HIT", 0x098, Access::RO, 0, 0},
    {"STAT_META_MISS", 0x09C, Access::RO, 0, 0},
    {"STAT_WALKS", 0x0A0, Access::RO, 0, 0},
    {"STAT_EVICTIONS", 0x0A4, Access::RO, 0, 0},
    {"STAT_REKEYS", 0x0A8, Access::RO, 0, 0},
    {"STAT_POISON", 0x0AC, Access::RO, 0, 0},
    {"STAT_SLVERR", 0x0B0, Access::RO, 0, 0},
    {"STAT_PF_ISSUED", 0x0B4, Access::RO, 0, 0},
    {"STAT_PF_DROPPED", 0x0B8, Access::RO, 0, 0},
    {"STAT_PF_USED", 0x0BC, Access::RO, 0, 0},
    {"STAT_ERR_1", 0x0C4, Access::RO, 0, 0},
    {"STAT_ERR_2", 0x0C8, Access::RO, 0, 0},
    {"STAT_ERR_3", 0x0CC, Access::RO, 0, 0},
    {"STAT_ERR_4", 0x0D0, Access::RO, 0, 0},
    {"STAT_ERR_5", 0x0D4, Access::RO, 0, 0},
    {"STAT_ERR_6", 0x0D8, Access::RO, 0, 0},
    {"STAT_ERR_7", 0x0DC, Access::RO, 0, 0},
    {"STAT_ERR_8", 0x0E0, Access::RO, 0, 0},
    {"STAT_ERR_9", 0x0E4, Access::RO, 0, 0},
    {"STAT_ERR_10", 0x0E8, Access::RO, 0, 0},
    {"STAT_ERR_11", 0x0EC, Access::RO, 0, 0},
    {"STAT_ERR_12", 0x0F0, Access::RO, 0, 0},
};

// Fields as the specification gives them. A field the specification leaves unnamed has no name
// here, and the header may call it what it likes.
struct SpecField {
  const char* reg;
  const char* name;
  unsigned lsb;
  unsigned width;
};

const SpecField kFields[] = {
    {"CTRL", "CFG_LOCK", 0, 1},
    {"CTRL", "LOCKDOWN_EN", 1, 1},
    {"STATUS", "RUN", 0, 1},
    {"STATUS", "REGION_VALID", 1, 1},
    {"STATUS", "BUILT", 2, 1},
    {"STATUS", "LOCKDOWN", 3, 1},
    {"STATUS", "BUILDING", 4, 1},
    {"PROT_BASE_LO", nullptr, 30, 2},
    {"PROT_BASE_HI", nullptr, 0, 8},
    {"PROT_SIZE", nullptr, 0, 3},
    {"META_BASE_LO", nullptr, 28, 4},
    {"META_BASE_HI", nullptr, 0, 8},
    {"REGION_CTRL", "ENABLE", 0, 1},
    {"REGION_CTRL", "BUILD", 1, 1},
    {"LOG_STATUS", nullptr, 0, 5},
    {"LOG_STATUS", nullptr, 16, 16},
    {"LOG_ADDR_HI", nullptr, 0, 8},
    {"LOG_INFO", "CLASS", 0, 4},
    {"LOG_INFO", "KEYID", 8, 7},
    {"LOG_INFO", "VALID", 31, 1},
    {"LOG_POP", nullptr, 0, 1},
    {"IRQ_STATUS", "LOG", 0, 1},
    {"IRQ_STATUS", "LOG_OVERFLOW", 1, 1},
    {"IRQ_ENABLE", "LOG", 0, 1},
    {"IRQ_ENABLE", "LOG_OVERFLOW", 1, 1},
    {"STAT_CTRL", nullptr, 0, 1},
};

// Other constants the specification fixes
const std::map<std::string, uint64_t> kConstants = {
    {"SME_ID_VALUE", 0x534D4501},
    {"SME_PROT_SIZE_SEL_MAX", 4},
    {"SME_PROT_SIZE_LOG2_MIN", 30},
    {"SME_LOG_DEPTH", 16},
    {"SME_LOG_CLASS_PROTOCOL", 1},
    {"SME_LOG_CLASS_DATA_TAG", 2},
    {"SME_LOG_CLASS_CTR_TAG", 3},
    {"SME_LOG_CLASS_NODE_TAG", 4},
    {"SME_LOG_CLASS_DATA_POISON", 5},
    {"SME_LOG_CLASS_META_POISON", 6},
    {"SME_LOG_CLASS_DRAM_RDERR", 7},
    {"SME_LOG_CLASS_DRAM_WRERR", 8},
    {"SME_LOG_CLASS_REKEY_TAG", 9},
    {"SME_LOG_CLASS_REKEY_KEY", 10},
    {"SME_LOG_CLASS_EVICT_FAIL", 11},
    {"SME_LOG_CLASS_META_WRERR", 12},
};

// The preprocessor's view of a few names, to show that the text read below is the header compiled
#define SME_TEXT(x) #x
#define SME_EXPAND(x) SME_TEXT(x)
const std::map<std::string, std::string> kCompiled = {
    {"SME_REG_ID", SME_EXPAND(SME_REG_ID)},
    {"SME_REG_IRQ_ENABLE", SME_EXPAND(SME_REG_IRQ_ENABLE)},
    {"SME_REG_STAT_CTRL", SME_EXPAND(SME_REG_STAT_CTRL)},
    {"SME_REG_STAT_ERR_11", SME_EXPAND(SME_REG_STAT_ERR_11)},
    {"SME_LOG_INFO_KEYID_MASK", SME_EXPAND(SME_LOG_INFO_KEYID_MASK)},
};

struct Define {
  std::string text;
  uint64_t value = 0;
  bool plain = false;  // a plain integer literal
};

// The compiler cache may turn __FILE__ into a path relative to the build folder, so the runner
// names the header
std::string header_path() {
  if (const char* path = std::getenv("SME_REGS_HEADER")) return path;
  std::string source = __FILE__;
  return source.substr(0, source.rfind('/') + 1) + "../../include/sme_regs.h";
}

std::map<std::string, Define> read_header(Tb& tb) {
  std::ifstream file(header_path());
  tb.check(file.good(), "cannot open %s", header_path().c_str());
  std::map<std::string, Define> defines;
  std::regex define_line(R"(^\s*#\s*define\s+(SME_\w+)\s+(.*?)\s*(/\*.*)?$)");
  std::regex literal(R"(^\(?\s*(0[xX][0-9a-fA-F]+|[0-9]+)[uUlL]*\s*\)?$)");
  std::string line;
  while (std::getline(file, line)) {
    std::smatch match;
    if (!std::regex_match(line, match, define_line)) continue;
    Define define;
    define.text = match[2];
    std::smatch number;
    if (std::regex_match(define.text, number, literal)) {
      define.plain = true;
      define.value = std::strtoull(number[1].str().c_str(), nullptr, 0);
    }
    defines[match[1]] = define;
  }
  return defines;
}

const SpecRegister* spec_register(const std::string& name) {
  for (const SpecRegister& reg : kSpec)
    if (name == reg.name) return &reg;
  return nullptr;
}

std::string field_prefix(const SpecField& spec) {
  std::string reg = spec.reg;
  return reg.rfind("IRQ_", 0) == 0 ? std::string("SME_IRQ_") : "SME_" + reg + "_";
}

// Every error is collected, so one run lists every disagreement
struct Findings {
  Tb& tb;
  std::vector<std::string> errors;
  void add(const std::string& error) { errors.push_back(error); }
  void expect(bool ok, const std::string& error) {
    tb.count_check();
    if (!ok) add(error);
  }
  std::string text(const char* what) const {
    if (errors.empty()) return "";
    std::string text = strf("\n%s: %zu disagreements", what, errors.size());
    for (const std::string& error : errors) text += "\n  " + error;
    return text;
  }
};

// Sets LOG in SME_IRQ_STATUS with a poisoned read of a bypass line
void raise_log_event(Tb& tb) {
  uint64_t line = g_tests::kPlainBase;
  tb.dram.set_read_fault(line, DramModel::READ_POISON);
  tb.cache.read(1, line, 0, g_tests::kBypassKey);
  tb.drain();
  tb.dram.set_read_fault(line, DramModel::READ_OK);
  tb.tick(32);
}

}  // namespace

SME_TEST(g_regs_header, 1) {
  tb.set_watchdog(tb.cycle() + 400000);
  Findings header{tb, {}};
  Findings engine{tb, {}};
  std::map<std::string, Define> defines = read_header(tb);
  header.expect(!defines.empty(), "no SME_ define found in " + header_path());

  // the text read here is what the compiler saw
  for (auto& [name, compiled] : kCompiled) {
    auto found = defines.find(name);
    std::string text = found == defines.end() ? name : found->second.text;
    header.expect(text == compiled, "text of " + name + " reads '" + text + "', the compiler saw '" + compiled + "'");
  }

  // every register of the specification is named with its offset
  for (const SpecRegister& reg : kSpec) {
    std::string name = std::string("SME_REG_") + reg.name;
    auto found = defines.find(name);
    if (found == defines.end()) {
      header.add(strf("%s (offset 0x%03x) is not in the header", name.c_str(), reg.offset));
      continue;
    }
    header.expect(found->second.plain, name + " is not a plain constant: " + found->second.text);
    header.expect(found->second.value == reg.offset,
                  strf("%s is 0x%03llx, the specification has 0x%03x", name.c_str(),
                       static_cast<unsigned long long>(found->second.value), reg.offset));
  }

  // every offset the header names is a register of the specification
  std::set<uint64_t> named;
  for (auto& [name, define] : defines) {
    if (name.rfind("SME_REG_", 0) != 0) continue;
    named.insert(define.value);
    if (!spec_register(name.substr(8)))
      header.add(strf("%s = %s names no register of the specification", name.c_str(), define.text.c_str()));
  }

  // fields: a SHIFT and a MASK of one contiguous run, matching a field of the specification
  for (auto& [name, define] : defines) {
    size_t cut = name.rfind("_MASK");
    if (cut == std::string::npos || cut + 5 != name.size()) continue;
    std::string field = name.substr(0, cut);
    auto shift = defines.find(field + "_SHIFT");
    if (shift == defines.end()) {
      header.add(name + " has no " + field + "_SHIFT");
      continue;
    }
    uint64_t mask = define.value;
    unsigned lsb = static_cast<unsigned>(shift->second.value);
    unsigned width = 0;
    while (lsb + width < 32 && ((mask >> (lsb + width)) & 1)) width++;
    bool contiguous = width > 0 && mask == (((uint64_t(1) << width) - 1) << lsb);
    header.expect(contiguous, strf("%s = 0x%08llx is not one run of bits from %s = %u", name.c_str(),
                                   static_cast<unsigned long long>(mask), shift->first.c_str(), lsb));

    // the field's prefix names its register, and SME_IRQ_ serves both IRQ registers
    bool match = false;
    for (const SpecField& spec : kFields) {
      std::string prefix = field_prefix(spec);
      if (field.rfind(prefix, 0) != 0) continue;
      bool same_name = !spec.name || field.substr(prefix.size()) == spec.name;
      match |= same_name && spec.lsb == lsb && spec.width == width;
    }
    header.expect(match, strf("%s (bits %u to %u) matches no field of the specification", field.c_str(),
                                         lsb + width - 1, lsb));
  }

  // named fields of the specification are all in the header
  for (const SpecField& spec : kFields) {
    if (!spec.name) continue;
    std::string name = field_prefix(spec) + spec.name;
    header.expect(defines.count(name + "_MASK") && defines.count(name + "_SHIFT"),
                  name + "_MASK or _SHIFT is not in the header");
  }

  // other constants
  for (auto& [name, value] : kConstants) {
    auto found = defines.find(name);
    header.expect(found != defines.end() && found->second.value == value,
                  strf("%s should be %llu", name.c_str(), static_cast<unsigned long long>(value)));
  }

  // the engine: reset values, reached through the header's offsets where it has them
  auto offset_of = [&](const SpecRegister& reg) {
    auto found = defines.find(std::string("SME_REG_") + reg.name);
    return found != defines.end() ? uint16_t(found->second.value) : reg.offset;
  };
  for (const SpecRegister& reg : kSpec) {
    ApbResult result = tb.apb_read(offset_of(reg));
    engine.expect(!result.slverr, strf("read of SME_%s at 0x%03x got PSLVERR", reg.name, offset_of(reg)));
    engine.expect(result.data == reg.reset, strf("SME_%s reads 0x%08x after reset, expected 0x%08x", reg.name,
                                                 result.data, reg.reset));
  }

  // write all ones and read back exactly the specified bits; CTRL last, because CFG_LOCK sticks
  ApbResult result;
  for (const SpecRegister& reg : kSpec) {
    if (reg.access != Access::RW || std::string(reg.name) == "CTRL") continue;
    uint16_t offset = offset_of(reg);
    uint32_t ones = 0xFFFFFFFF;
    // BUILD needs a fresh internal key, so REGION_CTRL takes all ones but BUILD
    if (std::string(reg.name) == "REGION_CTRL") {
      tb.apb_write(SME_REG_PROT_BASE_LO, 0);
      tb.apb_write(SME_REG_PROT_BASE_HI, 0);
      tb.apb_write(SME_REG_PROT_SIZE, 0);
      tb.apb_write(SME_REG_META_BASE_LO, 0x40000000);
      tb.apb_write(SME_REG_META_BASE_HI, 0);
      ones = ~(1u << 1);
    }
    result = tb.apb_write(offset, ones);
    engine.expect(!result.slverr, strf("RW SME_%s: write of 0x%08x got PSLVERR", reg.name, ones));
    uint32_t read = tb.apb_read(offset).data;
    engine.expect(read == reg.bits, strf("RW SME_%s: all ones read back as 0x%08x, expected 0x%08x", reg.name, read,
                                         reg.bits));
    result = tb.apb_write(offset, 0);
    read = tb.apb_read(offset).data;
    engine.expect(!result.slverr && read == 0, strf("RW SME_%s: zero read back as 0x%08x", reg.name, read));
  }

  // read-only and write-only registers
  for (const SpecRegister& reg : kSpec) {
    uint16_t offset = offset_of(reg);
    if (reg.access == Access::RO) {
      uint32_t before = tb.apb_read(offset).data;
      result = tb.apb_write(offset, 0xFFFFFFFF);
      uint32_t after = tb.apb_read(offset).data;
      engine.expect(!result.slverr, strf("RO SME_%s: write got PSLVERR", reg.name));
      engine.expect(after == before, strf("RO SME_%s: 0x%08x became 0x%08x after a write of all ones", reg.name,
                                          before, after));
    } else if (reg.access == Access::WO) {
      result = tb.apb_write(offset, 0xFFFFFFFF);
      engine.expect(!result.slverr, strf("WO SME_%s: write got PSLVERR", reg.name));
      ApbResult read = tb.apb_read(offset);
      engine.expect(!read.slverr && read.data == 0, strf("WO SME_%s: read 0x%08x (PSLVERR %d), expected 0", reg.name,
                                                         read.data, read.slverr));
    }
  }

  // RW1C: all ones from zero sets nothing, an event sets LOG, zero keeps it, one clears it
  tb.program_key(g_tests::kBypassKey, MODE_BYPASS, g_tests::make_key(1));
  tb.apb_write(SME_REG_IRQ_STATUS, 0xFFFFFFFF);
  engine.expect(tb.apb_read(SME_REG_IRQ_STATUS).data == 0, "RW1C SME_IRQ_STATUS: all ones set a bit");
  raise_log_event(tb);
  uint32_t status = tb.apb_read(SME_REG_IRQ_STATUS).data;
  engine.expect(status == SME_IRQ_LOG_MASK, strf("SME_IRQ_STATUS 0x%08x after a poisoned read, expected LOG", status));
  tb.apb_write(SME_REG_IRQ_STATUS, 0);
  status = tb.apb_read(SME_REG_IRQ_STATUS).data;
  engine.expect(status == SME_IRQ_LOG_MASK, strf("RW1C SME_IRQ_STATUS: writing 0 changed it to 0x%08x", status));
  tb.apb_write(SME_REG_IRQ_STATUS, SME_IRQ_LOG_MASK);
  status = tb.apb_read(SME_REG_IRQ_STATUS).data;
  engine.expect(status == 0, strf("RW1C SME_IRQ_STATUS: writing 1 left 0x%08x", status));

  // the log fields of that event through the header's masks and shifts
  uint32_t info = tb.apb_read(SME_REG_LOG_INFO).data;
  uint32_t log_status = tb.apb_read(SME_REG_LOG_STATUS).data;
  engine.expect((log_status & SME_LOG_STATUS_COUNT_MASK) >> SME_LOG_STATUS_COUNT_SHIFT == 1,
                strf("SME_LOG_STATUS 0x%08x, expected one entry waiting", log_status));
  uint32_t addr = tb.apb_read(SME_REG_LOG_ADDR_LO).data;
  engine.expect(addr == uint32_t(g_tests::kPlainBase), strf("SME_LOG_ADDR_LO 0x%08x, expected 0x%08x", addr,
                                                            uint32_t(g_tests::kPlainBase)));
  engine.expect((info & SME_LOG_INFO_CLASS_MASK) >> SME_LOG_INFO_CLASS_SHIFT == SME_LOG_CLASS_DATA_POISON &&
                    (info & SME_LOG_INFO_KEYID_MASK) >> SME_LOG_INFO_KEYID_SHIFT == g_tests::kBypassKey &&
                    (info & SME_LOG_INFO_VALID_MASK),
                strf("SME_LOG_INFO 0x%08x, expected DATA_POISON of key ID %u with VALID", info, g_tests::kBypassKey));
  tb.apb_write(SME_REG_LOG_POP, SME_LOG_POP_POP_MASK);
  log_status = tb.apb_read(SME_REG_LOG_STATUS).data;
  engine.expect(log_status == 0, strf("SME_LOG_STATUS 0x%08x after the pop", log_status));

  // CTRL: all ones sets both bits, and CFG_LOCK then refuses the region registers
  tb.apb_write(SME_REG_CTRL, 0xFFFFFFFF);
  uint32_t ctrl = tb.apb_read(SME_REG_CTRL).data;
  engine.expect(ctrl == (SME_CTRL_CFG_LOCK_MASK | SME_CTRL_LOCKDOWN_EN_MASK),
                strf("RW SME_CTRL: all ones read back as 0x%08x, expected 0x00000003", ctrl));
  tb.apb_write(SME_REG_CTRL, 0);
  ctrl = tb.apb_read(SME_REG_CTRL).data;
  engine.expect(ctrl == 0x3, strf("SME_CTRL 0x%08x after writing 0, CFG_LOCK and LOCKDOWN_EN must stay", ctrl));
  engine.expect(tb.apb_write(SME_REG_PROT_SIZE, 1).slverr, "SME_PROT_SIZE write accepted under CFG_LOCK");

  // every other word offset is unmapped, between the registers and after them
  std::set<uint16_t> mapped;
  for (const SpecRegister& reg : kSpec) mapped.insert(reg.offset);
  unsigned unmapped = 0;
  for (uint16_t offset = 0; offset < 0x1000; offset += 4) {
    if (mapped.count(offset)) continue;
    unmapped++;
    ApbResult read = tb.apb_read(offset);
    ApbResult write = tb.apb_write(offset, 0xFFFFFFFF);
    engine.expect(read.slverr && write.slverr, strf("unmapped offset 0x%03x: read PSLVERR %d, write PSLVERR %d",
                                                    offset, read.slverr, write.slverr));
    if (named.count(offset)) header.add(strf("the header names unmapped offset 0x%03x", offset));
  }
  tb.note("%zu registers, %u unmapped word offsets, %zu header defines", mapped.size(), unmapped, defines.size());

  tb.check(header.errors.empty() && engine.errors.empty(), "register header test%s%s",
           header.text("include/sme_regs.h against the specification").c_str(),
           engine.text("engine against the specification").c_str());
}
