#include <cstdio>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>

#include "hx_model.h"

// Reads jobs as whitespace-separated integers on stdin and prints the model's
// QR, context and per-vector results, one line each, for the Python checks.
//
//   job n m sigma2 k_policy k_fixed k_low k_high kappa_th sic ltv htv
//       llr_scale llr_clip count mod[0..n-1] h[c][a].(i q) y[v][a].(i q)
//
// "cond" in place of "job" takes the same fields with count 0 and prints only
// the context line. "wide W" in place of "job" runs the tree with W survivors
// at every level in place of the K decision, which the block cannot do.
// "qual" in place of "job" sets the report option and adds, after the vector
// lines, "report s0 .. s7 e0 .. e7" with the SNR and EVM codes by original
// stream.
//
// "prior E" before any of these sets the prior option, and the extrinsic
// option when E is 1. The vectors are then followed by B a priori LLRs each
// (la[v][0..B-1], output order). Such a job adds "rtree f L r[l][j].." with the
// real R of the tree by real level, row l first, and after each "vec" line
// "yhat v ..", the rotated vector by real level from 0, "post v B .." with the
// a posteriori LLRs and "ext v B .." with the extrinsic ones. The "vec" line
// carries the LLRs that the job's options select.
//
// "stats" before all of these adds, after the job's last line, "stats" with the
// saturation counts of the job's tree and LLRs: survivors, saturated survivors,
// survivors saturated by their penalty, levels tied at saturation, members,
// members with a saturated candidate, positions with both bit values in the
// list, of those the positions with one and with both minima saturated, and
// the largest abs(LLR) of the latter, abs(LLR + L_A) for extrinsic output.
//
// With the arguments "case FILE" it replays a case file of dv/tests/cases
// through Detector and prints the expected m_axis beats (see doc/model.rst).

using namespace hx;

namespace {

void print_qr(const QrRes& q, int n, int m) {
  std::cout << "qr";
  for (int k = 0; k < n; ++k) std::cout << ' ' << int(q.perm[k]);
  for (int k = 0; k < n; ++k) std::cout << ' ' << q.r.diag[k];
  for (int k = 0; k < n; ++k)
    for (int l = k + 1; l < n; ++l) std::cout << ' ' << q.r.off[off_index(k, l)].i << ' ' << q.r.off[off_index(k, l)].q;
  for (int k = 0; k < n; ++k)
    for (int a = 0; a < m; ++a) std::cout << ' ' << q.qh[k][a].i << ' ' << q.qh[k][a].q;
  std::cout << ' ' << q.inv_sigma2 << '\n';
}

void print_ctx(const Ctx& c) {
  std::cout << "ctx " << c.kappa << ' ' << int(c.chan_k) << ' ' << int(c.singular) << '\n';
}

// PAM index per original stream, I then Q, of the decisions the report uses
std::array<int, 2 * kMaxStreams> decision_indices(const SlotDesc& desc, const HardDec& hard, int member) {
  std::array<int, 2 * kMaxStreams> index{};
  const int levels = 2 * desc.streams;
  for (int c = 0; c < desc.streams; ++c)
    for (int a = 0; a < 2; ++a) {
      int u = hard.path[member * levels + levels - 1 - (2 * c + a)];
      index[2 * desc.perm[c] + a] = u & (pam_size(desc.mod_det[c]) - 1);
    }
  return index;
}

// Count and values, ending the line
void print_llrs(const LlrVec& vec) {
  std::cout << ' ' << int(vec.bytes);
  for (int b = 0; b < vec.bytes; ++b) std::cout << ' ' << int(vec.llr[b]);
  std::cout << '\n';
}

// CASE FILES
int run_case(const char* path) {
  std::ifstream file(path);
  if (!file) {
    std::cerr << "cannot open " << path << '\n';
    return 1;
  }
  Detector det;
  size_t contexts = 0;
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    std::istringstream words(line);
    std::string kind;
    if (!(words >> kind) || kind[0] == '#') continue;
    bool ok = true;
    if (kind == "W") {
      uint32_t addr = 0, data = 0;
      ok = bool(words >> std::hex >> addr >> data);
      if (ok && det.apb_write(addr, data).pslverr) {
        std::cerr << path << ':' << number << ": APB write returned pslverr\n";
        return 1;
      }
    } else if (kind == "I") {
      int last = 0;
      std::string data;
      ok = bool(words >> last >> data) && data.size() == 64 && (last == 0 || last == 1);
      uint32_t beat[8] = {};
      for (int w = 0; ok && w < 8; ++w) {
        size_t used = 0;
        beat[7 - w] = uint32_t(std::stoul(data.substr(8 * w, 8), &used, 16));
        ok = used == 8;
      }
      if (ok) det.in_beat(beat, last != 0);
    } else {
      ok = false;
    }
    if (!ok) {
      std::cerr << path << ':' << number << ": cannot read line\n";
      return 1;
    }

    // contexts as jobs are detected, then the beats they released
    for (; contexts < det.contexts().size(); ++contexts) {
      const Ctx& c = det.contexts()[contexts];
      std::printf("K %04x %d %d\n", unsigned(c.kappa), int(c.chan_k), int(c.singular));
    }
    while (det.out_pending()) {
      OutBeat b = det.pop_out();
      std::printf("O %d %04x %04x %08x%08x%08x%08x\n", int(b.tlast), unsigned(b.tuser), unsigned(b.tkeep),
                  b.tdata[3], b.tdata[2], b.tdata[1], b.tdata[0]);
    }
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc == 3 && std::string(argv[1]) == "case") return run_case(argv[2]);
  if (argc != 1) {
    std::cerr << "usage: hx_model_cli [case FILE]\n";
    return 1;
  }

  std::ios::sync_with_stdio(false);
  std::string word;
  while (std::cin >> word) {
    int search_k = 0;
    bool prior = false;
    int extrinsic = 0;
    const bool print_stats = word == "stats";
    if (print_stats) std::cin >> word;
    if (word == "prior") {
      std::cin >> extrinsic >> word;
      if (!std::cin || extrinsic < 0 || extrinsic > 1 || word == "cond") {
        std::cerr << "bad prior option\n";
        return 1;
      }
      prior = true;
    }
    if (word == "wide") {
      std::cin >> search_k;
      if (!std::cin || search_k < 1 || search_k > kMaxSearchK) {
        std::cerr << "bad search width\n";
        return 1;
      }
    } else if (word != "job" && word != "cond" && word != "qual") {
      std::cerr << "unknown command " << word << '\n';
      return 1;
    }
    int n, m, sigma2, policy, k_fixed, k_low, k_high, kappa_th, sic, ltv, htv, scale, clip, count;
    std::cin >> n >> m >> sigma2 >> policy >> k_fixed >> k_low >> k_high >> kappa_th >> sic >> ltv >> htv >>
        scale >> clip >> count;
    if (!std::cin || n < 1 || n > kMaxStreams || m < n || m > kMaxAntennas || count < 0 || count > kMaxVectors) {
      std::cerr << "bad job line\n";
      return 1;
    }
    Channel chan;
    Cfg& cfg = chan.job.cfg;
    cfg.enable = true;
    cfg.report = word == "qual";
    cfg.prior = prior;
    cfg.extrinsic = extrinsic != 0;
    cfg.streams = uint8_t(n);
    cfg.antennas = uint8_t(m);
    cfg.k_policy = uint8_t(policy);
    cfg.k_fixed = uint8_t(k_fixed);
    cfg.k_low = uint8_t(k_low);
    cfg.k_high = uint8_t(k_high);
    cfg.kappa_th = uint16_t(kappa_th);
    cfg.sic_en = sic != 0;
    cfg.ltv = uint32_t(ltv);
    cfg.htv = uint32_t(htv);
    cfg.llr_scale = uint8_t(scale);
    cfg.llr_clip = uint8_t(clip);
    cfg.mod.fill(0);
    for (int s = 0; s < n; ++s) {
      int mod;
      std::cin >> mod;
      cfg.mod[s] = uint8_t(mod);
    }
    chan.job.declared = uint8_t(count);
    chan.job.sigma2 = clamp_sigma2(uint32_t(sigma2), &chan.job.sigma2_clamped);
    chan.job.holds_ref = true;
    for (int c = 0; c < n; ++c)
      for (int a = 0; a < m; ++a) std::cin >> chan.h[c][a].i >> chan.h[c][a].q;
    std::vector<Vec> vectors(count);
    for (auto& v : vectors)
      for (int a = 0; a < m; ++a) std::cin >> v.y[a].i >> v.y[a].q;
    int bytes = 0;
    for (int s = 0; s < n; ++s) bytes += 2 * mod_bits(cfg.mod[s]);
    if (prior)
      for (auto& v : vectors) {
        v.prior = true;
        for (int k = 0; k < bytes; ++k) {
          int value = 0;
          std::cin >> value;
          if (value < -128 || value > 127) std::cin.setstate(std::ios::failbit);
          v.la[k] = int8_t(value == -128 ? -127 : value);  // as the front end reads it
        }
      }
    if (!std::cin) {
      std::cerr << "short input\n";
      return 1;
    }

    QrRes q = qr(chan);
    Ctx ctx = cond(q);
    if (word == "cond") {
      print_ctx(ctx);
      continue;
    }
    print_qr(q, n, m);
    print_ctx(ctx);

    SlotDesc desc = slot_desc(ctx);
    RColumns cols = r_columns(desc, ctx.r);
    const int levels = 2 * n;
    if (prior) {
      std::cout << "rtree " << uint64_t(desc.inv_sigma2) * desc.llr_scale << ' ' << levels;
      for (int l = 0; l < levels; ++l)
        for (int j = 0; j < levels; ++j) std::cout << ' ' << cols.r[l][j];
      std::cout << '\n';
    }
    RqMat rq = rq_matrix(ctx.r, ctx.r_frac);
    QualSums sums;
    TreeStats tree_stats;
    LlrStats llr_stats;
    int members = bundle_members(n);
    for (int first = 0; first < count; first += members) {
      int last = std::min(count, first + members);
      std::vector<Vec> group(vectors.begin() + first, vectors.begin() + last);
      Bundle bundle;
      Record root = rotate(ctx, desc, group, 0, uint8_t(first), last == count, bundle);
      const Prior levels_prior = prior_levels(desc, group);
      const BundleLa la = bundle_la(desc, group);
      auto records = tree(desc, cols, root, bundle, levels_prior, &tree_stats, search_k);
      HardDec hard = hard_dec(desc, records, bundle);
      if (desc.report) qual_add_bundle(desc, rq, root, hard, sums);
      auto llrs = llr(desc, records, bundle, la, &llr_stats);

      // both outputs of a prior job, whatever its extrinsic option
      std::vector<LlrVec> post, ext;
      if (prior) {
        SlotDesc other = desc;
        other.extrinsic = false;
        post = llr(other, records, bundle, la);
        other.extrinsic = true;
        ext = llr(other, records, bundle, la);
      }

      for (int i = 0; i < int(llrs.size()); ++i) {
        std::cout << "vec " << first + i;
        auto index = decision_indices(desc, hard, i);
        for (int s = 0; s < 2 * n; ++s) std::cout << ' ' << index[s];
        print_llrs(llrs[i]);
        if (!prior) continue;
        std::cout << "yhat " << first + i;
        for (int j = 0; j < levels; ++j) std::cout << ' ' << root.res[i * levels + levels - 1 - j];
        std::cout << "\npost " << first + i;
        print_llrs(post[i]);
        std::cout << "ext " << first + i;
        print_llrs(ext[i]);
      }
    }
    if (print_stats) {
      std::cout << "stats " << tree_stats.survivors << ' ' << tree_stats.saturated << ' '
                << tree_stats.penalty_saturated << ' ' << tree_stats.saturated_ties << ' ' << llr_stats.members
                << ' ' << llr_stats.members_saturated << ' ' << llr_stats.positions << ' '
                << llr_stats.one_saturated << ' ' << llr_stats.both_saturated << ' '
                << llr_stats.both_saturated_largest << '\n';
    }
    if (desc.report) {
      Report report = qual_report(desc, qual_slot(desc, rq), sums, 0);
      std::cout << "report";
      for (uint8_t code : report.snr) std::cout << ' ' << int(code);
      for (uint8_t code : report.evm) std::cout << ' ' << int(code);
      std::cout << '\n';
    }
  }
  return 0;
}
