#include <algorithm>

#include "hx_model.h"

namespace hx {

namespace {

// REGISTER MAP
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegCtrl = 0x004;
constexpr uint32_t kRegStatus = 0x008;
constexpr uint32_t kRegIrqStatus = 0x00C;
constexpr uint32_t kRegIrqEnable = 0x010;
constexpr uint32_t kRegSetLock = 0x014;
constexpr uint32_t kRegRefused = 0x018;
constexpr uint32_t kRegCommit = 0x01C;
constexpr uint32_t kRegStaging = 0x020;
constexpr uint32_t kRegCntJobs = 0x040;
constexpr uint32_t kRegCntVectors = 0x044;
constexpr uint32_t kRegCntErrors = 0x048;
constexpr uint32_t kRegCntNodesLo = 0x04C;
constexpr uint32_t kRegCntNodesHi = 0x050;
constexpr uint32_t kRegCntKsumLo = 0x054;
constexpr uint32_t kRegCntKsumHi = 0x058;
constexpr uint32_t kRegCntKdec = 0x05C;
constexpr uint32_t kRegErrlogStatus = 0x060;
constexpr uint32_t kRegErrlogPop = 0x064;
constexpr uint32_t kRegSets = 0x100;
constexpr uint32_t kRegSetsEnd = 0x200;
constexpr uint32_t kIdValue = 0x48580102;

constexpr uint8_t kIrqErr = 1u << 0;
constexpr uint8_t kIrqRefused = 1u << 1;
constexpr uint8_t kIrqLogOvf = 1u << 2;
constexpr uint8_t kIrqDone = 1u << 3;

}  // namespace

Detector::Detector() { reset(); }

void Detector::reset() { *this = Detector(0); }

Detector::Detector(int) {}

// APB

ApbResult Detector::apb_write(uint32_t addr, uint32_t data, uint8_t strb) {
  cleared_this_cycle_ = false;
  addr &= 0xFFC;
  ApbResult result;
  bool mapped = addr <= kRegErrlogPop || (addr >= kRegSets && addr < kRegSetsEnd);
  bool writable = addr == kRegCtrl || addr == kRegIrqStatus || addr == kRegIrqEnable ||
                  addr == kRegRefused || addr == kRegCommit ||
                  (addr >= kRegStaging && addr < kRegCntJobs);
  if (!mapped || !writable || (strb & 0xF) != 0xF) {
    result.pslverr = true;
    return result;
  }

  if (addr == kRegCtrl) {
    in_en_ = data & 1;
    if (data & 2) {
      cnt_jobs_ = cnt_vectors_ = cnt_errors_ = cnt_kdec_ = 0;
      cnt_nodes_ = cnt_ksum_ = 0;
      nodes_hi_latch_ = ksum_hi_latch_ = 0;
      cleared_this_cycle_ = cycle_marks_;
    }
  } else if (addr == kRegIrqStatus) {
    irq_status_ &= ~uint8_t(data & 0xF);
  } else if (addr == kRegIrqEnable) {
    irq_enable_ = data & 0xF;
  } else if (addr == kRegRefused) {
    refused_ &= ~uint8_t(data & 0xFF);
  } else if (addr == kRegCommit) {
    int set = data & 0x7;
    if (refs_[set] > 0) {
      refused_ |= uint8_t(1u << set);
      irq_status_ |= kIrqRefused;
      result.pslverr = true;
    } else {
      sets_[set] = staging_;
    }
  } else {
    auto regs = cfg_to_regs(staging_);
    regs[(addr - kRegStaging) / 4] = data;
    staging_ = cfg_from_regs(regs);
  }
  return result;
}

ApbResult Detector::apb_read(uint32_t addr) {
  cleared_this_cycle_ = false;
  addr &= 0xFFC;
  ApbResult result;
  if (addr >= kRegSets && addr < kRegSetsEnd) {
    int set = (addr - kRegSets) / 0x20;
    result.prdata = cfg_to_regs(sets_[set])[(addr % 0x20) / 4];
    return result;
  }
  if (addr >= kRegStaging && addr < kRegCntJobs) {
    result.prdata = cfg_to_regs(staging_)[(addr - kRegStaging) / 4];
    return result;
  }
  switch (addr) {
    case kRegId:
      result.prdata = kIdValue;
      break;
    case kRegCtrl:
      result.prdata = in_en_;
      break;
    case kRegStatus: {
      bool busy = jobs_in_flight_ > 0 || in_state_ != InState::kHeader;
      result.prdata = uint32_t(busy) | uint32_t(jobs_in_flight_ & 0xFF) << 8;
      break;
    }
    case kRegIrqStatus:
      result.prdata = irq_status_;
      break;
    case kRegIrqEnable:
      result.prdata = irq_enable_;
      break;
    case kRegSetLock:
      result.prdata = set_lock();
      break;
    case kRegRefused:
      result.prdata = refused_;
      break;
    case kRegCommit:
      result.prdata = 0;
      break;
    case kRegCntJobs:
      result.prdata = cnt_jobs_;
      break;
    case kRegCntVectors:
      result.prdata = cnt_vectors_;
      break;
    case kRegCntErrors:
      result.prdata = cnt_errors_;
      break;
    case kRegCntNodesLo:
      result.prdata = uint32_t(cnt_nodes_);
      nodes_hi_latch_ = uint32_t(cnt_nodes_ >> 32);
      break;
    case kRegCntNodesHi:
      result.prdata = nodes_hi_latch_;
      break;
    case kRegCntKsumLo:
      result.prdata = uint32_t(cnt_ksum_);
      ksum_hi_latch_ = uint32_t(cnt_ksum_ >> 32);
      break;
    case kRegCntKsumHi:
      result.prdata = ksum_hi_latch_;
      break;
    case kRegCntKdec:
      result.prdata = cnt_kdec_;
      break;
    case kRegErrlogStatus:
      result.prdata = uint32_t(errlog_.size());
      break;
    case kRegErrlogPop:
      if (!errlog_.empty()) {
        const Err& e = errlog_.front();
        result.prdata = 1u | uint32_t(e.status & 0xF) << 1 | uint32_t(e.tag) << 5 |
                        uint32_t(e.set & 0x7) << 13 | uint32_t(e.group) << 16;
        errlog_.pop_front();
      }
      break;
    default:
      result.pslverr = true;
      break;
  }
  return result;
}

uint8_t Detector::set_lock() const {
  uint8_t lock = 0;
  for (int s = 0; s < kNumSets; ++s)
    if (refs_[s] > 0) lock |= uint8_t(1u << s);
  return lock;
}

bool Detector::irq() const { return (irq_status_ & irq_enable_) != 0; }

// INPUT

bool Detector::in_ready() const { return in_en_ || in_state_ != InState::kHeader; }

void Detector::start_drop(uint8_t status) {
  drop_status_ = status;
  in_state_ = InState::kDrop;
}

void Detector::in_beat(const uint32_t words[8], bool last) {
  cleared_this_cycle_ = false;
  switch (in_state_) {
    case InState::kHeader: {
      job_ = parse_header(words, sets_, next_tag_++);
      ++jobs_in_flight_;
      chan_ = Channel();
      vectors_.clear();
      columns_seen_ = 0;
      prior_cut_ = false;
      if (rejected(job_.status)) {
        drop_status_ = job_.status;
        if (last) {
          finish_job();
        } else {
          in_state_ = InState::kDrop;
        }
      } else if (last) {
        job_.status = kStShort;
        job_.holds_ref = false;
        drop_status_ = kStShort;
        finish_job();
      } else {
        ++refs_[job_.set];
        in_state_ = InState::kChannel;
      }
      break;
    }
    case InState::kChannel: {
      for (int a = 0; a < job_.cfg.antennas; ++a) {
        chan_.h[columns_seen_][a].i = int16_t(words[a] & 0xFFFF);
        chan_.h[columns_seen_][a].q = int16_t(words[a] >> 16);
      }
      ++columns_seen_;
      if (last) {
        drop_status_ = kStShort;
        finish_job();
      } else if (columns_seen_ == job_.cfg.streams) {
        in_state_ = InState::kNoise;
      }
      break;
    }
    case InState::kNoise: {
      if (last) {
        drop_status_ = kStShort;
        finish_job();
        break;
      }
      bool clamped = false;
      job_.sigma2 = clamp_sigma2(words[0], &clamped);
      job_.sigma2_clamped = clamped;
      in_state_ = InState::kVectors;
      break;
    }
    case InState::kVectors: {
      Vec vec;
      for (int a = 0; a < job_.cfg.antennas; ++a) {
        vec.y[a].i = int16_t(words[a] & 0xFFFF);
        vec.y[a].q = int16_t(words[a] >> 16);
      }
      vec.tag = job_.tag;
      vec.prior = job_.cfg.prior;
      vectors_.push_back(vec);
      int count = int(vectors_.size());
      if (last) {
        // a prior job's vector that ends here has lost all its priors
        prior_cut_ = job_.cfg.prior;
        drop_status_ = count < job_.declared || prior_cut_ ? kStTruncated : kStOk;
        finish_job();
      } else if (job_.cfg.prior) {
        prior_beat_ = 0;
        in_state_ = InState::kPriors;
      } else if (count == job_.declared) {
        start_drop(kStOverlong);
      }
      break;
    }
    case InState::kPriors: {
      int bytes = 0;
      for (int o = 0; o < job_.cfg.streams; ++o) bytes += 2 * mod_bits(job_.cfg.mod[o]);
      const int beats = (bytes + 31) / 32;
      Vec& vec = vectors_.back();
      for (int k = 0; k < 32; ++k) {
        const int position = 32 * prior_beat_ + k;
        if (position >= bytes) break;
        const int8_t value = int8_t((words[k / 4] >> (8 * (k % 4))) & 0xFF);
        vec.la[position] = value == -128 ? int8_t(-127) : value;
      }
      ++prior_beat_;
      const int count = int(vectors_.size());
      if (prior_beat_ < beats) {
        if (last) {
          prior_cut_ = true;
          drop_status_ = kStTruncated;
          finish_job();
        }
      } else if (last) {
        drop_status_ = count < job_.declared ? kStTruncated : kStOk;
        finish_job();
      } else if (count == job_.declared) {
        start_drop(kStOverlong);
      } else {
        in_state_ = InState::kVectors;
      }
      break;
    }
    case InState::kDrop:
      if (last) finish_job();
      break;
  }
}

void Detector::finish_job() {
  in_state_ = InState::kHeader;
  Eoj eoj;
  eoj.tag = job_.tag;
  eoj.set = job_.set;
  eoj.group = job_.group;
  eoj.status = drop_status_;
  eoj.declared = job_.declared;
  eoj.holds_ref = job_.holds_ref;
  eoj.prior_cut = prior_cut_ && drop_status_ == kStTruncated;
  bool detected = !rejected(drop_status_);
  eoj.report = detected && job_.cfg.report;
  Report report;
  if (detected) {
    eoj.delivered = uint8_t(vectors_.size());
    eoj.sigma2_clamped = job_.sigma2_clamped;
    vectors_.back().job_end = true;
    report = detect_job();
  }
  Pending status;
  status.beat = status_beat(eoj);
  status.is_status = true;
  status.eoj = eoj;
  out_.push_back(status);

  if (eoj.report) {
    Pending beat;
    beat.beat = report_beat(report, eoj.tag);
    beat.is_report = true;
    beat.eoj = eoj;
    out_.push_back(beat);
  }
}

// DETECTION

Report Detector::detect_job() {
  chan_.job = job_;
  chan_.job.status = kStOk;
  Ctx ctx = cond(qr(chan_));
  contexts_.push_back(ctx);
  SlotDesc desc = slot_desc(ctx);
  RColumns columns = r_columns(desc, ctx.r);
  uint8_t slot = uint8_t(contexts_.size() - 1) % kNumSlots;
  RqMat rq = rq_matrix(ctx.r, ctx.r_frac);
  QualSums sums;

  int members = bundle_members(desc.streams);
  int count = int(vectors_.size());
  for (int first = 0; first < count; first += members) {
    int last = std::min(count, first + members);
    std::vector<Vec> group(vectors_.begin() + first, vectors_.begin() + last);
    Bundle bundle;
    Record root = rotate(ctx, desc, group, slot, uint8_t(first), last == count, bundle);
    const Prior prior = prior_levels(desc, group);
    TreeStats stats;
    auto records = tree(desc, columns, root, bundle, prior, &stats);
    stats_.nodes += stats.nodes;
    stats_.decisions += stats.decisions;
    stats_.k_sum += stats.k_sum;
    stats_.survivors += stats.survivors;
    stats_.saturated += stats.saturated;
    stats_.penalty_saturated += stats.penalty_saturated;
    stats_.saturated_ties += stats.saturated_ties;
    cnt_nodes_ += stats.nodes;
    cnt_ksum_ += stats.k_sum;
    cnt_kdec_ += uint32_t(stats.decisions);
    if (desc.report) qual_add_bundle(desc, rq, root, hard_dec(desc, records, bundle), sums);
    for (const LlrVec& vec : llr(desc, records, bundle, bundle_la(desc, group), &llr_stats_)) {
      auto beats = vector_beats(vec);
      for (size_t b = 0; b < beats.size(); ++b) {
        Pending pending;
        pending.beat = beats[b];
        out_.push_back(pending);
      }
    }
  }
  return desc.report ? qual_report(desc, qual_slot(desc, rq), sums, desc.tag) : Report();
}

// OUTPUT

OutBeat Detector::pop_out() {
  Pending head = out_.front();
  out_.pop_front();

  // A counter cleared in this cycle reads 0 afterwards
  const bool count = !cleared_this_cycle_;
  cleared_this_cycle_ = false;
  if (head.is_report) {
    --jobs_in_flight_;
    return head.beat;
  }
  if (!head.is_status) {
    if (head.beat.tlast && count) ++cnt_vectors_;
    return head.beat;
  }

  const Eoj& e = head.eoj;
  if (count) ++cnt_jobs_;
  if (!e.report) --jobs_in_flight_;
  irq_status_ |= kIrqDone;
  if (e.holds_ref) --refs_[e.set];
  if (e.status != kStOk) {
    if (count) ++cnt_errors_;
    irq_status_ |= kIrqErr;
    if (int(errlog_.size()) < kErrLogDepth) {
      errlog_.push_back(Err{e.status, e.tag, e.set, e.group});
    } else {
      irq_status_ |= kIrqLogOvf;
    }
  }
  return head.beat;
}

}  // namespace hx
