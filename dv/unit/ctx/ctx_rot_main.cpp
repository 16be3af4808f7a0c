#include <verilated.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_ctx_rot.h"
#include "hx_model.h"

using namespace hx;

namespace {

constexpr int kBeats = 2 + 2 * kMaxStreams;
constexpr int kRotLatency = 10;  // vector popped to root record offered, at 8x8
constexpr int kBundleCycles = 8;
constexpr int kLoadCycles = 24;
constexpr int kHoldLimit = kMaxStreams + 4;  // last member's rows and the pipeline
constexpr int kSettleCycles = 3;  // the engines take a root from the third cycle after `last`

// REFERENCE
// Expected beats and root records come from the model (slot_desc, broadcast, rotate).

int bundle_limit(int streams) { return streams > 4 ? 1 : kMaxLevels / (2 * streams); }

bool same_beat(const Bcast& a, const Bcast& b) {
  return a.valid == b.valid && a.slot == b.slot && a.kind == b.kind && a.index == b.index &&
         a.last == b.last && a.payload == b.payload;
}

// STIMULUS
struct JobSpec {
  Ctx ctx;
  bool rejected = false;
  std::vector<Vec> vecs;
  int ordinal = -1;  // among accepted jobs
  int slot = -1;
  bool loaded = false;
  bool dispatched = false;
  bool detected = false;  // last bundle taken
  bool ctx_taken = false;
  uint64_t load_end_cycle = 0;
  uint64_t end_pop_cycle = 0;  // cycle its last vector was popped
};

struct Knobs {
  double ctx_rate = 1.0;
  double vec_rate = 1.0;
  double root_rate = 1.0;
  double hold_rate = 0.0;
  double done_rate = 1.0;
  int min_streams = 1;
  int max_streams = 8;
  int max_vectors = 64;
  double reject_rate = 0.0;
  double extreme_rate = 0.0;
  int root_period = 0;  // when set, the tree is ready only in the last root_high cycles of it
  int root_high = 0;
  bool full_bundles = false;  // every vector is offered at once, so bundles fill
  bool early_done = false;    // a rejected job's done may come before its context
  bool check_timing = false;
  double prior_rate = 0.0;    // jobs whose set has the prior option
  double stray_la_rate = 0.0;  // jobs without the option whose vectors still carry LLRs
  double factor_extreme_rate = 0.0;  // inv_sigma2 and llr_scale drawn from their corners
};

class Bench {
 public:
  Bench(const std::string& name, uint64_t seed) : name_(name), rng_(seed) {
    top_ = std::make_unique<Vtb_ctx_rot>();
  }

  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }
  Knobs knobs;
  bool done_enabled = true;

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    if (errors_ < 20) {
      char text[512];
      va_list args;
      va_start(args, fmt);
      vsnprintf(text, sizeof text, fmt, args);
      va_end(args);
      std::printf("%s: cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycle_, text);
    }
    ++errors_;
  }

  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  int16_t sample(bool extreme) {
    if (extreme) return chance(0.5) ? int16_t(-32768) : int16_t(32767);
    return int16_t(rand_int(-32768, 32767));
  }

  // Jobs are appended with consecutive tags; accepted ones carry their vectors.
  void add_job(int streams, int vectors, bool rejected) {
    JobSpec job;
    Ctx& c = job.ctx;
    const bool extreme = chance(knobs.extreme_rate);
    c.job.tag = next_tag_++;
    c.job.set = uint8_t(rand_int(0, 7));
    c.job.group = uint16_t(rand_int(0, 65535));
    c.job.declared = uint8_t(std::max(vectors, rand_int(1, 64)));
    c.job.status = rejected ? uint8_t(rand_int(kStDisabled, kStShort)) : uint8_t(rand_int(0, 2));
    c.job.sigma2 = uint32_t(rand_int(16, (1 << 24) - 1));
    Cfg& cfg = c.job.cfg;
    cfg.enable = true;
    cfg.streams = uint8_t(streams);
    cfg.antennas = uint8_t(rand_int(streams, 8));
    for (auto& mod : cfg.mod) mod = uint8_t(rand_int(0, 4));
    cfg.k_policy = uint8_t(rand_int(0, 3));
    cfg.k_fixed = uint8_t(rand_int(1, 16));
    cfg.k_gamma_low = uint8_t(rand_int(1, 16));
    cfg.k_gamma_mid = uint8_t(rand_int(1, 16));
    cfg.k_gamma_high = uint8_t(rand_int(1, 16));
    cfg.sic_en = chance(0.5);
    cfg.ltv = uint32_t(rand_int(0, (1 << 24) - 1));
    cfg.htv = uint32_t(rand_int(0, (1 << 24) - 1));
    cfg.llr_scale = uint8_t(rand_int(0, 255));
    cfg.llr_clip = uint8_t(rand_int(0, 127));
    cfg.report = chance(0.5);
    cfg.prior = chance(knobs.prior_rate);
    cfg.extrinsic = chance(0.5);
    if (!rejected) {
      std::vector<uint8_t> order(streams);
      for (int i = 0; i < streams; ++i) order[i] = uint8_t(i);
      std::shuffle(order.begin(), order.end(), rng_);
      for (int i = 0; i < streams; ++i) c.perm[i] = order[i];
      // Q1^H has samples on unused antennas too, which rotation must ignore.
      for (int row = 0; row < streams; ++row)
        for (int a = 0; a < kMaxAntennas; ++a) c.qh[row][a] = {sample(extreme), sample(extreme)};
      for (int col = 0; col < streams; ++col) {
        c.r.diag[col] = rand_int(1, (1 << 17) - 1);
        for (int row = 0; row < col; ++row)
          c.r.off[off_index(row, col)] = {rand_int(-(1 << 17), (1 << 17) - 1),
                                          rand_int(-(1 << 17), (1 << 17) - 1)};
      }
      // every nibble, unused columns too, so that a misplaced one shows
      for (auto& x : c.r_frac.diag) x = uint8_t(rand_int(0, 15));
      for (auto& x : c.r_frac.off) x = {uint8_t(rand_int(0, 15)), uint8_t(rand_int(0, 15))};
      c.inv_sigma2 = uint32_t(rand_int(0, (1 << 24) - 1));
      if (chance(knobs.factor_extreme_rate)) draw_factor(c);
      c.kappa = uint16_t(rand_int(0, 65535));
      c.chan_k = uint8_t(rand_int(1, 16));
      c.singular = chance(0.1);
      const int bytes = llr_bytes(slot_desc(c));
      const bool carries_la = cfg.prior || chance(knobs.stray_la_rate);
      for (int v = 0; v < vectors; ++v) {
        Vec vec;
        for (auto& y : vec.y) y = {sample(extreme), sample(extreme)};
        vec.prior = cfg.prior;
        if (carries_la)
          for (int k = 0; k < bytes; ++k)
            vec.la[k] = extreme ? int8_t(chance(0.5) ? -127 : 127) : int8_t(rand_int(-127, 127));
        vec.tag = c.job.tag;
        vec.job_end = v == vectors - 1;
        job.vecs.push_back(vec);
      }
      job.ordinal = accepted_count_++;
    }
    job.rejected = rejected;
    const int id = int(jobs_.size());
    jobs_.push_back(std::move(job));
    ctx_queue_.push_back(id);
    if (!rejected) {
      accepted_.push_back(id);
      for (int v = 0; v < vectors; ++v) vec_queue_.push_back({id, v});
    }
  }

  // f = inv_sigma2 * llr_scale from its corners: zero, one, the largest, and every exponent
  void draw_factor(Ctx& c) {
    uint8_t& scale = c.job.cfg.llr_scale;
    switch (rand_int(0, 5)) {
      case 0:
        scale = 0;
        return;
      case 1:
        c.inv_sigma2 = 0;
        return;
      case 2:
        c.inv_sigma2 = chance(0.5) ? 1u : (1u << 24) - 1;
        scale = chance(0.5) ? 1 : 255;
        return;
      default: {
        const int e = next_exponent_++ % 32;  // in turn, so that every one is reached
        if (e == 31) {
          // only a scale with more than one bit set reaches 2^31
          scale = 255;
          c.inv_sigma2 = uint32_t(rand_int(((1u << 31) + 254) / 255, (1 << 24) - 1));
          return;
        }
        const int shift = rand_int(std::max(0, e - 23), std::min(7, e));
        const int length = e - shift + 1;
        scale = uint8_t(1u << shift);
        c.inv_sigma2 = (1u << (length - 1)) | uint32_t(rng_() & ((1u << (length - 1)) - 1));
        return;
      }
    }
  }

  void add_random_jobs(int count) {
    for (int i = 0; i < count; ++i) {
      const int streams = rand_int(knobs.min_streams, knobs.max_streams);
      int vectors = chance(0.5) ? rand_int(1, 4) : rand_int(1, knobs.max_vectors);
      add_job(streams, vectors, chance(knobs.reject_rate));
    }
  }

  // RESET
  void reset(int cycles) {
    // a falling edge, so the asynchronous reset acts before the first clock
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    drive_idle();
    for (int i = 0; i < cycles; ++i) {
      top_->clk = 0;
      top_->eval();
      if (top_->ctx_ready_o || top_->vec_ready_o || top_->root_valid_o || top_->dispatch_fire_o)
        fail("a port accepts or offers during reset");
      top_->clk = 1;
      top_->eval();
      ++cycle_;
    }
    top_->rst_ni = 1;
    forget_traffic();
  }

  // Everything in flight is lost at reset; jobs added afterwards start again from tag 0.
  void forget_traffic() {
    jobs_.clear();
    accepted_.clear();
    ctx_queue_.clear();
    vec_queue_.clear();
    accepted_count_ = 0;
    next_tag_ = 0;
    ctx_offer_ = vec_offer_ = hold_ = false;
    load_job_ = -1;
    load_beat_ = 0;
    loads_seen_ = 0;
    dispatch_seen_ = 0;
    root_job_ = 0;
    root_index_ = 0;
    done_next_ = 0;
    slot_owner_.fill(-1);
    slot_settled_.fill(0);
    root_valid_prev_ = false;
    pop_cycle_.clear();
    last_root_cycle_ = 0;
    load_pending_ = false;
    idle_ready_cycle_ = 0;
    idle_ready_run_ = 0;
  }

  void drive_idle() {
    top_->ctx_valid_i = 0;
    top_->vec_valid_i = 0;
    top_->root_ready_i = 0;
    top_->dispatch_hold_i = 0;
    top_->done_i = 0;
  }

  // ONE CYCLE
  void step() {
    drive();
    top_->clk = 0;
    top_->eval();
    sample_and_check();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    if (Verilated::gotFinish()) fail("simulation finished early (assertion)");
  }

  bool idle() const {
    return ctx_queue_.empty() && vec_queue_.empty() && done_next_ == int(jobs_.size());
  }

  bool run_until_idle(uint64_t limit) {
    const uint64_t end = cycle_ + limit;
    while (!idle() && cycle_ < end && errors_ == 0) step();
    if (!idle()) {
      fail("time-out: %zu contexts, %zu vectors, %zu of %zu jobs done left", ctx_queue_.size(),
           vec_queue_.size(), size_t(done_next_), jobs_.size());
      return false;
    }
    for (int i = 0; i < 40; ++i) step();
    if (top_->root_valid_o || unpack_as<Bcast>(words_of(top_->bcast_o, kBcastBits)).valid ||
        top_->dispatch_offer_o)
      fail("activity after the last job");
    return errors_ == 0;
  }

  Vtb_ctx_rot& top() { return *top_; }
  size_t held_contexts() const {
    size_t held = 0;
    for (int id = done_next_; id < int(jobs_.size()); ++id)
      if (jobs_[id].ctx_taken && !jobs_[id].rejected) ++held;
    return held;
  }
  int max_latency = 0;
  int max_bundle_gap = 0;
  int max_load_cycles = 0;
  int min_settle = 1 << 30;  // last beat of a load to the first root record of its slot
  uint64_t exponents_seen = 0;  // bit e: a prior bundle of factor exponent e was compared
  bool zero_factor_seen = false;
  bool saturated_seen = false;

 private:
  void drive() {
    // context
    if (!ctx_offer_ && !ctx_queue_.empty() && chance(knobs.ctx_rate)) ctx_offer_ = true;
    top_->ctx_valid_i = ctx_offer_;
    if (ctx_offer_) {
      Words w = pack(jobs_[ctx_queue_.front()].ctx);
      for (size_t i = 0; i < w.size(); ++i) top_->ctx_i[i] = w[i];
    }
    // vectors
    if (!vec_offer_ && !vec_queue_.empty() && (knobs.full_bundles || chance(knobs.vec_rate)))
      vec_offer_ = true;
    top_->vec_valid_i = vec_offer_;
    if (vec_offer_) {
      auto [id, index] = vec_queue_.front();
      Words w = pack(jobs_[id].vecs[index]);
      for (size_t i = 0; i < w.size(); ++i) top_->vec_i[i] = w[i];
    }
    // the hold may only rise while nothing is offered, so the offer is never withdrawn
    if (hold_) {
      hold_ = chance(knobs.hold_rate);
    } else if (!top_->dispatch_offer_o) {
      hold_ = chance(knobs.hold_rate);
    }
    top_->dispatch_hold_i = hold_;
    if (knobs.root_period > 0)
      top_->root_ready_i = int(cycle_ % knobs.root_period) >= knobs.root_period - knobs.root_high;
    else
      top_->root_ready_i = chance(knobs.root_rate);
    // done, in order, once the job's context is in and its last bundle has left
    Done done;
    if (done_enabled && done_next_ < int(jobs_.size())) {
      const JobSpec& job = jobs_[done_next_];
      const bool finished = (job.rejected && (job.ctx_taken || knobs.early_done)) ||
                            (job.ctx_taken && job.detected);
      if (finished && chance(knobs.done_rate)) {
        done.valid = true;
        done.eoj.tag = job.ctx.job.tag;
        done.eoj.status = job.ctx.job.status;
      }
    }
    top_->done_i = to_u64(pack(done));
    done_now_ = done.valid;
  }

  void sample_and_check() {
    const bool ctx_fire = top_->ctx_valid_i && top_->ctx_ready_o;
    const bool vec_fire = top_->vec_valid_i && top_->vec_ready_o;
    const bool root_valid = top_->root_valid_o;
    const bool root_fire = root_valid && top_->root_ready_i;
    const bool dispatch_fire = top_->dispatch_fire_o;

    Bcast beat = unpack_as<Bcast>(words_of(top_->bcast_o, kBcastBits));
    check_beat(beat);

    if (ctx_fire) {
      JobSpec& job = jobs_[ctx_queue_.front()];
      job.ctx_taken = true;
      ctx_queue_.pop_front();
      ctx_offer_ = false;
      if (!job.rejected && held_contexts() > size_t(kNumContexts))
        fail("more than %d contexts held", kNumContexts);
    }
    if (dispatch_fire) {
      Dispatch d = unpack_as<Dispatch>(from_u64(top_->dispatch_o, kDispatchBits));
      check_dispatch(d);
    }
    if (vec_fire) {
      auto [id, index] = vec_queue_.front();
      pop_cycle_.push_back(cycle_);
      if (jobs_[id].vecs[index].job_end) jobs_[id].end_pop_cycle = cycle_;
      vec_queue_.pop_front();
      vec_offer_ = false;
    }
    if (root_valid && !root_valid_prev_) check_latency();
    if (top_->root_ready_i && !top_->vec_valid_i) {
      idle_ready_cycle_ = cycle_;
      ++idle_ready_run_;
    } else {
      idle_ready_run_ = 0;
    }
    // Popped vectors must not wait in an open bundle while the tree is ready and none follow.
    if (!pop_cycle_.empty() && !root_valid && idle_ready_run_ > kHoldLimit &&
        cycle_ - pop_cycle_.back() > kHoldLimit)
      fail("popped vectors held back while the tree waits");
    root_valid_prev_ = root_valid && !root_fire;
    if (root_fire) check_root();
    if (done_now_) {
      JobSpec& job = jobs_[done_next_];
      if (!job.rejected) {
        if (job.slot < 0 || slot_owner_[job.slot] != done_next_)
          fail("done for tag %02x that holds no slot", job.ctx.job.tag);
        else
          slot_owner_[job.slot] = -1;
      }
      ++done_next_;
    }
  }

  template <std::size_t N>
  static Words words_of(const VlWide<N>& wide, int bits) {
    Words w(words_for(bits));
    for (size_t i = 0; i < w.size(); ++i) w[i] = wide[i];
    return w;
  }

  void check_beat(const Bcast& beat) {
    if (!beat.valid) {
      if (load_job_ >= 0) fail("broadcast stopped after %d beats", load_beat_);
      load_job_ = -1;
      return;
    }
    if (load_job_ < 0) {
      if (loads_seen_ >= int(accepted_.size())) {
        fail("broadcast with no job to load");
        return;
      }
      load_job_ = accepted_[loads_seen_++];
      load_beat_ = 0;
      JobSpec& job = jobs_[load_job_];
      if (!job.ctx_taken) fail("tag %02x loaded before its context was taken", job.ctx.job.tag);
      if (slot_owner_[beat.slot] >= 0)
        fail("slot %d loaded for tag %02x while tag %02x holds it", beat.slot, job.ctx.job.tag,
             jobs_[slot_owner_[beat.slot]].ctx.job.tag);
      slot_owner_[beat.slot] = load_job_;
      job.slot = beat.slot;
      expected_beats_ = broadcast(job.ctx, beat.slot);
      if (expected_beats_.size() != size_t(kBeats)) fail("model gives %zu beats", expected_beats_.size());
    }
    if (!same_beat(beat, expected_beats_[load_beat_]))
      fail("beat %d of tag %02x differs (kind %d index %d)", load_beat_,
           jobs_[load_job_].ctx.job.tag, beat.kind, beat.index);
    if (++load_beat_ == kBeats) {
      jobs_[load_job_].loaded = true;
      slot_settled_[beat.slot] = cycle_ + kSettleCycles;
      jobs_[load_job_].load_end_cycle = cycle_;
      // Loads are timed only where the next one could start at once: its context is in and a
      // slot is free.
      if (load_pending_) max_load_cycles = std::max(max_load_cycles, int(cycle_ - last_load_end_));
      last_load_end_ = cycle_;
      int owned = 0;
      for (int owner : slot_owner_) owned += owner >= 0;
      load_pending_ = loads_seen_ < int(accepted_.size()) &&
                      jobs_[accepted_[loads_seen_]].ctx_taken && owned < kNumSlots;
      load_job_ = -1;
    }
  }

  void check_dispatch(const Dispatch& d) {
    if (dispatch_seen_ >= int(accepted_.size())) {
      fail("dispatch with no job");
      return;
    }
    JobSpec& job = jobs_[accepted_[dispatch_seen_++]];
    if (!job.loaded) fail("tag %02x dispatched before its broadcast ended", job.ctx.job.tag);
    if (d.tag != job.ctx.job.tag || d.slot != job.slot || d.ctx != job.ordinal % kNumContexts)
      fail("dispatch tag %02x slot %d ring %d, expected tag %02x slot %d ring %d", d.tag, d.slot,
           d.ctx, job.ctx.job.tag, job.slot, job.ordinal % kNumContexts);
    job.dispatched = true;
  }

  void check_latency() {
    if (!knobs.check_timing) return;
    Bundle b = unpack_as<Bundle>(from_u64(top_->root_bnd_o, kBndBits));
    if (b.levels != 16 || pop_cycle_.empty()) return;
    if (pop_cycle_.size() < b.members) {
      fail("root record offered before its vectors were popped");
      return;
    }
    const int latency = int(cycle_ - pop_cycle_[b.members - 1]);
    max_latency = std::max(max_latency, latency);
    if (latency > kRotLatency) fail("8x8 root record %d cycles after its vector", latency);
  }

  // Converted priors against prior_levels, raw ones against bundle_la
  void check_priors(const JobSpec& job, const std::vector<Vec>& members, const Bundle& b) {
    const SlotDesc desc = slot_desc(job.ctx);
    Prior prior;
    unpack(words_of(top_->root_pri_o, kPriorBits).data(), prior);
    const Prior expected = prior_levels(desc, members);
    if (prior != expected) {
      for (int e = 0; e < kMaxLevels; ++e) {
        const PriorLevel& got = prior.level[e];
        const PriorLevel& want = expected.level[e];
        if (got.neg != want.neg || got.weight != want.weight) {
          fail("tag %02x vector %d position %d (inv_sigma2 %u, llr_scale %u): neg %02x weights "
               "%u %u %u %u %u, expected %02x %u %u %u %u %u",
               b.tag, b.first_index, e, desc.inv_sigma2, desc.llr_scale, got.neg, got.weight[0],
               got.weight[1], got.weight[2], got.weight[3], got.weight[4], want.neg,
               want.weight[0], want.weight[1], want.weight[2], want.weight[3], want.weight[4]);
          break;
        }
      }
    }
    const Words la_words = words_of(top_->root_la_o, 8 * kMaxBits);
    const BundleLa expected_la = bundle_la(desc, members);
    for (int k = 0; k < kMaxBits; ++k) {
      const int8_t got = int8_t(la_words[k / 4] >> (8 * (k % 4)));
      if (got != expected_la[k]) {
        fail("tag %02x vector %d raw prior %d = %d, expected %d", b.tag, b.first_index, k, got,
             expected_la[k]);
        break;
      }
    }
    if (desc.prior) {
      const PriorFactor factor = prior_factor(desc.inv_sigma2, desc.llr_scale);
      if (factor.zero)
        zero_factor_seen = true;
      else
        exponents_seen |= 1ull << factor.e;
      for (const PriorLevel& level : expected.level)
        for (uint32_t w : level.weight) saturated_seen |= w == kPedMax;
    }
  }

  bool switch_in_time(const JobSpec& job) const {
    if (root_job_ == 0) return false;
    const JobSpec& previous = jobs_[accepted_[root_job_ - 1]];
    return job.loaded && job.load_end_cycle < previous.end_pop_cycle;
  }

  void check_root() {
    Record rec = unpack_as<Record>(words_of(top_->root_rec_o, kRecBits));
    Bundle b = unpack_as<Bundle>(from_u64(top_->root_bnd_o, kBndBits));
    if (root_job_ >= int(accepted_.size())) {
      fail("root record with no job");
      return;
    }
    JobSpec& job = jobs_[accepted_[root_job_]];
    const int n = job.ctx.job.cfg.streams;
    const int total = int(job.vecs.size());
    const int remaining = total - root_index_;
    const int limit = bundle_limit(n);
    if (!job.dispatched) fail("tag %02x detected before dispatch", job.ctx.job.tag);
    if (root_index_ == 0) {
      min_settle = std::min(min_settle, int(cycle_ + kSettleCycles - slot_settled_[job.slot]));
      if (cycle_ < slot_settled_[job.slot])
        fail("root of tag %02x taken %d cycles after its load's last beat", job.ctx.job.tag,
             int(cycle_ + kSettleCycles - slot_settled_[job.slot]));
    }
    if (b.tag != job.ctx.job.tag || b.slot != job.slot || b.first_index != root_index_ ||
        b.levels != 2 * n) {
      fail("bundle tag %02x slot %d first %d levels %d, expected %02x %d %d %d", b.tag, b.slot,
           b.first_index, b.levels, job.ctx.job.tag, job.slot, root_index_, 2 * n);
      return;
    }
    if (b.members < 1 || b.members > limit || b.members > remaining) {
      fail("bundle of %d members with limit %d and %d left", b.members, limit, remaining);
      return;
    }
    if (knobs.full_bundles && b.members != std::min(limit, remaining))
      fail("bundle of %d members where %d were offered", b.members, std::min(limit, remaining));
    if (b.job_end != (b.members == remaining)) fail("job_end %d with %d left", b.job_end, remaining);
    // A part-filled bundle may close only in a cycle when the tree is ready and no vector waits,
    // after its last member was popped.
    if (b.members < std::min(limit, remaining) && pop_cycle_.size() >= b.members &&
        idle_ready_cycle_ <= pop_cycle_[b.members - 1])
      fail("bundle of %d members closed while the tree was not ready", b.members);
    std::vector<Vec> members(job.vecs.begin() + root_index_,
                             job.vecs.begin() + root_index_ + b.members);
    Bundle expected_bundle;
    const Record expected = rotate(job.ctx, slot_desc(job.ctx), members, uint8_t(job.slot),
                                   uint8_t(root_index_), b.members == remaining, expected_bundle);
    for (int e = 0; e < kMaxLevels; ++e) {
      if (rec.res[e] != expected.res[e]) {
        fail("tag %02x vector %d res[%d] = %d, expected %d", b.tag, root_index_, e, rec.res[e],
             expected.res[e]);
        break;
      }
    }
    if (pack(rec) != pack(expected)) fail("root record differs from the model's");
    if (pack(b) != pack(expected_bundle)) fail("bundle sideband differs from the model's");
    check_priors(job, members, b);
    // With vectors always offered and the tree always ready, bundles follow each other by
    // their row count (two cycles for one row), across a job change too when the next job was
    // loaded in time.
    if (knobs.check_timing && (root_index_ > 0 || switch_in_time(job))) {
      const int gap = int(cycle_ - last_root_cycle_);
      const int rows = b.members * n;
      max_bundle_gap = std::max(max_bundle_gap, gap);
      if (gap > std::min(std::max(rows, 2), kBundleCycles))
        fail("bundle of %d rows %d cycles after the one before", rows, gap);
    }
    last_root_cycle_ = cycle_;
    for (int m = 0; m < b.members && !pop_cycle_.empty(); ++m) pop_cycle_.pop_front();
    root_index_ += b.members;
    if (b.job_end) {
      job.detected = true;
      ++root_job_;
      root_index_ = 0;
    }
  }

  std::string name_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vtb_ctx_rot> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;

  std::vector<JobSpec> jobs_;
  std::vector<int> accepted_;
  std::deque<int> ctx_queue_;
  std::deque<std::pair<int, int>> vec_queue_;
  int accepted_count_ = 0;
  uint8_t next_tag_ = 0;
  int next_exponent_ = 0;

  bool ctx_offer_ = false;
  bool vec_offer_ = false;
  bool hold_ = false;
  bool done_now_ = false;

  int load_job_ = -1;
  int load_beat_ = 0;
  bool load_pending_ = false;
  uint64_t last_load_end_ = 0;
  int loads_seen_ = 0;
  std::vector<Bcast> expected_beats_;
  int dispatch_seen_ = 0;
  int root_job_ = 0;
  int root_index_ = 0;
  int done_next_ = 0;
  std::array<int, kNumSlots> slot_owner_{-1, -1, -1, -1, -1, -1, -1, -1};
  std::array<uint64_t, kNumSlots> slot_settled_{};  // first cycle a root of the slot may be taken
  bool root_valid_prev_ = false;
  std::deque<uint64_t> pop_cycle_;
  uint64_t last_root_cycle_ = 0;
  uint64_t idle_ready_cycle_ = 0;
  int idle_ready_run_ = 0;
};

// TESTS
bool report(Bench& bench, const char* name, bool ok) {
  std::printf("%-14s %s (%llu cycles, %d errors)\n", name, ok ? "PASS" : "FAIL",
              (unsigned long long)bench.cycle(), bench.errors());
  return ok;
}

// Every stream count, with all vectors offered at once and the tree always ready.
bool test_sizes(uint64_t seed) {
  Bench bench("sizes", seed);
  bench.knobs.full_bundles = true;
  bench.knobs.check_timing = true;
  bench.reset(4);
  for (int streams = 1; streams <= 8; ++streams) {
    bench.add_job(streams, 64, false);
    bench.add_job(streams, 1 + streams, false);
  }
  bool ok = bench.run_until_idle(20000);
  std::printf("sizes: 8x8 latency %d cycles, largest gap between bundles %d cycles\n",
              bench.max_latency, bench.max_bundle_gap);
  std::printf("sizes: first root record at least %d cycles after its load's last beat\n",
              bench.min_settle);
  return report(bench, "sizes", ok);
}

// Every stream count and bundle size with priors on, at full rate, with the timing of sizes.
bool test_prior_sizes(uint64_t seed) {
  Bench bench("prior_sizes", seed);
  bench.knobs.full_bundles = true;
  bench.knobs.check_timing = true;
  bench.knobs.prior_rate = 1.0;
  bench.knobs.factor_extreme_rate = 0.5;
  bench.reset(4);
  for (int streams = 1; streams <= 8; ++streams) {
    bench.add_job(streams, 64, false);
    bench.add_job(streams, 1 + streams, false);
  }
  bool ok = bench.run_until_idle(20000);
  std::printf("prior_sizes: 8x8 latency %d cycles, largest gap between bundles %d cycles\n",
              bench.max_latency, bench.max_bundle_gap);
  return report(bench, "prior_sizes", ok);
}

// A one-member bundle at one stream after a full one, then a job change, with the bundle timing
// of sizes: the next job's first bundle must not wait for the full bundle's buffer.
bool test_tail_switch(uint64_t seed) {
  Bench bench("tail_switch", seed);
  bench.knobs.full_bundles = true;
  bench.knobs.check_timing = true;
  bench.reset(4);
  for (int streams = 1; streams <= 8; ++streams) {
    bench.add_job(streams, 64, false);
    bench.add_job(streams, 1 + streams, false);
  }
  bench.add_job(1, 17, false);
  bench.add_job(2, 9, false);
  bool ok = bench.run_until_idle(20000);
  std::printf("tail_switch: largest gap between bundles %d cycles\n", bench.max_bundle_gap);
  return report(bench, "tail_switch", ok);
}

// Prior and plain jobs in turn at every shape, at full rate with the timing of sizes. Each
// job ends in a bundle of one member, so a one-row bundle meets a job change at one stream.
bool test_prior_switch(uint64_t seed) {
  Bench bench("prior_switch", seed);
  bench.knobs.full_bundles = true;
  bench.knobs.check_timing = true;
  bench.knobs.factor_extreme_rate = 0.5;
  bench.reset(4);
  for (int streams = 1; streams <= 8; ++streams)
    for (int job = 0; job < 4; ++job) {
      bench.knobs.prior_rate = job % 2 ? 0.0 : 1.0;
      bench.add_job(streams, 2 * bundle_limit(streams) + 1, false);
    }
  bool ok = bench.run_until_idle(20000);
  std::printf("prior_switch: 8x8 latency %d cycles, largest gap between bundles %d cycles\n",
              bench.max_latency, bench.max_bundle_gap);
  return report(bench, "prior_switch", ok);
}

// Prior and plain jobs mixed under random stalls, with the factor's corners: every exponent
// from 0 to 31, f = 0 and saturated weights must each be compared at least once.
bool test_prior_mix(uint64_t seed) {
  Bench bench("prior_mix", seed);
  bench.knobs.ctx_rate = 0.5;
  bench.knobs.vec_rate = 0.6;
  bench.knobs.root_rate = 0.6;
  bench.knobs.hold_rate = 0.2;
  bench.knobs.done_rate = 0.3;
  bench.knobs.reject_rate = 0.1;
  bench.knobs.extreme_rate = 0.05;
  bench.knobs.early_done = true;
  bench.knobs.prior_rate = 0.6;
  bench.knobs.stray_la_rate = 0.5;
  bench.knobs.factor_extreme_rate = 0.7;
  bench.reset(4);
  bench.add_random_jobs(600);
  bool ok = bench.run_until_idle(3000000);
  std::printf("prior_mix: exponents seen %016llx, f = 0 %s, saturated weights %s\n",
              (unsigned long long)bench.exponents_seen, bench.zero_factor_seen ? "seen" : "not seen",
              bench.saturated_seen ? "seen" : "not seen");
  if (bench.exponents_seen != 0xffffffffull || !bench.zero_factor_seen || !bench.saturated_seen) {
    bench.fail("a corner of the prior factor was not reached");
    ok = false;
  }
  return report(bench, "prior_mix", ok);
}

// Bundles gather members of prior jobs while the tree is ready only now and then.
bool test_prior_gather(uint64_t seed) {
  Bench bench("prior_gather", seed);
  bench.knobs.vec_rate = 0.05;
  bench.knobs.root_period = 150;
  bench.knobs.root_high = 3;
  bench.knobs.max_streams = 4;
  bench.knobs.prior_rate = 0.8;
  bench.knobs.stray_la_rate = 1.0;
  bench.reset(4);
  bench.add_random_jobs(60);
  return report(bench, "prior_gather", bench.run_until_idle(400000));
}

// The ring fills with 64 held contexts and the next one waits until a done pulse.
bool test_ring(uint64_t seed) {
  Bench bench("ring", seed);
  bench.reset(4);
  bench.done_enabled = false;
  for (int i = 0; i < 70; ++i) bench.add_job(2, 1, false);
  for (int i = 0; i < 3000 && bench.errors() == 0; ++i) bench.step();
  if (bench.held_contexts() != size_t(kNumContexts))
    bench.fail("%zu contexts held with done pulses held back", bench.held_contexts());
  for (int i = 0; i < 200 && bench.errors() == 0; ++i) {
    if (bench.top().ctx_ready_o) bench.fail("context accepted while the ring is full");
    bench.step();
  }
  bench.done_enabled = true;
  // a second lap around the ring, with rejected jobs between
  bench.knobs.reject_rate = 0.3;
  bench.add_random_jobs(120);
  return report(bench, "ring", bench.run_until_idle(200000));
}

// Random traffic with rejected and truncated jobs, stalls on every handshake.
bool test_random(uint64_t seed) {
  Bench bench("random", seed);
  bench.knobs.ctx_rate = 0.3;
  bench.knobs.vec_rate = 0.5;
  bench.knobs.root_rate = 0.6;
  bench.knobs.hold_rate = 0.3;
  bench.knobs.done_rate = 0.2;
  bench.knobs.reject_rate = 0.25;
  bench.knobs.extreme_rate = 0.1;
  bench.knobs.early_done = true;
  bench.reset(4);
  bench.add_random_jobs(400);
  return report(bench, "random", bench.run_until_idle(2000000));
}

// The tree is ready only now and then while vectors trickle in, so bundles gather members.
bool test_gather(uint64_t seed) {
  Bench bench("gather", seed);
  bench.knobs.vec_rate = 0.05;
  bench.knobs.root_period = 150;
  bench.knobs.root_high = 3;
  bench.knobs.max_streams = 4;
  bench.reset(4);
  bench.add_random_jobs(60);
  return report(bench, "gather", bench.run_until_idle(400000));
}

// Vectors trickle in while the tree is always ready, so bundles leave part-filled.
bool test_trickle(uint64_t seed) {
  Bench bench("trickle", seed);
  bench.knobs.vec_rate = 0.03;
  bench.knobs.max_streams = 4;
  bench.reset(4);
  bench.add_random_jobs(30);
  return report(bench, "trickle", bench.run_until_idle(400000));
}

// Rejected jobs whose done pulses all come before their contexts, then accepted jobs.
bool test_early(uint64_t seed) {
  Bench bench("early", seed);
  bench.knobs.ctx_rate = 0.05;
  bench.knobs.early_done = true;
  bench.reset(4);
  for (int round = 0; round < 5; ++round) {
    for (int i = 0; i < 6; ++i) bench.add_job(bench.rand_int(1, 8), 1, true);
    bench.add_job(bench.rand_int(1, 8), bench.rand_int(1, 8), false);
  }
  return report(bench, "early", bench.run_until_idle(100000));
}

// Short jobs back to back, so the loader and the slots set the pace.
bool test_short(uint64_t seed) {
  Bench bench("short", seed);
  bench.knobs.max_vectors = 2;
  bench.knobs.reject_rate = 0.2;
  bench.knobs.early_done = true;
  bench.reset(4);
  bench.add_random_jobs(300);
  bool ok = bench.run_until_idle(200000);
  std::printf("short: largest interval between loads %d cycles\n", bench.max_load_cycles);
  if (bench.max_load_cycles > kLoadCycles) {
    bench.fail("loads %d cycles apart", bench.max_load_cycles);
    ok = false;
  }
  return report(bench, "short", ok);
}

// Reset in mid-traffic, then new traffic offered in the first cycle after reset.
bool test_reset(uint64_t seed) {
  Bench bench("reset", seed);
  bench.knobs.vec_rate = 0.7;
  bench.knobs.reject_rate = 0.2;
  bench.knobs.early_done = true;
  bench.reset(4);
  bool ok = true;
  for (int round = 0; round < 4 && ok; ++round) {
    bench.add_random_jobs(40);
    const int cycles = bench.rand_int(50, 1500);
    for (int i = 0; i < cycles && bench.errors() == 0; ++i) bench.step();
    bench.reset(bench.rand_int(1, 5));
    bench.add_random_jobs(30);
    ok = bench.run_until_idle(200000);
  }
  return report(bench, "reset", ok);
}

// Reset in mid-traffic of prior jobs, with new traffic from the first cycle after reset.
bool test_prior_reset(uint64_t seed) {
  Bench bench("prior_reset", seed);
  bench.knobs.vec_rate = 0.7;
  bench.knobs.reject_rate = 0.2;
  bench.knobs.early_done = true;
  bench.knobs.prior_rate = 0.7;
  bench.knobs.stray_la_rate = 0.5;
  bench.knobs.factor_extreme_rate = 0.5;
  bench.reset(4);
  bool ok = true;
  for (int round = 0; round < 4 && ok; ++round) {
    bench.add_random_jobs(40);
    const int cycles = bench.rand_int(50, 1500);
    for (int i = 0; i < cycles && bench.errors() == 0; ++i) bench.step();
    bench.reset(bench.rand_int(1, 5));
    bench.add_random_jobs(30);
    ok = bench.run_until_idle(200000);
  }
  return report(bench, "prior_reset", ok);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  std::string only;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) only = argv[++i];
  }
  struct Test {
    const char* name;
    bool (*run)(uint64_t);
    bool alone = false;  // run only when named, by a make target of its own
  };
  const Test tests[] = {{"sizes", test_sizes},
                        {"ring", test_ring},
                        {"random", test_random},
                        {"gather", test_gather},
                        {"trickle", test_trickle},
                        {"early", test_early},
                        {"short", test_short},
                        {"reset", test_reset},
                        {"tail_switch", test_tail_switch, true},
                        {"prior_sizes", test_prior_sizes},
                        {"prior_switch", test_prior_switch},
                        {"prior_mix", test_prior_mix},
                        {"prior_gather", test_prior_gather},
                        {"prior_reset", test_prior_reset}};
  int failed = 0;
  int ran = 0;
  for (const Test& t : tests) {
    if (only.empty() ? t.alone : only != t.name) continue;
    ++ran;
    if (!t.run(seed)) ++failed;
  }
  if (ran == 0) {
    std::printf("no test named %s\n", only.c_str());
    return 1;
  }
  std::printf("ctx: %d of %d tests failed (seed %llu)\n", failed, ran, (unsigned long long)seed);
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write("coverage.dat");
#endif
  return failed ? 1 : 0;
}
