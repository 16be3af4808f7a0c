// Unit testbench of hx_cond against the reference of doc/cond.rst.
#include <Eigen/Dense>
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <string>
#include <vector>

#include "Vhx_cond.h"
#include "cond_ref.h"
#include "hx_model.h"
#include "tb_rng.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kTimeout = 4000;  // cycles without progress

enum class Shape { kRayleigh, kCorrelated, kZeroColumn, kTwinColumns, kTiny, kLarge, kArbitrary };

struct Job {
  hx::QrRes res;
  hx::Ctx expected;  // the model's
  hx::Ctx reference;  // the testbench's own reading of doc/cond.rst
  double true_kappa = 0.0;  // SVD of the quantised H, 0 for a rejected job
};

struct Options {
  uint64_t seed = 1;
  int jobs = 0;
  int accuracy = 0;  // 8x8 Rayleigh channels in the accuracy run
  double accept_rate = 1.0;
  double ready_rate = 1.0;
  int late_gap = -1;  // cycles from offering the order to offering the result, -1 for a random gap
  std::string coverage;  // coverage data file, for a build with coverage
};

int32_t quantise(double value) {
  long code = std::lround(value * 2048.0);
  return int32_t(std::clamp<long>(code, -32768, 32767));
}

// H (antennas x streams) in Q4.11 and its Gram matrix in Q15.16, in detection order
Job make_job(tb::Rng& rng, int streams, int antennas, Shape shape, bool reject) {
  Job job;
  hx::QrRes& res = job.res;
  res.job.tag = uint8_t(rng.range(0, 255));
  res.job.set = uint8_t(rng.range(0, 7));
  res.job.group = uint16_t(rng.range(0, 65535));
  res.job.declared = uint8_t(rng.range(1, 64));
  res.job.status = reject ? uint8_t(rng.range(hx::kStDisabled, hx::kStShort)) : uint8_t(rng.range(0, 2));
  res.job.sigma2 = uint32_t(rng.range(16, 1 << 20));
  res.job.cfg.enable = true;
  res.job.cfg.streams = uint8_t(streams);
  res.job.cfg.antennas = uint8_t(antennas);
  for (auto& mod : res.job.cfg.mod) mod = uint8_t(rng.range(0, 4));
  res.job.cfg.kappa_th = rng.chance(0.5) ? 0x0A00 : uint16_t(rng.range(0x0100, 0x4000));
  res.job.cfg.k_low = uint8_t(rng.range(1, 16));
  res.job.cfg.k_high = uint8_t(rng.range(1, 16));
  res.inv_sigma2 = uint32_t(rng.range(0, (1 << 24) - 1));

  std::array<uint8_t, 8> perm{0, 1, 2, 3, 4, 5, 6, 7};
  for (int i = streams - 1; i > 0; --i) std::swap(perm[i], perm[rng.range(0, i)]);
  res.perm = perm;
  for (int i = 0; i < 8; ++i) res.r.diag[i] = rng.range(0, (1 << 17) - 1);
  for (auto& entry : res.r.off) entry = {rng.range(-(1 << 17), (1 << 17) - 1), rng.range(-(1 << 17), (1 << 17) - 1)};
  for (auto& row : res.qh)
    for (auto& entry : row) entry = {rng.range(-32768, 32767), rng.range(-32768, 32767)};

  if (reject) return job;

  // channel
  using CMatrix = Eigen::MatrixXcd;
  CMatrix h(antennas, streams);
  for (int a = 0; a < antennas; ++a)
    for (int s = 0; s < streams; ++s)
      h(a, s) = std::complex<double>(rng.normal(), rng.normal()) * std::sqrt(0.5);
  if (shape == Shape::kCorrelated) {
    double rho_rx = 0.5 + 0.45 * rng.uniform();
    double rho_tx = 0.5 + 0.45 * rng.uniform();
    auto factor = [](int size, double rho) {
      Eigen::MatrixXd corr(size, size);
      for (int i = 0; i < size; ++i)
        for (int j = 0; j < size; ++j) corr(i, j) = std::pow(rho, std::abs(i - j));
      return Eigen::MatrixXd(Eigen::LLT<Eigen::MatrixXd>(corr).matrixL());
    };
    h = factor(antennas, rho_rx).cast<std::complex<double>>() * h *
        factor(streams, rho_tx).transpose().cast<std::complex<double>>();
  }
  double gain = 1.0;
  if (shape == Shape::kTiny) gain = 1.0 / 64.0;
  if (shape == Shape::kLarge) gain = 4.0;
  h *= gain;
  if (shape == Shape::kZeroColumn) h.col(rng.range(0, streams - 1)).setZero();
  if (shape == Shape::kTwinColumns && streams > 1) {
    int first = rng.range(0, streams - 1);
    int second = (first + 1) % streams;
    h.col(second) = h.col(first);
  }

  std::vector<std::vector<std::array<int32_t, 2>>> code(antennas, std::vector<std::array<int32_t, 2>>(streams));
  CMatrix quantised(antennas, streams);
  for (int a = 0; a < antennas; ++a)
    for (int s = 0; s < streams; ++s) {
      code[a][s] = {quantise(h(a, s).real()), quantise(h(a, s).imag())};
      quantised(a, s) = std::complex<double>(code[a][s][0], code[a][s][1]) / 2048.0;
    }

  // G = H^H H at 2^22, rounded to Q15.16, in detection order
  auto gram = [&](int i, int j, int64_t* re, int64_t* im) {
    int64_t sum_re = 0, sum_im = 0;
    for (int a = 0; a < antennas; ++a) {
      int64_t xr = code[a][perm[i]][0], xi = code[a][perm[i]][1];
      int64_t yr = code[a][perm[j]][0], yi = code[a][perm[j]][1];
      sum_re += xr * yr + xi * yi;
      sum_im += xr * yi - xi * yr;
    }
    *re = (sum_re + 32) >> 6;
    *im = (sum_im + 32) >> 6;
  };
  for (int i = 0; i < streams; ++i) {
    int64_t re, im;
    gram(i, i, &re, &im);
    res.gram.diag[i] = int32_t(re);
    for (int j = i + 1; j < streams; ++j) {
      gram(i, j, &re, &im);
      res.gram.off[hx::off_index(i, j)] = {int32_t(re), int32_t(im)};
    }
  }

  // any 32-bit Gram words, which no channel gives, to drive the saturations
  if (shape == Shape::kArbitrary) {
    auto word = [&]() { return int32_t(uint32_t(rng.next())) >> rng.range(0, 24); };
    for (int i = 0; i < streams; ++i) {
      res.gram.diag[i] = word();
      for (int j = i + 1; j < streams; ++j) res.gram.off[hx::off_index(i, j)] = {word(), word()};
    }
    return job;
  }

  Eigen::JacobiSVD<CMatrix> svd(quantised);
  const auto& sv = svd.singularValues();
  double smin = sv(sv.size() - 1);
  job.true_kappa = smin > 0.0 ? sv(0) / smin : INFINITY;
  return job;
}

void print_ctx_diff(const hx::Ctx& got, const hx::Ctx& want) {
  std::printf("  kappa got 0x%04x want 0x%04x, chan_k got %d want %d, singular got %d want %d\n", got.kappa,
              want.kappa, got.chan_k, want.chan_k, got.singular, want.singular);
  if (!(got.r == want.r)) std::printf("  r differs\n");
  if (!(got.r_frac == want.r_frac)) std::printf("  r_frac differs\n");
  if (!(got.job == want.job)) std::printf("  job differs\n");
  if (got.perm != want.perm) std::printf("  perm differs\n");
  if (!(got.qh == want.qh)) std::printf("  qh differs\n");
  if (got.inv_sigma2 != want.inv_sigma2) std::printf("  inv_sigma2 differs\n");
}

// Layout of hx_qr_order_t: gram in the low bits, then perm, then job
constexpr int kOrderGramLsb = 0;
constexpr int kOrderPermLsb = kOrderGramLsb + hx::kGramBits;
constexpr int kOrderJobLsb = kOrderPermLsb + 3 * hx::kMaxStreams;
constexpr int kOrderBits = kOrderJobLsb + hx::kJobBits;

void place(hx::Words& words, int lsb, const hx::Words& field, int width) {
  for (int b = 0; b < width; b += 32) {
    const int chunk = std::min(32, width - b);
    hx::set_bits(words.data(), lsb + b, chunk, hx::get_bits(field.data(), b, chunk));
  }
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), handshake_rng_(seed ^ 0x5A5A5A5Aull) {
    // a falling edge on rst_ni, so the asynchronous reset acts before the first clock
    top_.clk = 0;
    top_.rst_ni = 0;
    top_.order_valid_i = 0;
    top_.res_valid_i = 0;
    top_.ctx_ready_i = 0;
    top_.eval();
    top_.rst_ni = 1;
    top_.eval();
    top_.rst_ni = 0;
    top_.eval();
  }

  ~Bench() { top_.final(); }

  bool reset(int cycles) {
    top_.rst_ni = 0;
    bool ok = true;
    for (int i = 0; i < cycles; ++i) ok = tick_checked_reset() && ok;
    top_.rst_ni = 1;
    pending_.clear();
    expected_.clear();
    late_.clear();
    order_offering_ = false;
    late_offering_ = false;
    return ok;
  }

  // Gap from offering a channel's order to offering its result: right behind it, a short random
  // gap, or long after the estimate has finished.
  int draw_gap(const Options& options) {
    if (options.late_gap >= 0) return std::max(1, options.late_gap);
    int pick = handshake_rng_.range(0, 3);
    if (pick == 0) return 1;
    if (pick == 3) return handshake_rng_.range(120, 300);
    return handshake_rng_.range(1, 40);
  }

  // One clock cycle; returns false on a failure. Each part is held on its port until taken, and
  // a result is offered no earlier than the cycle after its order was first offered.
  bool tick(const Options& options) {
    bool ok = true;
    if (!order_offering_ && !pending_.empty() && handshake_rng_.chance(options.accept_rate)) {
      order_offering_ = true;
      const hx::QrRes& res = pending_.front().res;
      hx::Words words(hx::words_for(kOrderBits));
      hx::Words job_words = hx::pack(res.job);
      hx::Words gram_words = hx::pack(res.gram);
      place(words, kOrderJobLsb, job_words, hx::kJobBits);
      place(words, kOrderGramLsb, gram_words, hx::kGramBits);
      for (int k = 0; k < hx::kMaxStreams; ++k) hx::set_bits(words.data(), kOrderPermLsb + 3 * k, 3, res.perm[k]);
      for (size_t w = 0; w < words.size(); ++w) top_.order_i[w] = words[w];
      late_.push_back({res, cycle_ + draw_gap(options)});
    }
    if (!late_offering_ && !late_.empty() && cycle_ >= late_.front().earliest &&
        handshake_rng_.chance(options.accept_rate)) {
      late_offering_ = true;
      hx::Words words = hx::pack(late_.front().res);
      for (size_t w = 0; w < words.size(); ++w) top_.res_i[w] = words[w];
    }
    top_.order_valid_i = order_offering_;
    top_.res_valid_i = late_offering_;
    top_.ctx_ready_i = handshake_rng_.chance(options.ready_rate) ? 1 : 0;
    top_.eval();

    bool accepted = top_.order_valid_i && top_.order_ready_o;
    bool late_accepted = top_.res_valid_i && top_.res_ready_o;
    bool delivered = top_.ctx_valid_o && top_.ctx_ready_i;
    if (accepted && late_accepted) ++taken_together_;
    if (late_accepted) {
      late_.pop_front();
      late_offering_ = false;
      late_accept_cycle_.push_back(cycle_);
      idle_ = 0;
    }
    if (delivered) {
      hx::Words words(hx::words_for(hx::kCtxBits));
      for (size_t w = 0; w < words.size(); ++w) words[w] = top_.ctx_o[w];
      hx::Ctx got = hx::unpack_as<hx::Ctx>(words);
      if (expected_.empty()) {
        std::printf("FAIL: context delivered with none expected at cycle %ld\n", cycle_);
        ok = false;
      } else {
        const Job& want = expected_.front();
        if (!(want.reference == want.expected)) {
          std::printf("FAIL: job %ld (streams %d), the model and the testbench reference disagree\n",
                      delivered_count_, want.res.job.cfg.streams);
          print_ctx_diff(want.reference, want.expected);
          ok = false;
        }
        if (!(got == want.expected)) {
          std::printf("FAIL: job %ld (streams %d) mismatch at cycle %ld\n", delivered_count_,
                      want.res.job.cfg.streams, cycle_);
          print_ctx_diff(got, want.expected);
          ok = false;
        }
        if (want.true_kappa > 0.0) kappa_pairs_.push_back({got.kappa / 256.0, want.true_kappa});
        latencies_.push_back({want.res.job.cfg.streams, cycle_ - accept_cycle_.front()});
        accept_cycle_.pop_front();
        if (late_accept_cycle_.empty()) {
          std::printf("FAIL: context delivered before its result was taken at cycle %ld\n", cycle_);
          ok = false;
        } else {
          late_latencies_.push_back({want.res.job.cfg.streams, cycle_ - late_accept_cycle_.front()});
          late_accept_cycle_.pop_front();
        }
        expected_.pop_front();
      }
      ++delivered_count_;
      idle_ = 0;
    }
    if (accepted) {
      if (last_accept_ >= 0) intervals_.push_back({pending_.front().res.job.cfg.streams, cycle_ - last_accept_});
      last_accept_ = cycle_;
      expected_.push_back(pending_.front());
      accept_cycle_.push_back(cycle_);
      pending_.pop_front();
      order_offering_ = false;
      idle_ = 0;
    }

    top_.clk = 1;
    top_.eval();
    top_.clk = 0;
    top_.eval();
    ++cycle_;
    if (!expected_.empty() || !pending_.empty() || !late_.empty()) {
      if (++idle_ > kTimeout) {
        std::printf("FAIL: no progress for %d cycles at cycle %ld\n", kTimeout, cycle_);
        ok = false;
      }
    }
    return ok;
  }

  bool run(const Options& options) {
    while (!pending_.empty() || !expected_.empty() || !late_.empty()) {
      if (!tick(options)) return false;
    }
    return true;
  }

  void push(const Job& job) { pending_.push_back(job); }

  bool busy() const { return !pending_.empty() || !expected_.empty() || !late_.empty(); }

  // Reset with jobs in flight; the jobs still inside are lost, and the ports must stay quiet.
  bool reset_in_flight() {
    top_.rst_ni = 0;
    bool ok = true;
    for (int i = 0; i < 3; ++i) ok = tick_checked_reset() && ok;
    top_.rst_ni = 1;
    expected_.clear();
    accept_cycle_.clear();
    late_accept_cycle_.clear();
    late_.clear();
    order_offering_ = false;
    late_offering_ = false;
    last_accept_ = -1;
    return ok;
  }

  tb::Rng& rng() { return rng_; }
  std::vector<std::pair<double, double>>& kappa_pairs() { return kappa_pairs_; }
  std::vector<std::pair<int, long>>& latencies() { return latencies_; }
  std::vector<std::pair<int, long>>& late_latencies() { return late_latencies_; }
  long taken_together() const { return taken_together_; }
  std::vector<std::pair<int, long>>& intervals() { return intervals_; }
  void clear_measurements() {
    latencies_.clear();
    late_latencies_.clear();
    intervals_.clear();
    last_accept_ = -1;
  }

 private:
  bool tick_checked_reset() {
    top_.order_valid_i = 1;
    top_.res_valid_i = 1;
    top_.ctx_ready_i = 1;
    top_.eval();
    bool ok = true;
    if (top_.order_ready_o || top_.res_ready_o || top_.ctx_valid_o) {
      std::printf("FAIL: handshake signal high during reset at cycle %ld\n", cycle_);
      ok = false;
    }
    top_.clk = 1;
    top_.eval();
    top_.clk = 0;
    top_.eval();
    ++cycle_;
    return ok;
  }

  Vhx_cond top_;
  tb::Rng rng_;  // stimulus
  tb::Rng handshake_rng_;  // valid and ready patterns, apart so timing never changes the stimulus
  std::deque<Job> pending_;
  std::deque<Job> expected_;
  std::deque<long> accept_cycle_;
  struct Late {
    hx::QrRes res;
    long earliest;
  };
  std::deque<Late> late_;  // results whose order has been offered
  std::deque<long> late_accept_cycle_;
  bool order_offering_ = false;
  bool late_offering_ = false;
  std::vector<std::pair<int, long>> late_latencies_;
  long taken_together_ = 0;  // results taken in the cycle of their order
  long cycle_ = 0;
  long idle_ = 0;
  long delivered_count_ = 0;
  long last_accept_ = -1;
  std::vector<std::pair<double, double>> kappa_pairs_;
  std::vector<std::pair<int, long>> latencies_;
  std::vector<std::pair<int, long>> intervals_;
};

Job finish(Job job) {
  job.expected = hx::cond(job.res);
  job.reference = cond_ref::cond(job.res);
  return job;
}

Job random_job(tb::Rng& rng) {
  int streams = rng.range(1, 8);
  int antennas = rng.range(streams, 8);
  int pick = rng.range(0, 99);
  Shape shape = pick < 45 ? Shape::kRayleigh
                : pick < 75 ? Shape::kCorrelated
                : pick < 83 ? Shape::kZeroColumn
                : pick < 89 ? Shape::kTwinColumns
                : pick < 93 ? Shape::kTiny
                : pick < 96 ? Shape::kLarge
                            : Shape::kArbitrary;
  return finish(make_job(rng, streams, antennas, shape, rng.chance(0.08)));
}

// Latency from the order with the result right behind it, and from the result when it follows
// its order by late_gap cycles.
bool measure(Bench& bench, int streams, int late_gap, long* latency, long* late_latency, long* interval) {
  Options quiet;
  quiet.late_gap = 1;
  bench.clear_measurements();
  const Job job = finish(make_job(bench.rng(), streams, 8, Shape::kRayleigh, false));
  bench.push(job);
  if (!bench.run(quiet)) return false;
  *latency = bench.latencies().back().second;
  quiet.late_gap = late_gap;
  bench.clear_measurements();
  bench.push(job);
  if (!bench.run(quiet)) return false;
  *late_latency = bench.late_latencies().back().second;
  quiet.late_gap = 1;
  bench.clear_measurements();
  for (int i = 0; i < 8; ++i) bench.push(finish(make_job(bench.rng(), streams, 8, Shape::kRayleigh, false)));
  if (!bench.run(quiet)) return false;
  long worst = 0;
  for (size_t i = 2; i < bench.intervals().size(); ++i) worst = std::max(worst, bench.intervals()[i].second);
  *interval = worst;
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options options;
  options.jobs = 600;
  options.accuracy = 500;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) options.seed = std::stoull(arg.substr(6));
    if (arg.rfind("+jobs=", 0) == 0) options.jobs = std::stoi(arg.substr(6));
    if (arg.rfind("+accuracy=", 0) == 0) options.accuracy = std::stoi(arg.substr(10));
    if (arg.rfind("+coverage=", 0) == 0) options.coverage = arg.substr(10);
  }

  Bench bench(options.seed);
  bool ok = true;
  int failures = 0;
  auto check = [&](bool result, const char* name) {
    std::printf("%s: %s\n", name, result ? "pass" : "FAIL");
    if (!result) ++failures;
    ok = ok && result;
  };
  check(bench.reset(4), "ports quiet during reset");

  // directed: singular, rejected, every size
  {
    Options quiet;
    for (int streams = 1; streams <= 8; ++streams) {
      bench.push(finish(make_job(bench.rng(), streams, 8, Shape::kZeroColumn, false)));
      bench.push(finish(make_job(bench.rng(), streams, streams, Shape::kRayleigh, false)));
      bench.push(finish(make_job(bench.rng(), streams, 8, Shape::kRayleigh, true)));
    }
    check(bench.run(quiet), "directed sizes, zero columns and rejected jobs");
  }

  // threshold at, just below and just above the estimate
  {
    Options quiet;
    for (int i = 0; i < 4; ++i) {
      Job base = make_job(bench.rng(), 8 - i, 8, Shape::kCorrelated, false);
      uint16_t kappa = hx::cond(base.res).kappa;
      for (int offset : {-1, 0, 1}) {
        Job job = base;
        job.res.job.cfg.kappa_th = uint16_t(std::clamp(int(kappa) + offset, 0, 0xFFFF));
        job.res.job.cfg.k_low = 3;
        job.res.job.cfg.k_high = 14;
        bench.push(finish(job));
      }
    }
    check(bench.run(quiet), "kappa threshold edges");
  }

  // words in the lanes past the stream count, which every stage must ignore
  {
    Options quiet;
    for (int streams = 1; streams <= 7; ++streams) {
      for (int i = 0; i < 4; ++i) {
        Job job = make_job(bench.rng(), streams, 8, Shape::kRayleigh, false);
        for (int lane = streams; lane < 8; ++lane) {
          job.res.gram.diag[lane] = (i & 1) ? 0x7FFFFFFF : int32_t(bench.rng().range(1 << 20, (1 << 30) - 1));
          for (int other = 0; other < 8; ++other) {
            if (other == lane) continue;
            int row = std::min(lane, other), col = std::max(lane, other);
            job.res.gram.off[hx::off_index(row, col)] = {int32_t(bench.rng().range(1 << 20, (1 << 30) - 1)),
                                                         int32_t(bench.rng().range(1 << 20, (1 << 30) - 1))};
          }
        }
        bench.push(finish(job));
      }
    }
    check(bench.run(quiet), "words in unused lanes");
  }

  // QR results from the model's QR, so the Gram matrix, R and the order are the ones QR hands over
  {
    Options busy;
    busy.ready_rate = 0.6;
    for (int i = 0; i < 60; ++i) {
      int streams = bench.rng().range(1, 8);
      Job job = make_job(bench.rng(), streams, bench.rng().range(streams, 8),
                         i % 5 == 0 ? Shape::kZeroColumn : Shape::kCorrelated, false);
      hx::Channel channel;
      channel.job = job.res.job;
      for (int c = 0; c < streams; ++c)
        for (int a = 0; a < channel.job.cfg.antennas; ++a)
          channel.h[c][a] = {bench.rng().range(-4096, 4096), bench.rng().range(-4096, 4096)};
      if (i % 5 == 0) channel.h[bench.rng().range(0, streams - 1)] = {};
      job.res = hx::qr(channel);
      job.true_kappa = 0.0;
      bench.push(finish(job));
    }
    check(bench.run(busy), "results of the model's QR");
  }

  // random mix with backpressure on both sides
  {
    Options busy;
    busy.accept_rate = 0.7;
    busy.ready_rate = 0.4;
    for (int i = 0; i < options.jobs; ++i) bench.push(random_job(bench.rng()));
    check(bench.run(busy), "random mix under backpressure");
    std::printf("results taken in the cycle of their order: %ld\n", bench.taken_together());
    check(options.jobs == 0 || bench.taken_together() > 0, "result taken with its order");
  }

  // reset with jobs inside, then traffic from the first cycle after it
  {
    Options busy;
    busy.ready_rate = 0.3;
    for (int i = 0; i < 6; ++i) bench.push(random_job(bench.rng()));
    bool result = true;
    for (int i = 0; i < 200 && result; ++i) result = bench.tick(busy);
    result = bench.reset_in_flight() && result;
    for (int i = 0; i < 6; ++i) bench.push(random_job(bench.rng()));
    result = bench.run(busy) && result;
    check(result, "reset in mid-traffic");
  }

  // latency and interval
  // The gap is that of the QR unit's order and result at eight antennas.
  for (auto [streams, gap] : {std::pair{8, 39}, std::pair{4, 27}, std::pair{2, 23}}) {
    long latency = 0, late_latency = 0, interval = 0;
    bool result = measure(bench, streams, gap, &latency, &late_latency, &interval);
    std::printf("streams %d: latency %ld cycles from the order, %ld from a result %d cycles behind it, "
                "interval %ld cycles\n",
                streams, latency, late_latency, gap, interval);
    long budget = streams > 4 ? 160 : 80;
    check(result && interval <= budget, streams == 8 ? "interval at 8 streams" : "interval at 4 streams or fewer");
  }

  // accuracy against the SVD
  if (options.accuracy > 0) {
    bench.kappa_pairs().clear();
    Options quiet;
    for (int i = 0; i < options.accuracy; ++i)
      bench.push(finish(make_job(bench.rng(), 8, 8, Shape::kRayleigh, false)));
    bool result = bench.run(quiet);
    int within = 0;
    for (const auto& [estimate, truth] : bench.kappa_pairs()) {
      double ratio = estimate / truth;
      if (ratio >= 0.5 && ratio <= 2.0) ++within;
    }
    double share = bench.kappa_pairs().empty() ? 0.0 : double(within) / double(bench.kappa_pairs().size());
    std::printf("accuracy: %d of %zu 8x8 Rayleigh channels within a factor of two of the SVD (%.2f%%)\n", within,
                bench.kappa_pairs().size(), 100.0 * share);
    std::vector<double> ratios;
    for (const auto& [estimate, truth] : bench.kappa_pairs()) ratios.push_back(estimate / truth);
    std::sort(ratios.begin(), ratios.end());
    if (!ratios.empty()) {
      auto at = [&](double fraction) { return ratios[size_t(fraction * double(ratios.size() - 1))]; };
      std::printf("estimate / SVD: 5%% %.3f, median %.3f, 95%% %.3f\n", at(0.05), at(0.5), at(0.95));
    }
    check(result && share >= 0.95, "kappa accuracy");
  }

#if VM_COVERAGE
  if (!options.coverage.empty()) Verilated::threadContextp()->coveragep()->write(options.coverage.c_str());
#endif
  std::printf("%s: %d failed\n", ok ? "PASS" : "FAIL", failures);
  return ok ? 0 : 1;
}
