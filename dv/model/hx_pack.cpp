#include <type_traits>

#include "hx_model.h"

namespace hx {

// BIT FIELDS

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    int pos = lsb + b;
    value |= uint64_t((words[pos >> 5] >> (pos & 31)) & 1u) << b;
  }
  return value;
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    int pos = lsb + b;
    uint32_t mask = 1u << (pos & 31);
    if ((value >> b) & 1u) {
      words[pos >> 5] |= mask;
    } else {
      words[pos >> 5] &= ~mask;
    }
  }
}

int64_t sign_extend(uint64_t value, int width) {
  if (width >= 64) return int64_t(value);
  uint64_t mask = (uint64_t(1) << width) - 1;
  value &= mask;
  if (value >> (width - 1)) value |= ~mask;
  return int64_t(value);
}

uint64_t to_u64(const Words& words) {
  uint64_t value = words.empty() ? 0 : words[0];
  if (words.size() > 1) value |= uint64_t(words[1]) << 32;
  return value;
}

Words from_u64(uint64_t value, int bits) {
  Words words(words_for(bits), 0);
  set_bits(words.data(), 0, bits, value);
  return words;
}

int off_index(int row, int col) { return row * (2 * kMaxStreams - row - 1) / 2 + (col - row - 1); }

// VISITORS
// Each struct is described once, most significant field first, and the same
// description sizes, packs and unpacks it.

namespace {

template <class S, class T>
using EnableFor = std::enable_if_t<std::is_same_v<std::remove_const_t<S>, T>, int>;

struct Sizer {
  int bits = 0;
  template <class T>
  void u(const T&, int width) {
    bits += width;
  }
  template <class T>
  void s(const T&, int width) {
    bits += width;
  }
};

struct Packer {
  uint32_t* words;
  int pos;
  template <class T>
  void u(const T& value, int width) {
    pos -= width;
    set_bits(words, pos, width, uint64_t(value));
  }
  template <class T>
  void s(const T& value, int width) {
    pos -= width;
    set_bits(words, pos, width, uint64_t(int64_t(value)));
  }
};

struct Unpacker {
  const uint32_t* words;
  int pos;
  template <class T>
  void u(T& value, int width) {
    pos -= width;
    value = T(get_bits(words, pos, width));
  }
  template <class T>
  void s(T& value, int width) {
    pos -= width;
    value = T(sign_extend(get_bits(words, pos, width), width));
  }
};

template <class V, class C>
void visit_cplx(V& v, C& c, int width) {
  v.s(c.q, width);
  v.s(c.i, width);
}

template <class V, class M>
void visit_cmat(V& v, M& m) {
  for (int a = kMaxStreams - 1; a >= 0; --a)
    for (int b = kMaxAntennas - 1; b >= 0; --b) visit_cplx(v, m[a][b], kSampleWidth);
}

template <class V, class P>
void visit_perm(V& v, P& perm) {
  for (int i = kMaxStreams - 1; i >= 0; --i) v.u(perm[i], 3);
}

template <class V, class S, EnableFor<S, Cfg> = 0>
void visit(V& v, S& c) {
  v.u(c.extrinsic, 1);
  v.u(c.prior, 1);
  v.u(c.report, 1);
  v.u(c.enable, 1);
  v.u(c.streams, 4);
  v.u(c.antennas, 4);
  for (int i = kMaxStreams - 1; i >= 0; --i) v.u(c.mod[i], 3);
  v.u(c.k_policy, 2);
  v.u(c.k_fixed, kKWidth);
  v.u(c.k_low, kKWidth);
  v.u(c.k_high, kKWidth);
  v.u(c.k_gamma_low, kKWidth);
  v.u(c.k_gamma_mid, kKWidth);
  v.u(c.k_gamma_high, kKWidth);
  v.u(c.sic_en, 1);
  v.u(c.kappa_th, kKappaWidth);
  v.u(c.ltv, kPedWidth);
  v.u(c.htv, kPedWidth);
  v.u(c.llr_scale, 8);
  v.u(c.llr_clip, 7);
}

template <class V, class S, EnableFor<S, Job> = 0>
void visit(V& v, S& j) {
  v.u(j.tag, 8);
  v.u(j.set, 3);
  v.u(j.group, 16);
  v.u(j.declared, 7);
  v.u(j.status, 4);
  v.u(j.holds_ref, 1);
  v.u(j.sigma2_clamped, 1);
  v.u(j.sigma2, kSigma2Width);
  visit(v, j.cfg);
}

template <class V, class S, EnableFor<S, Eoj> = 0>
void visit(V& v, S& e) {
  v.u(e.prior_cut, 1);
  v.u(e.report, 1);
  v.u(e.tag, 8);
  v.u(e.set, 3);
  v.u(e.group, 16);
  v.u(e.status, 4);
  v.u(e.declared, 7);
  v.u(e.delivered, 7);
  v.u(e.holds_ref, 1);
  v.u(e.sigma2_clamped, 1);
}

template <class V, class S, EnableFor<S, Channel> = 0>
void visit(V& v, S& c) {
  visit(v, c.job);
  visit_cmat(v, c.h);
}

template <class V, class S, EnableFor<S, RMat> = 0>
void visit(V& v, S& r) {
  for (int i = kMaxStreams - 1; i >= 0; --i) v.s(r.diag[i], kRWidth);
  for (int i = kOffDiag - 1; i >= 0; --i) visit_cplx(v, r.off[i], kRWidth);
}

template <class V, class S, EnableFor<S, RMatFrac> = 0>
void visit(V& v, S& r) {
  for (int i = kMaxStreams - 1; i >= 0; --i) v.u(r.diag[i], kRFracExtra);
  for (int i = kOffDiag - 1; i >= 0; --i) {
    v.u(r.off[i].q, kRFracExtra);
    v.u(r.off[i].i, kRFracExtra);
  }
}

template <class V, class S, EnableFor<S, Gram> = 0>
void visit(V& v, S& g) {
  for (int i = kMaxStreams - 1; i >= 0; --i) v.s(g.diag[i], kGramWidth);
  for (int i = kOffDiag - 1; i >= 0; --i) visit_cplx(v, g.off[i], kGramWidth);
}

template <class V, class S, EnableFor<S, QrRes> = 0>
void visit(V& v, S& q) {
  visit(v, q.job);
  visit_perm(v, q.perm);
  visit(v, q.r);
  visit(v, q.gram);
  visit_cmat(v, q.qh);
  v.u(q.inv_sigma2, kInvSigma2Width);
}

template <class V, class S, EnableFor<S, Ctx> = 0>
void visit(V& v, S& c) {
  visit(v, c.job);
  visit_perm(v, c.perm);
  visit(v, c.r);
  visit(v, c.r_frac);
  visit_cmat(v, c.qh);
  v.u(c.inv_sigma2, kInvSigma2Width);
  v.u(c.kappa, kKappaWidth);
  v.u(c.chan_k, kKWidth);
  v.u(c.singular, 1);
}

template <class V, class S, EnableFor<S, SlotDesc> = 0>
void visit(V& v, S& d) {
  v.u(d.extrinsic, 1);
  v.u(d.prior, 1);
  v.u(d.report, 1);
  v.u(d.tag, 8);
  v.u(d.set, 3);
  v.u(d.streams, 4);
  v.u(d.antennas, 4);
  for (int i = kMaxStreams - 1; i >= 0; --i) v.u(d.mod_det[i], 3);
  visit_perm(v, d.perm);
  v.u(d.k_policy, 2);
  v.u(d.k_fixed, kKWidth);
  v.u(d.chan_k, kKWidth);
  v.u(d.k_gamma_low, kKWidth);
  v.u(d.k_gamma_mid, kKWidth);
  v.u(d.k_gamma_high, kKWidth);
  v.u(d.sic_en, 1);
  v.u(d.ltv, kPedWidth);
  v.u(d.htv, kPedWidth);
  v.u(d.sigma2, kSigma2Width);
  v.u(d.inv_sigma2, kInvSigma2Width);
  v.u(d.llr_scale, 8);
  v.u(d.llr_clip, 7);
}

template <class V, class S, EnableFor<S, Bcast> = 0>
void visit(V& v, S& b) {
  v.u(b.valid, 1);
  v.u(b.slot, 3);
  v.u(b.kind, 2);
  v.u(b.index, 3);
  v.u(b.last, 1);
  constexpr int kTop = kBcastWidth - 32 * (words_for(kBcastWidth) - 1);
  v.u(b.payload[words_for(kBcastWidth) - 1], kTop);
  for (int i = words_for(kBcastWidth) - 2; i >= 0; --i) v.u(b.payload[i], 32);
}

template <class V, class S, EnableFor<S, Done> = 0>
void visit(V& v, S& d) {
  v.u(d.valid, 1);
  visit(v, d.eoj);
}

template <class V, class S, EnableFor<S, Dispatch> = 0>
void visit(V& v, S& d) {
  v.u(d.slot, 3);
  v.u(d.tag, 8);
  v.u(d.ctx, 6);
}

template <class V, class S, EnableFor<S, Vec> = 0>
void visit(V& v, S& x) {
  for (int i = kMaxBits - 1; i >= 0; --i) v.s(x.la[i], kLlrWidth);
  v.u(x.prior, 1);
  for (int a = kMaxAntennas - 1; a >= 0; --a) visit_cplx(v, x.y[a], kSampleWidth);
  v.u(x.tag, 8);
  v.u(x.job_end, 1);
}

template <class V, class S, EnableFor<S, Record> = 0>
void visit(V& v, S& r) {
  v.u(r.live, 1);
  for (int i = kMaxLevels - 1; i >= 0; --i) v.u(r.path[i], kSymWidth);
  v.u(r.ped, kPedWidth);
  v.u(r.pass_live, kMaxStreams);
  for (int i = kMaxStreams - 1; i >= 0; --i) v.u(r.pass_ped[i], kPedWidth);
  for (int i = kMaxLevels - 1; i >= 0; --i) v.s(r.res[i], kResWidth);
}

template <class V, class S, EnableFor<S, Bundle> = 0>
void visit(V& v, S& b) {
  v.u(b.prior, 1);
  v.u(b.slot, 3);
  v.u(b.tag, 8);
  v.u(b.first_index, 6);
  v.u(b.members, 4);
  v.u(b.levels, 5);
  v.u(b.job_end, 1);
}

template <class V, class S, EnableFor<S, Prior> = 0>
void visit(V& v, S& p) {
  for (int e = kMaxLevels - 1; e >= 0; --e) {
    v.u(p.level[e].neg, kMaxLevelBits);
    for (int t = kMaxLevelBits - 1; t >= 0; --t) v.u(p.level[e].weight[t], kPedWidth);
  }
}

template <class V, class S, EnableFor<S, LlrVec> = 0>
void visit(V& v, S& l) {
  v.u(l.tag, 8);
  v.u(l.index, 6);
  v.u(l.job_end, 1);
  v.u(l.bytes, 7);
  for (int i = kMaxBits - 1; i >= 0; --i) v.s(l.llr[i], kLlrWidth);
}

template <class V, class S, EnableFor<S, HardDec> = 0>
void visit(V& v, S& h) {
  v.u(h.slot, 3);
  v.u(h.tag, 8);
  v.u(h.first_index, 6);
  v.u(h.members, 4);
  v.u(h.levels, 5);
  v.u(h.job_end, 1);
  v.u(h.report, 1);
  for (int i = kMaxLevels - 1; i >= 0; --i) v.u(h.path[i], kSymWidth);
}

template <class V, class S, EnableFor<S, Report> = 0>
void visit(V& v, S& r) {
  v.u(r.tag, 8);
  for (int i = kMaxStreams - 1; i >= 0; --i) v.u(r.evm[i], 8);
  for (int i = kMaxStreams - 1; i >= 0; --i) v.u(r.snr[i], 8);
}

template <class V, class S, EnableFor<S, Stat> = 0>
void visit(V& v, S& s) {
  v.u(s.valid, 1);
  v.u(s.nodes, 10);
  v.u(s.decisions, 5);
  v.u(s.k_sum, 9);
}

template <class V, class S, EnableFor<S, Err> = 0>
void visit(V& v, S& e) {
  v.u(e.status, 4);
  v.u(e.tag, 8);
  v.u(e.set, 3);
  v.u(e.group, 16);
}

template <class V, class S, EnableFor<S, CfgReq> = 0>
void visit(V& v, S& r) {
  v.u(r.stg_write, 1);
  v.u(r.commit, 1);
  v.u(r.word, 3);
  v.u(r.wdata, 32);
  v.u(r.rd_set, 1);
  v.u(r.rd_index, 3);
  v.u(r.rd_word, 3);
}

template <class V, class S, EnableFor<S, CfgRsp> = 0>
void visit(V& v, S& r) {
  v.u(r.rdata, 32);
  v.u(r.refused, 1);
  v.u(r.locked, kNumSets);
}

template <class T>
int width_of() {
  Sizer sizer;
  T value{};
  visit(sizer, value);
  return sizer.bits;
}

template <class T>
Words pack_any(const T& value) {
  int bits = width_of<T>();
  Words words(words_for(bits), 0);
  Packer packer{words.data(), bits};
  visit(packer, value);
  return words;
}

template <class T>
void unpack_any(const uint32_t* words, T& value) {
  Unpacker unpacker{words, width_of<T>()};
  visit(unpacker, value);
}

}  // namespace

template <class T>
int packed_bits() {
  return width_of<T>();
}

#define HX_PACK(T)                                                         \
  Words pack(const T& value) { return pack_any(value); }                   \
  bool operator==(const T& a, const T& b) { return pack(a) == pack(b); }   \
  bool operator!=(const T& a, const T& b) { return !(a == b); }            \
  void unpack(const uint32_t* words, T& value) { unpack_any(words, value); } \
  template int packed_bits<T>();

HX_PACK(Cfg)
HX_PACK(Job)
HX_PACK(Eoj)
HX_PACK(Channel)
HX_PACK(RMat)
HX_PACK(Gram)
HX_PACK(QrRes)
HX_PACK(Ctx)
HX_PACK(SlotDesc)
HX_PACK(Bcast)
HX_PACK(Done)
HX_PACK(Dispatch)
HX_PACK(Vec)
HX_PACK(Record)
HX_PACK(Bundle)
HX_PACK(Prior)
HX_PACK(LlrVec)
HX_PACK(RMatFrac)
HX_PACK(HardDec)
HX_PACK(Report)
HX_PACK(Stat)
HX_PACK(Err)
HX_PACK(CfgReq)
HX_PACK(CfgRsp)

#undef HX_PACK

}  // namespace hx
