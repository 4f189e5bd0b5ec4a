// Statistics counters
#include "sme_ref.h"

namespace sme_ref {

bool Stats::mapped(uint32_t addr) {
  if (addr == reg::kStatCtrl) return true;
  if (addr >= reg::kStatRdBypass && addr <= reg::kStatPfUsed && addr % 4 == 0) return true;
  return addr >= reg::stat_err(1) && addr <= reg::stat_err(12) && addr % 4 == 0;
}

Registers::Access Stats::read(uint32_t addr) const {
  Registers::Access access;
  switch (addr) {
    case reg::kStatCtrl:
      break;
    case reg::kStatRdBypass:
      access.rdata = lines(false, Mode::Bypass);
      break;
    case reg::kStatWrBypass:
      access.rdata = lines(true, Mode::Bypass);
      break;
    case reg::kStatRdXts:
      access.rdata = lines(false, Mode::Xts);
      break;
    case reg::kStatWrXts:
      access.rdata = lines(true, Mode::Xts);
      break;
    case reg::kStatRdGcm:
      access.rdata = lines(false, Mode::Gcm);
      break;
    case reg::kStatWrGcm:
      access.rdata = lines(true, Mode::Gcm);
      break;

    // Without a lookup both halves are zero, otherwise only their sum is known
    case reg::kStatMetaHit:
    case reg::kStatMetaMiss:
      access.exact = meta_lookups_ == 0;
      break;
    case reg::kStatWalks:
    case reg::kStatEvictions:
    case reg::kStatPfIssued:
    case reg::kStatPfDropped:
    case reg::kStatPfUsed:
      access.exact = !gcm_seen_;
      break;

    case reg::kStatRekeys:
      access.rdata = rekeys_;
      break;
    case reg::kStatPoison:
      access.rdata = poison_;
      break;
    case reg::kStatSlvErr:
      access.rdata = slverr_;
      break;
    default:
      if (mapped(addr))
        access.rdata = failures_[(addr - reg::kStatErrBase) / 4];
      else
        access.slverr = true;
  }
  return access;
}

void Stats::line(bool write, Mode mode) {
  uint32_t& count = (write ? writes_ : reads_)[static_cast<unsigned>(mode) & 3];
  count++;
  if (mode == Mode::Gcm) gcm_seen_ = true;
}

void Stats::read_beat(Resp resp, bool poison) {
  if (poison) poison_++;
  if (resp == Resp::SlvErr) slverr_++;
}

void Stats::b_response(Resp resp) {
  if (resp == Resp::SlvErr) slverr_++;
}

void Stats::failure(LogClass log_class) { failures_[static_cast<unsigned>(log_class) & 15]++; }

}  // namespace sme_ref
