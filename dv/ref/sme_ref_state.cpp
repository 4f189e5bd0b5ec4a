// Key table, registers, GCM counters and the IV monitor
#include <algorithm>
#include <stdexcept>

#include "sme_ref.h"

namespace sme_ref {

// Key table

void KeyTable::reset() {
  entries_.assign(num_keys_, KeyEntry{});
  staged_data_ = Key{};
  staged_tweak_ = Key{};
  data_loaded_ = false;
  tweak_loaded_ = false;
  internal_ = Key{};
  internal_fresh_ = false;
}

const KeyEntry& KeyTable::entry(unsigned keyid) const {
  static const KeyEntry off{};
  return keyid < num_keys_ ? entries_[keyid] : off;
}

KeyStatus KeyTable::command(KeyCmd cmd, unsigned keyid, Mode mode, const Key& key, bool region_built,
                            bool building) {
  KeyStatus status = KeyStatus::Ok;
  switch (cmd) {
    case KeyCmd::LoadData:
      staged_data_ = key;
      data_loaded_ = true;
      return KeyStatus::Ok;

    case KeyCmd::LoadTweak:
      staged_tweak_ = key;
      tweak_loaded_ = true;
      return KeyStatus::Ok;

    case KeyCmd::Commit:
      if (keyid >= num_keys_)
        status = KeyStatus::BadKeyId;
      else if (mode == Mode::Off)
        status = KeyStatus::BadCmd;
      else if ((mode == Mode::Xts && !(data_loaded_ && tweak_loaded_)) || (mode == Mode::Gcm && !data_loaded_))
        status = KeyStatus::NotStaged;
      else if (mode == Mode::Gcm && !region_built)
        status = KeyStatus::NotBuilt;
      if (status == KeyStatus::Ok) entries_[keyid] = KeyEntry{mode, staged_data_, staged_tweak_};
      break;

    case KeyCmd::CommitInternal:
      status = data_loaded_ ? KeyStatus::Ok : KeyStatus::NotStaged;
      if (status == KeyStatus::Ok && building) status = KeyStatus::InUse;
      if (status == KeyStatus::Ok)
        for (const KeyEntry& entry : entries_)
          if (entry.mode == Mode::Gcm) status = KeyStatus::InUse;
      if (status == KeyStatus::Ok) {
        internal_ = staged_data_;
        internal_fresh_ = true;
      }
      break;

    case KeyCmd::Zeroize:
      if (keyid >= num_keys_) return KeyStatus::BadKeyId;
      entries_[keyid] = KeyEntry{};
      return KeyStatus::Ok;

    default:
      return KeyStatus::BadCmd;
  }

  // both commits clear the staging halves whatever their status
  staged_data_ = Key{};
  staged_tweak_ = Key{};
  data_loaded_ = false;
  tweak_loaded_ = false;
  return status;
}

// Registers

bool Registers::LogEntry::operator<(const LogEntry& other) const {
  if (log_class != other.log_class) return log_class < other.log_class;
  if (addr != other.addr) return addr < other.addr;
  return keyid < other.keyid;
}

bool Registers::LogEntry::operator==(const LogEntry& other) const {
  return log_class == other.log_class && addr == other.addr && keyid == other.keyid;
}

void Registers::reset() { *this = Registers{}; }

RegionMap Registers::region() const {
  RegionMap region;
  region.prot_base = (uint64_t{prot_base_hi_ & 0xFF} << 32) | (prot_base_lo_ & 0xC0000000u);
  region.prot_size = kGiB << std::min<uint32_t>(prot_size_ & 7, 4);
  region.meta_base = (uint64_t{meta_base_hi_ & 0xFF} << 32) | (meta_base_lo_ & 0xF0000000u);
  return region;
}

bool Registers::valid_region(const RegionMap& region, unsigned size_sel) const {
  if (size_sel > 4) return false;
  uint64_t quarter = region.prot_size / 4;
  if (region.prot_base % region.prot_size != 0) return false;
  if (region.meta_base % quarter != 0) return false;
  bool overlap = region.meta_base < region.prot_base + region.prot_size && region.prot_base < region.meta_base + quarter;
  return !overlap;
}

Registers::Access Registers::write(uint32_t addr, uint32_t data, uint8_t strb) {
  uint32_t mask = 0;
  for (int k = 0; k < 4; k++)
    if ((strb >> k) & 1) mask |= 0xFFu << (8 * k);
  auto update = [&](uint32_t& field, uint32_t bits) { field = (field & ~(mask & bits)) | (data & mask & bits); };
  Access access;

  switch (addr) {
    case reg::kId:
    case reg::kStatus:
    case reg::kLogStatus:
    case reg::kLogAddrLo:
    case reg::kLogAddrHi:
    case reg::kLogInfo:
      break;

    case reg::kCtrl:
      if (mask & 0xFF) {
        if (!cfg_lock_) lockdown_en_ = (data & reg::kCtrlLockdownEn) != 0;
        if (data & reg::kCtrlCfgLock) cfg_lock_ = true;
      }
      break;

    case reg::kProtBaseLo:
    case reg::kProtBaseHi:
    case reg::kProtSize:
    case reg::kMetaBaseLo:
    case reg::kMetaBaseHi:
      if (cfg_lock_ || enable_) {
        access.slverr = true;
        break;
      }
      if (addr == reg::kProtBaseLo) update(prot_base_lo_, 0xC0000000u);
      if (addr == reg::kProtBaseHi) update(prot_base_hi_, 0xFFu);
      if (addr == reg::kProtSize) update(prot_size_, 0x7u);
      if (addr == reg::kMetaBaseLo) update(meta_base_lo_, 0xF0000000u);
      if (addr == reg::kMetaBaseHi) update(meta_base_hi_, 0xFFu);
      break;

    case reg::kRegionCtrl:
      if (cfg_lock_) {
        access.slverr = true;
        break;
      }
      if (!(mask & 1)) break;
      if (data & 1) {
        if (!valid_region(region(), prot_size_ & 7))
          access.slverr = true;
        else
          enable_ = true;
      } else {
        enable_ = false;
        built_ = false;
      }
      break;

    case reg::kLogPop:
      if ((mask & 1) && (data & 1) && !log_.empty()) log_.pop_front();
      break;

    case reg::kIrqStatus:
      irq_status_ &= ~(data & mask & 3u);
      break;

    case reg::kIrqEnable:
      update(irq_enable_, 3u);
      break;

    default:
      access.slverr = true;
  }
  return access;
}

Registers::Access Registers::read(uint32_t addr) const {
  Access access;
  const LogEntry* head = log_.empty() ? nullptr : &log_.front();
  switch (addr) {
    case reg::kId:
      access.rdata = reg::kIdValue;
      break;
    case reg::kCtrl:
      access.rdata = (cfg_lock_ ? reg::kCtrlCfgLock : 0) | (lockdown_en_ ? reg::kCtrlLockdownEn : 0);
      break;
    case reg::kStatus:
      access.rdata = reg::kStatusRun | (enable_ ? reg::kStatusRegionValid : 0) | (built_ ? reg::kStatusBuilt : 0) |
                     (lockdown_ ? reg::kStatusLockdown : 0) | (building_ ? reg::kStatusBuilding : 0);
      break;
    case reg::kProtBaseLo:
      access.rdata = prot_base_lo_;
      break;
    case reg::kProtBaseHi:
      access.rdata = prot_base_hi_;
      break;
    case reg::kProtSize:
      access.rdata = prot_size_;
      break;
    case reg::kMetaBaseLo:
      access.rdata = meta_base_lo_;
      break;
    case reg::kMetaBaseHi:
      access.rdata = meta_base_hi_;
      break;
    case reg::kRegionCtrl:
      access.rdata = enable_ ? 1 : 0;
      break;
    case reg::kLogStatus:
      access.rdata = static_cast<uint32_t>(log_.size()) | (std::min<uint32_t>(log_lost_, 0xFFFF) << 16);
      break;
    case reg::kLogAddrLo:
      access.rdata = head ? static_cast<uint32_t>(head->addr) : 0;
      break;
    case reg::kLogAddrHi:
      access.rdata = head ? static_cast<uint32_t>((head->addr >> 32) & 0xFF) : 0;
      break;
    case reg::kLogInfo:
      access.rdata =
          head ? (static_cast<uint32_t>(head->log_class) | ((head->keyid & 0x7F) << 8) | reg::kInfoValid) : 0;
      break;
    case reg::kLogPop:
      access.rdata = 0;
      break;
    case reg::kIrqStatus:
      access.rdata = irq_status_;
      break;
    case reg::kIrqEnable:
      access.rdata = irq_enable_;
      break;
    default:
      access.slverr = true;
  }
  return access;
}

bool Registers::push_log(const LogEntry& entry) {
  if (log_.size() < kLogDepth) {
    log_.push_back(entry);
    irq_status_ |= reg::kIrqLog;
    return true;
  }
  if (log_lost_ < 0xFFFF) log_lost_++;
  irq_status_ |= reg::kIrqLogOverflow;
  return false;
}

void Registers::drop_log(const LogEntry& entry) {
  auto found = std::find(log_.begin(), log_.end(), entry);
  if (found != log_.end()) log_.erase(found);
}

// GCM counters

void GcmState::reset(const RegionMap& region) {
  region_ = region;
  major_.clear();
  minor_.clear();
  slots_.clear();
  slot_history_.clear();
  overflows_ = 0;
}

GcmState::Counter GcmState::counter(uint64_t addr) const {
  uint64_t line_addr = addr & ~uint64_t{63};
  Counter value;
  auto major = major_.find(region_.line_index(line_addr) / kPageLines);
  if (major != major_.end()) value.major = major->second;
  auto minor = minor_.find(line_addr);
  if (minor != minor_.end()) value.minor = minor->second;
  return value;
}

MacSlot GcmState::slot(uint64_t addr) const {
  auto found = slots_.find(addr & ~uint64_t{63});
  return found == slots_.end() ? MacSlot{} : found->second;
}

CounterLine GcmState::counter_line(uint64_t page) const {
  CounterLine line;
  uint64_t page_base = region_.prot_base + page * kPageLines * kLineBytes;
  for (unsigned i = 0; i < kPageLines; i++)
    line.minor[i] = static_cast<uint8_t>(counter(page_base + i * kLineBytes).minor);
  auto major = major_.find(page);
  if (major != major_.end()) line.major = major->second;
  return line;
}

bool GcmState::next_counter(uint64_t addr, Counter& next) const {
  next = counter(addr);
  if (next.minor == 63) return false;
  next.minor++;
  return true;
}

Line GcmState::seal(uint64_t addr, unsigned keyid, const Key& key, const Counter& counter, const Line& plain) {
  uint64_t line_addr = addr & ~uint64_t{63};
  Line cipher{};
  Iv iv = gcm_data_iv(region_.line_index(line_addr), counter.major, counter.minor);
  Aad aad = gcm_data_aad(line_addr, keyid);
  MacSlot slot;
  slot.tag = gcm_encrypt(key, iv, aad.data(), aad.size(), &plain, &cipher);
  slot.keyid = keyid;
  minor_[line_addr] = static_cast<uint8_t>(counter.minor);
  major_[region_.line_index(line_addr) / kPageLines] = counter.major;
  slots_[line_addr] = slot;
  slot_history_[line_addr].push_back(slot);
  return cipher;
}

uint64_t GcmState::bump_major(uint64_t page) {
  uint64_t next = major_[page] + 1;
  major_[page] = next;
  uint64_t page_base = region_.prot_base + page * kPageLines * kLineBytes;
  for (unsigned i = 0; i < kPageLines; i++) minor_[page_base + i * kLineBytes] = 0;
  overflows_++;
  return next;
}

void GcmState::poison_slot(uint64_t addr, const Counter& counter) {
  uint64_t line_addr = addr & ~uint64_t{63};
  minor_[line_addr] = static_cast<uint8_t>(counter.minor);
  slots_[line_addr].tag = 0;
  slot_history_[line_addr].push_back(slots_[line_addr]);
}

void GcmState::set_line(uint64_t addr, const Counter& counter, const MacSlot& slot) {
  uint64_t line_addr = addr & ~uint64_t{63};
  minor_[line_addr] = static_cast<uint8_t>(counter.minor);
  slots_[line_addr] = slot;
  slot_history_[line_addr].push_back(slot);
}

void GcmState::allow_slot(uint64_t addr, const MacSlot& slot) { slot_history_[addr & ~uint64_t{63}].push_back(slot); }

void GcmState::set_minor(uint64_t addr, unsigned minor) { minor_[addr & ~uint64_t{63}] = static_cast<uint8_t>(minor); }

const std::vector<MacSlot>& GcmState::slot_history(uint64_t addr) const {
  static const std::vector<MacSlot> none;
  auto found = slot_history_.find(addr & ~uint64_t{63});
  return found == slot_history_.end() ? none : found->second;
}

// IV monitor

bool IvMonitor::use(const Key& key, const Iv& iv) { return seen_.emplace(std::make_pair(key, iv), seen_.size()).second; }

}  // namespace sme_ref
