#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vhx_qr.h"
#include "hx_model.h"
#include "qr_ref.h"
#include "tb_rng.h"
#include "verilated.h"

namespace {

// CHANNEL CLASSES
enum class Kind {
  kRayleigh,
  kCorrelated,
  kZeroColumn,
  kMinSigma,
  kFullScale,
  kRankOne,
  kRejected,
  kLowNoise,
  kBlockZero,
  kDependent
};
constexpr int kKinds = 10;

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::kRayleigh: return "rayleigh";
    case Kind::kCorrelated: return "correlated";
    case Kind::kZeroColumn: return "zero-column";
    case Kind::kMinSigma: return "min-sigma2";
    case Kind::kFullScale: return "full-scale";
    case Kind::kRankOne: return "rank-one";
    case Kind::kRejected: return "rejected";
    case Kind::kLowNoise: return "low-noise";
    case Kind::kBlockZero: return "block-zero";
    case Kind::kDependent: return "dependent";
  }
  return "?";
}

struct Item {
  hx::Channel channel;
  Kind kind = Kind::kRayleigh;
  bool float_check = false;  // channel is in the accuracy set
  uint64_t accept_cycle = 0;
  bool seen_valid = false;
  bool order_seen_valid = false;
};

// Layout of hx_qr_order_t: gram in the low bits, then perm, then job
constexpr int kPermBits = hx::kMaxStreams * 3;
constexpr int kOrderGramLsb = 0;
constexpr int kOrderPermLsb = kOrderGramLsb + hx::kGramBits;
constexpr int kOrderJobLsb = kOrderPermLsb + kPermBits;
constexpr int kOrderBits = kOrderJobLsb + hx::kJobBits;

hx::Words slice(const uint32_t* words, int lsb, int width) {
  hx::Words out(hx::words_for(width));
  for (int b = 0; b < width; b += 32) {
    const int chunk = std::min(32, width - b);
    hx::set_bits(out.data(), b, chunk, hx::get_bits(words, lsb + b, chunk));
  }
  return out;
}

// accuracy set limits, fixed before the first run
constexpr double kMaxRError = 1.0 / 512;     // 4 LSB of Q6.11
constexpr double kMaxQError = 1.0 / 1024;    // 16 LSB of Q1.14
constexpr double kMaxRecError = 1.0 / 256;   // entry of H P - Q1 R
constexpr double kNearTie = 0.05;            // relative residual norm gap
constexpr uint64_t kTimeOut = 2000;           // cycles without a result while one is owed

int16_t to_code(double value) {
  const double scaled = std::nearbyint(value * 2048.0);
  return static_cast<int16_t>(std::clamp(scaled, -32768.0, 32767.0));
}

struct Errors {
  uint64_t channels = 0;
  double r = 0.0;
  double q = 0.0;
  double rec = 0.0;
};

class Bench {
 public:
  // Channels and handshakes draw from separate generators, so that the channel set of a seed
  // does not depend on the unit's timing.
  explicit Bench(uint64_t seed)
      : rng_(seed), flow_rng_(seed ^ 0x5DEECE66Dull), context_(new VerilatedContext),
        top_(new Vhx_qr{context_.get()}) {}

  // STIMULUS
  hx::Channel make_channel(Kind kind, int n, int m) {
    hx::Channel ch;
    ch.job.tag = static_cast<uint8_t>(next_tag_++);
    ch.job.set = static_cast<uint8_t>(rng_.range(0, 7));
    ch.job.group = static_cast<uint16_t>(rng_.range(0, 65535));
    ch.job.declared = static_cast<uint8_t>(rng_.range(1, 64));
    ch.job.status = hx::kStOk;
    ch.job.holds_ref = true;
    ch.job.cfg.enable = true;
    ch.job.cfg.streams = static_cast<uint8_t>(n);
    ch.job.cfg.antennas = static_cast<uint8_t>(m);
    for (auto& mod : ch.job.cfg.mod) mod = static_cast<uint8_t>(rng_.range(0, 4));
    // sigma2 log-uniform in [2^-8, 1]
    const double sigma2 = std::pow(2.0, -8.0 * rng_.uniform());
    ch.job.sigma2 = static_cast<uint32_t>(std::nearbyint(sigma2 * (1 << 18)));

    // entries outside n x m carry noise that the unit must ignore
    for (auto& column : ch.h) {
      for (auto& sample : column) {
        sample.i = rng_.range(-32768, 32767);
        sample.q = rng_.range(-32768, 32767);
      }
    }
    auto rayleigh = [&](double scale) {
      for (int c = 0; c < n; ++c) {
        for (int a = 0; a < m; ++a) {
          ch.h[c][a].i = to_code(scale * rng_.normal() * std::sqrt(0.5));
          ch.h[c][a].q = to_code(scale * rng_.normal() * std::sqrt(0.5));
        }
      }
    };

    switch (kind) {
      case Kind::kRayleigh: rayleigh(1.0); break;
      case Kind::kCorrelated: {
        // Kronecker model with exponential correlation at both ends
        const double rho_rx = 0.3 + 0.6 * rng_.uniform();
        const double rho_tx = 0.3 + 0.6 * rng_.uniform();
        std::vector<std::vector<double>> lrx = cholesky_exp(m, rho_rx);
        std::vector<std::vector<double>> ltx = cholesky_exp(n, rho_tx);
        std::vector<std::vector<std::complex<double>>> w(m, std::vector<std::complex<double>>(n));
        for (auto& row : w) {
          for (auto& x : row) x = {rng_.normal() * std::sqrt(0.5), rng_.normal() * std::sqrt(0.5)};
        }
        for (int a = 0; a < m; ++a) {
          for (int c = 0; c < n; ++c) {
            std::complex<double> sum = 0.0;
            for (int b = 0; b <= a; ++b) {
              for (int d = 0; d <= c; ++d) sum += lrx[a][b] * w[b][d] * ltx[c][d];
            }
            ch.h[c][a].i = to_code(sum.real());
            ch.h[c][a].q = to_code(sum.imag());
          }
        }
        break;
      }
      case Kind::kZeroColumn: {
        rayleigh(1.0);
        const int zero = rng_.range(0, n - 1);
        for (int a = 0; a < m; ++a) ch.h[zero][a] = {};
        break;
      }
      case Kind::kMinSigma:
        rayleigh(1.0);
        ch.job.sigma2 = rng_.chance(0.5) ? hx::kSigma2Min : 0;
        break;
      case Kind::kFullScale:
        for (int c = 0; c < n; ++c) {
          for (int a = 0; a < m; ++a) {
            ch.h[c][a].i = rng_.chance(0.5) ? 32767 : -32768;
            ch.h[c][a].q = rng_.chance(0.5) ? 32767 : -32768;
          }
        }
        ch.job.sigma2 = rng_.chance(0.5) ? hx::kSigma2Min : rng_.range(16, (1 << 24) - 1);
        break;
      case Kind::kRankOne:
        for (int a = 0; a < m; ++a) {
          const int32_t i = rng_.chance(0.5) ? 32767 : -32768;
          const int32_t q = rng_.chance(0.5) ? 32767 : -32768;
          for (int c = 0; c < n; ++c) ch.h[c][a] = {i, q};
        }
        ch.job.sigma2 = hx::kSigma2Min;
        break;
      case Kind::kLowNoise: {
        rayleigh(1.0);
        // sigma2 log-uniform in [2^-14, 2^-8]
        const double low = std::pow(2.0, -8.0 - 6.0 * rng_.uniform());
        ch.job.sigma2 = static_cast<uint32_t>(std::nearbyint(low * (1 << 18)));
        break;
      }
      case Kind::kBlockZero:
        // Aligned runs of antennas are zeroed or kept alone, so that a pivot column is zero over
        // whole leaves, quads or halves of the Givens tree.
        rayleigh(1.0);
        for (int c = 0; c < n; ++c) {
          const int width = 1 << rng_.range(0, 3);
          const int start = width * rng_.range(0, hx::kMaxAntennas / width - 1);
          const bool keep = rng_.chance(0.5);
          for (int a = 0; a < m; ++a) {
            const bool inside = a >= start && a < start + width;
            if (inside != keep) ch.h[c][a] = {};
          }
        }
        if (rng_.chance(0.5)) ch.job.sigma2 = hx::kSigma2Min;
        break;
      case Kind::kDependent:
        // One column is another times 1, j, -1 or -j, or close to a random multiple of it. The H
        // rows of the later pivot column then cancel to a residue of a few LSB.
        rayleigh(1.0);
        if (n >= 2) {
          const int from = rng_.range(0, n - 1);
          int to = rng_.range(0, n - 2);
          if (to >= from) ++to;
          if (rng_.chance(0.5)) {
            const int turn = rng_.range(0, 3);
            for (int a = 0; a < m; ++a) {
              hx::Cplx value = ch.h[from][a];
              for (int t = 0; t < turn; ++t) value = {-value.q, value.i};
              ch.h[to][a] = value;
            }
          } else {
            const std::complex<double> factor = std::polar(0.5 + rng_.uniform(), 6.283185307179586 * rng_.uniform());
            const double spread = std::pow(10.0, -4.0 + 2.0 * rng_.uniform());
            for (int a = 0; a < m; ++a) {
              const std::complex<double> base(ch.h[from][a].i / 2048.0, ch.h[from][a].q / 2048.0);
              const std::complex<double> value =
                  factor * base + spread * std::sqrt(0.5) * std::complex<double>(rng_.normal(), rng_.normal());
              ch.h[to][a] = {to_code(value.real()), to_code(value.imag())};
            }
          }
        }
        break;
      case Kind::kRejected:
        ch.job.status = static_cast<uint8_t>(rng_.range(hx::kStDisabled, hx::kStShort));
        ch.job.holds_ref = false;
        break;
    }
    return ch;
  }

  void queue(Kind kind, int n, int m) {
    Item item;
    item.channel = make_channel(kind, n, m);
    item.kind = kind;
    item.float_check = kind == Kind::kRayleigh || kind == Kind::kCorrelated || kind == Kind::kLowNoise ||
                       measured_only(kind);
    to_send_.push_back(item);
  }

  // CLOCK
  void reset(int cycles) {
    top_->rst_ni = 0;
    top_->chan_valid_i = 1;
    top_->res_ready_i = 0;
    top_->order_ready_i = 0;
    for (int i = 0; i < cycles; ++i) {
      top_->clk = 0;
      top_->eval();
      if (top_->chan_ready_o) fail("chan_ready_o high during reset");
      if (top_->res_valid_o) fail("res_valid_o high during reset");
      if (top_->order_valid_o) fail("order_valid_o high during reset");
      top_->clk = 1;
      top_->eval();
      ++cycle_;
    }
    top_->clk = 0;
    top_->eval();
    top_->rst_ni = 1;
    top_->eval();
    top_->chan_valid_i = 0;
    in_flight_.clear();
    order_wait_.clear();
    results_seen_ = 0;
    orders_taken_ = 0;
    offering_ = false;
    progress_cycle_ = cycle_;
  }

  void step(double valid_chance, double ready_chance) {
    // drive
    if (!offering_ && !to_send_.empty() && flow_rng_.chance(valid_chance)) {
      offering_ = true;
      const hx::Words words = hx::pack(to_send_.front().channel);
      for (size_t w = 0; w < words.size(); ++w) top_->chan_i[w] = words[w];
    }
    top_->chan_valid_i = offering_;
    top_->res_ready_i = flow_rng_.chance(ready_chance);
    top_->order_ready_i = flow_rng_.chance(ready_chance);
    top_->clk = 0;
    top_->eval();

    // A channel's order must be offered in an earlier cycle than its result.
    const uint64_t offered = orders_taken_ + (!order_wait_.empty() && order_wait_.front().order_seen_valid ? 1 : 0);
    if (top_->res_valid_o && results_seen_ >= offered) fail("result offered before its order");
    if (top_->order_valid_o && !order_wait_.empty() && !order_wait_.front().order_seen_valid) {
      Item& head = order_wait_.front();
      head.order_seen_valid = true;
      order_latencies_.push_back(cycle_ - head.accept_cycle);
    }
    if (top_->order_valid_o && order_wait_.empty()) fail("order with no channel in flight");
    const bool order_fire = top_->order_valid_o && top_->order_ready_i;
    if (order_fire) {
      std::vector<uint32_t> words(hx::words_for(kOrderBits));
      for (size_t w = 0; w < words.size(); ++w) words[w] = top_->order_o[w];
      check_order(order_wait_.front(), words.data());
      order_wait_.pop_front();
      ++orders_taken_;
    }

    // sample
    if (top_->res_valid_o && !in_flight_.empty() && !in_flight_.front().seen_valid) {
      Item& head = in_flight_.front();
      head.seen_valid = true;
      record_latency(head);
    }
    if (top_->res_valid_o && in_flight_.empty()) fail("result with no channel in flight");
    const bool res_fire = top_->res_valid_o && top_->res_ready_i;
    if (res_fire) {
      ++results_seen_;
      std::vector<uint32_t> words(hx::words_for(hx::kQrResBits));
      for (size_t w = 0; w < words.size(); ++w) words[w] = top_->res_o[w];
      hx::QrRes got;
      hx::unpack(words.data(), got);
      check(in_flight_.front(), got);
      in_flight_.pop_front();
    }
    if (offering_ && top_->chan_ready_o) {
      Item item = to_send_.front();
      to_send_.pop_front();
      item.accept_cycle = cycle_;
      if (last_accept_ != 0) intervals_.push_back(cycle_ - last_accept_);
      last_accept_ = cycle_;
      in_flight_.push_back(item);
      order_wait_.push_back(item);
      offering_ = false;
    }

    top_->clk = 1;
    top_->eval();
    ++cycle_;
    if (context_->gotError()) fail("assertion failed");
    if (res_fire || order_fire || (in_flight_.empty() && order_wait_.empty())) progress_cycle_ = cycle_;
    if (cycle_ - progress_cycle_ > kTimeOut) fail("time-out waiting for a result");
  }

  void run(double valid_chance, double ready_chance) {
    while (!to_send_.empty() || !in_flight_.empty() || !order_wait_.empty() || offering_) {
      step(valid_chance, ready_chance);
    }
  }

  // MEASUREMENT
  void start_measure() {
    latencies_.clear();
    order_latencies_.clear();
    intervals_.clear();
    last_accept_ = 0;
  }

  uint64_t max_latency() const {
    return latencies_.empty() ? 0 : *std::max_element(latencies_.begin(), latencies_.end());
  }

  uint64_t max_order_latency() const {
    return order_latencies_.empty() ? 0 : *std::max_element(order_latencies_.begin(), order_latencies_.end());
  }

  uint64_t max_interval() const {
    return intervals_.empty() ? 0 : *std::max_element(intervals_.begin(), intervals_.end());
  }

  void record_latency(const Item& item) { latencies_.push_back(cycle_ - item.accept_cycle); }

  // CHECKS
  // Directed channels whose floating-point error is reported but held to no limit
  static bool measured_only(Kind kind) {
    return kind == Kind::kZeroColumn || kind == Kind::kMinSigma || kind == Kind::kBlockZero ||
           kind == Kind::kDependent;
  }

  // The reference model's QR is the expected value. The bench's own implementation of the
  // same chapter is checked beside it, so that a disagreement between the two is seen.
  void check(const Item& item, const hx::QrRes& got) {
    const hx::QrRes want = hx::qr(item.channel);
    const hx::QrRes own = qr_ref::fixed(item.channel);
    ++checked_;
    if (!(got == want)) {
      ++mismatches_;
      if (mismatches_ <= 5) report_diff(item, got, want);
    }
    if (!(own == want)) {
      ++own_mismatches_;
      if (own_mismatches_ <= 2) {
        std::printf("the bench's own reference differs from the model:\n");
        report_diff(item, own, want);
      }
    }
    if (item.float_check && !hx::rejected(item.channel.job.status)) check_float(item, got);
    ++kind_count_[static_cast<int>(item.kind)];
  }

  // The order port carries the job, perm and Gram fields of the model's result.
  void check_order(const Item& item, const uint32_t* words) {
    const hx::QrRes want = hx::qr(item.channel);
    hx::Job job;
    hx::Gram gram;
    hx::Perm perm{};
    const hx::Words job_words = slice(words, kOrderJobLsb, hx::kJobBits);
    hx::unpack(job_words.data(), job);
    const hx::Words gram_words = slice(words, kOrderGramLsb, hx::kGramBits);
    hx::unpack(gram_words.data(), gram);
    for (int k = 0; k < hx::kMaxStreams; ++k) perm[k] = static_cast<uint8_t>(hx::get_bits(words, kOrderPermLsb + 3 * k, 3));
    ++orders_checked_;
    if (job == want.job && perm == want.perm && gram == want.gram) return;
    ++order_mismatches_;
    if (order_mismatches_ > 5) return;
    std::printf("ORDER PORT MISMATCH tag %u kind %s n %d m %d\n", item.channel.job.tag, kind_name(item.kind),
                item.channel.job.cfg.streams, item.channel.job.cfg.antennas);
    if (!(job == want.job)) std::printf("  job differs\n");
    for (int k = 0; k < hx::kMaxStreams; ++k) {
      if (perm[k] != want.perm[k]) std::printf("  perm[%d] got %u want %u\n", k, perm[k], want.perm[k]);
      if (gram.diag[k] != want.gram.diag[k]) {
        std::printf("  gram.diag[%d] got %d want %d\n", k, gram.diag[k], want.gram.diag[k]);
      }
    }
    for (int x = 0; x < hx::kOffDiag; ++x) {
      if (!(gram.off[x] == want.gram.off[x])) std::printf("  gram.off[%d] differs\n", x);
    }
  }

  void report_diff(const Item& item, const hx::QrRes& got, const hx::QrRes& want) {
    const int n = item.channel.job.cfg.streams;
    std::printf("MISMATCH tag %u kind %s n %d m %d sigma2 %u\n", item.channel.job.tag, kind_name(item.kind), n,
                item.channel.job.cfg.antennas, item.channel.job.sigma2);
    int shown = 0;
    auto show = [&](const std::string& what, int64_t g, int64_t w) {
      if (g != w && shown++ < 12) std::printf("  %s got %lld want %lld\n", what.c_str(), (long long)g, (long long)w);
    };
    if (!(got.job == want.job)) std::printf("  job differs\n");
    for (int k = 0; k < hx::kMaxStreams; ++k) {
      show("perm[" + std::to_string(k) + "]", got.perm[k], want.perm[k]);
      show("r.diag[" + std::to_string(k) + "]", got.r.diag[k], want.r.diag[k]);
      show("gram.diag[" + std::to_string(k) + "]", got.gram.diag[k], want.gram.diag[k]);
      for (int a = 0; a < hx::kMaxAntennas; ++a) {
        show("qh[" + std::to_string(k) + "][" + std::to_string(a) + "].i", got.qh[k][a].i, want.qh[k][a].i);
        show("qh[" + std::to_string(k) + "][" + std::to_string(a) + "].q", got.qh[k][a].q, want.qh[k][a].q);
      }
    }
    for (int x = 0; x < hx::kOffDiag; ++x) {
      show("r.off[" + std::to_string(x) + "].i", got.r.off[x].i, want.r.off[x].i);
      show("r.off[" + std::to_string(x) + "].q", got.r.off[x].q, want.r.off[x].q);
      show("gram.off[" + std::to_string(x) + "].i", got.gram.off[x].i, want.gram.off[x].i);
      show("gram.off[" + std::to_string(x) + "].q", got.gram.off[x].q, want.gram.off[x].q);
    }
    show("inv_sigma2", got.inv_sigma2, want.inv_sigma2);
  }

  void check_float(const Item& item, const hx::QrRes& got) {
    const qr_ref::FloatQr ref = qr_ref::reference(item.channel);
    const int n = ref.n;
    const int m = ref.m;
    const bool directed = measured_only(item.kind);
    if (!directed && ref.min_gap > kNearTie) {
      ++order_checked_;
      for (int k = 0; k < n; ++k) {
        if (got.perm[k] != ref.perm[k]) {
          ++order_errors_;
          std::printf("ORDER tag %u n %d m %d: detection column %d is stream %d, floating point %d\n",
                      item.channel.job.tag, n, m, k, got.perm[k], ref.perm[k]);
          return;
        }
      }
    } else {
      if (!directed) ++near_ties_;
      for (int k = 0; k < n; ++k) {
        if (got.perm[k] != ref.perm[k]) return;
      }
    }

    // R and Q1^H against floating point; low-noise and directed channels are measured but not held
    // to a limit
    Errors channel;
    std::complex<double> r[hx::kMaxStreams][hx::kMaxStreams] = {};
    for (int k = 0; k < n; ++k) {
      r[k][k] = got.r.diag[k] / 2048.0;
      channel.r = std::max(channel.r, std::abs(r[k][k] - ref.r[k][ref.perm[k]]));
      for (int l = k + 1; l < n; ++l) {
        const hx::Cplx v = got.r.off[hx::off_index(k, l)];
        r[k][l] = std::complex<double>(v.i, v.q) / 2048.0;
        channel.r = std::max(channel.r, std::abs(r[k][l] - ref.r[k][ref.perm[l]]));
      }
      for (int a = 0; a < m; ++a) {
        const std::complex<double> q(got.qh[k][a].i / 16384.0, got.qh[k][a].q / 16384.0);
        channel.q = std::max(channel.q, std::abs(q - ref.qh[k][a]));
      }
    }
    // H P - Q1 R
    for (int l = 0; l < n; ++l) {
      for (int a = 0; a < m; ++a) {
        std::complex<double> sum = 0.0;
        for (int k = 0; k <= l; ++k) {
          const std::complex<double> q1(got.qh[k][a].i / 16384.0, -got.qh[k][a].q / 16384.0);
          sum += q1 * r[k][l];
        }
        const hx::Cplx h = item.channel.h[got.perm[l]][a];
        channel.rec = std::max(channel.rec, std::abs(sum - std::complex<double>(h.i, h.q) / 2048.0));
      }
    }

    Errors& errors = directed ? directed_ : (item.kind == Kind::kLowNoise ? low_noise_ : accuracy_);
    errors.r = std::max(errors.r, channel.r);
    errors.q = std::max(errors.q, channel.q);
    errors.rec = std::max(errors.rec, channel.rec);
    ++errors.channels;
    const bool over = channel.r > kMaxRError || channel.q > kMaxQError || channel.rec > kMaxRecError;
    if (directed && over && directed_over_++ < 5) {
      std::printf("qr: tag %u kind %s n %d m %d sigma2 %u over the accuracy-set limits (measured only): "
                  "|R error| %.3g, |Q1^H error| %.3g, |HP - Q1 R| %.3g\n",
                  item.channel.job.tag, kind_name(item.kind), n, m, item.channel.job.sigma2, channel.r, channel.q,
                  channel.rec);
    }
  }

  bool summary() const {
    std::printf("qr: %llu results checked bit for bit against the model, %llu mismatches\n",
                (unsigned long long)checked_, (unsigned long long)mismatches_);
    std::printf("qr: %llu orders checked bit for bit against the model, %llu mismatches\n",
                (unsigned long long)orders_checked_, (unsigned long long)order_mismatches_);
    std::printf("qr: the bench's own reference differs from the model on %llu channels\n",
                (unsigned long long)own_mismatches_);
    for (int k = 0; k < kKinds; ++k) {
      std::printf("qr:   %-12s %llu\n", kind_name(static_cast<Kind>(k)), (unsigned long long)kind_count_[k]);
    }
    std::printf("qr: order checked on %llu channels (%llu near ties skipped), %llu differ from floating point\n",
                (unsigned long long)order_checked_, (unsigned long long)near_ties_,
                (unsigned long long)order_errors_);
    std::printf("qr: accuracy set of %llu channels: max |R error| %.3g (limit %.3g), max |Q1^H error| %.3g "
                "(limit %.3g), max |HP - Q1 R| %.3g (limit %.3g)\n",
                (unsigned long long)accuracy_.channels, accuracy_.r, kMaxRError, accuracy_.q, kMaxQError,
                accuracy_.rec, kMaxRecError);
    std::printf("qr: low-noise set of %llu channels (measured only): max |R error| %.3g, max |Q1^H error| %.3g, "
                "max |HP - Q1 R| %.3g\n",
                (unsigned long long)low_noise_.channels, low_noise_.r, low_noise_.q, low_noise_.rec);
    std::printf("qr: directed set of %llu channels in floating-point order (measured only): max |R error| %.3g, "
                "max |Q1^H error| %.3g, max |HP - Q1 R| %.3g\n",
                (unsigned long long)directed_.channels, directed_.r, directed_.q, directed_.rec);
    std::printf("qr: %llu directed channels over the accuracy-set limits (measured only)\n",
                (unsigned long long)directed_over_);
    bool ok = mismatches_ == 0 && own_mismatches_ == 0 && order_errors_ == 0 && accuracy_.channels > 0 &&
              order_mismatches_ == 0 && orders_checked_ >= checked_;
    ok = ok && accuracy_.r <= kMaxRError && accuracy_.q <= kMaxQError && accuracy_.rec <= kMaxRecError;
    return ok;
  }

  [[noreturn]] void fail(const char* what) {
    std::printf("qr: FAIL at cycle %llu: %s\n", (unsigned long long)cycle_, what);
    std::exit(1);
  }

  void finish() {
    top_->final();
#if VM_COVERAGE
    context_->coveragep()->write("coverage.dat");
#endif
  }

  std::deque<Item>& in_flight() { return in_flight_; }
  bool offering() const { return offering_; }
  Vhx_qr& top() { return *top_; }
  uint64_t cycle() const { return cycle_; }
  tb::Rng& rng() { return rng_; }
  void clear_queue() { to_send_.clear(); }

 private:
  static std::vector<std::vector<double>> cholesky_exp(int size, double rho) {
    std::vector<std::vector<double>> a(size, std::vector<double>(size));
    for (int i = 0; i < size; ++i) {
      for (int j = 0; j < size; ++j) a[i][j] = std::pow(rho, std::abs(i - j));
    }
    std::vector<std::vector<double>> l(size, std::vector<double>(size));
    for (int j = 0; j < size; ++j) {
      double diag = a[j][j];
      for (int k = 0; k < j; ++k) diag -= l[j][k] * l[j][k];
      l[j][j] = std::sqrt(diag);
      for (int i = j + 1; i < size; ++i) {
        double sum = a[i][j];
        for (int k = 0; k < j; ++k) sum -= l[i][k] * l[j][k];
        l[i][j] = sum / l[j][j];
      }
    }
    return l;
  }

  tb::Rng rng_;
  tb::Rng flow_rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhx_qr> top_;
  std::deque<Item> to_send_;
  std::deque<Item> in_flight_;
  std::deque<Item> order_wait_;  // channels whose order has not been taken
  uint64_t results_seen_ = 0;
  uint64_t orders_taken_ = 0;
  std::vector<uint64_t> order_latencies_;
  uint64_t orders_checked_ = 0;
  uint64_t order_mismatches_ = 0;
  bool offering_ = false;
  uint64_t cycle_ = 0;
  uint64_t progress_cycle_ = 0;
  uint64_t last_accept_ = 0;
  unsigned next_tag_ = 0;
  std::vector<uint64_t> latencies_;
  std::vector<uint64_t> intervals_;
  uint64_t checked_ = 0;
  uint64_t mismatches_ = 0;
  uint64_t own_mismatches_ = 0;
  uint64_t order_checked_ = 0;
  uint64_t order_errors_ = 0;
  uint64_t near_ties_ = 0;
  uint64_t kind_count_[kKinds] = {};
  Errors accuracy_;
  Errors low_noise_;
  Errors directed_;
  uint64_t directed_over_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }
  Bench bench(seed);
  bool ok = true;
  bench.reset(4);

  // LATENCY AND INTERVAL, no backpressure
  for (int n = 1; n <= hx::kMaxStreams; ++n) {
    std::vector<int> antenna_counts{n};
    if (n != hx::kMaxAntennas) antenna_counts.push_back(hx::kMaxAntennas);
    for (const int m : antenna_counts) {
      bench.start_measure();
      for (int j = 0; j < 8; ++j) bench.queue(Kind::kRayleigh, n, m);
      bench.run(1.0, 1.0);
      const uint64_t latency = bench.max_latency();
      const uint64_t order_latency = bench.max_order_latency();
      const uint64_t interval = bench.max_interval();
      const bool at_8x8 = n == 8;
      const bool small = n <= 4;
      const uint64_t limit = at_8x8 ? 160 : (small ? 80 : 160);
      const bool pass = interval <= limit && (!at_8x8 || latency <= 160);
      std::printf("qr: %dx%d latency %llu cycles, order %llu cycles, interval %llu cycles (limit %llu%s) %s\n",
                  n, m, (unsigned long long)latency, (unsigned long long)order_latency, (unsigned long long)interval,
                  (unsigned long long)limit,
                  at_8x8 ? ", latency limit 160" : "", pass ? "ok" : "FAIL");
      ok = ok && pass;
    }
  }

  // RANDOM TRAFFIC WITH BACKPRESSURE
  const Kind stress[] = {Kind::kZeroColumn, Kind::kMinSigma,  Kind::kFullScale, Kind::kRankOne,
                         Kind::kBlockZero,  Kind::kBlockZero, Kind::kDependent, Kind::kDependent};
  for (int n = 1; n <= hx::kMaxStreams; ++n) {
    for (int m = n; m <= hx::kMaxAntennas; ++m) {
      for (int j = 0; j < 6; ++j) {
        bench.queue(j % 2 ? Kind::kCorrelated : Kind::kRayleigh, n, m);
        if (bench.rng().chance(0.15)) bench.queue(Kind::kRejected, n, m);
      }
      for (const Kind kind : stress) bench.queue(kind, n, m);
      for (int j = 0; j < 2; ++j) bench.queue(Kind::kLowNoise, n, m);
    }
  }
  bench.run(0.7, 0.6);

  // RESET IN MID-TRAFFIC, then a channel in the first cycle after it
  for (int j = 0; j < 4; ++j) bench.queue(Kind::kRayleigh, 8, 8);
  for (int i = 0; i < 150; ++i) bench.step(1.0, 0.3);
  if (bench.in_flight().empty()) {
    std::printf("qr: FAIL no channel in flight before the mid-traffic reset\n");
    ok = false;
  }
  bench.clear_queue();
  bench.reset(3);
  bench.queue(Kind::kRayleigh, 8, 8);
  bench.queue(Kind::kRejected, 4, 4);
  bench.queue(Kind::kCorrelated, 4, 8);
  bench.run(1.0, 0.5);

  ok = bench.summary() && ok;
  bench.finish();
  std::printf("qr: %s (seed %llu)\n", ok ? "PASS" : "FAIL", (unsigned long long)seed);
  return ok ? 0 : 1;
}
