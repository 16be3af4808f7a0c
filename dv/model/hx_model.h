#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace hx {

// SIZES
constexpr int kMaxStreams = 8;
constexpr int kMaxAntennas = 8;
constexpr int kMaxLevels = 2 * kMaxStreams;
constexpr int kMaxK = 16;
constexpr int kNumSets = 8;
constexpr int kNumSlots = 8;
constexpr int kNumContexts = 64;
constexpr int kMaxVectors = 64;
constexpr int kErrLogDepth = 8;
constexpr int kOffDiag = kMaxStreams * (kMaxStreams - 1) / 2;
constexpr int kMaxBits = 2 * 5 * kMaxStreams;
constexpr int kMaxLevelBits = 5;  // label bits of one real level

// NUMBER FORMATS
constexpr int kSampleWidth = 16;
constexpr int kSampleFrac = 11;
constexpr int kSigma2Width = 24;
constexpr int kSigma2Frac = 18;
constexpr uint32_t kSigma2Min = 16;
constexpr int kSigmaWidth = 18;
constexpr int kSigmaFrac = 15;
constexpr int kInvSigma2Width = 24;
constexpr int kInvSigma2Frac = 10;
constexpr int kRWidth = 18;
constexpr int kRFrac = 11;
constexpr int kRFracExtra = 4;  // extra fraction bits of a scaled R entry
constexpr int kQWidth = 16;
constexpr int kQFrac = 14;
constexpr int kGramWidth = 32;
constexpr int kGramFrac = 16;
constexpr int kResWidth = 20;
constexpr int kResFrac = 11;
constexpr int kPedWidth = 24;
constexpr int kPedFrac = 14;
constexpr uint32_t kPedMax = (1u << kPedWidth) - 1;
constexpr int kKappaWidth = 16;
constexpr int kKappaFrac = 8;
constexpr int kSymWidth = 5;
constexpr int kKWidth = 5;
constexpr int kLlrWidth = 8;
constexpr int kBcastWidth = kRWidth + (kMaxStreams - 1) * 2 * kRWidth;

// PACKED WIDTHS, equal to $bits() of the hx_pkg structs
constexpr int kCfgBits = 148;
constexpr int kJobBits = 212;
constexpr int kEojBits = 49;
constexpr int kChanBits = 2260;
constexpr int kRMatBits = 1152;
constexpr int kRMatFracBits = 256;
constexpr int kGramBits = 2048;
constexpr int kQrResBits = 5508;
constexpr int kCtxBits = 3738;
constexpr int kSlotDescBits = 209;
constexpr int kBcastBits = 280;
constexpr int kDoneBits = 50;
constexpr int kDispatchBits = 17;
constexpr int kVecBits = 906;
constexpr int kRecBits = 625;
constexpr int kBndBits = 28;
constexpr int kPriorBits = 2000;
constexpr int kLlrVecBits = 662;
constexpr int kHardBits = 108;
constexpr int kReportBits = 136;
constexpr int kStatBits = 25;
constexpr int kErrBits = 31;
constexpr int kCfgReqBits = 44;
constexpr int kCfgRspBits = 41;

constexpr int words_for(int bits) { return (bits + 31) / 32; }

// ENUMS
enum Mod : uint8_t { kQpsk = 0, k16Qam = 1, k64Qam = 2, k256Qam = 3, k1024Qam = 4 };
enum KPolicy : uint8_t { kKFixed = 0, kKChannel = 1, kKGamma = 2, kKMin = 3 };
enum Status : uint8_t {
  kStOk = 0,
  kStTruncated = 1,
  kStOverlong = 2,
  kStDisabled = 3,
  kStCount = 4,
  kStReserved = 5,
  kStShape = 6,
  kStShort = 7
};
enum BcKind : uint8_t { kBcDesc = 0, kBcQh = 1, kBcRcol = 2, kBcRfrac = 3 };

inline bool rejected(uint8_t status) { return status >= kStDisabled; }
inline int mod_bits(uint8_t mod) { return mod + 1; }  // bits per real dimension
inline int pam_size(uint8_t mod) { return 2 << mod; }
int off_index(int row, int col);  // hx_off_index, row < col

// STRUCTS, one per hx_pkg struct; signed fields hold sign-extended values
struct Cplx {
  int32_t i = 0;
  int32_t q = 0;
};

struct Cfg {
  bool extrinsic = false;  // prior jobs return extrinsic LLRs
  bool prior = false;      // vectors carry a priori LLRs
  bool report = false;
  bool enable = false;
  uint8_t streams = 8;
  uint8_t antennas = 8;
  std::array<uint8_t, kMaxStreams> mod{1, 1, 1, 1, 1, 1, 1, 1};  // per original stream
  uint8_t k_policy = kKFixed;
  uint8_t k_fixed = 10;
  uint8_t k_low = 2;
  uint8_t k_high = 12;
  uint8_t k_gamma_low = 10;
  uint8_t k_gamma_mid = 5;
  uint8_t k_gamma_high = 2;
  bool sic_en = false;
  uint16_t kappa_th = 0x0A00;
  uint32_t ltv = 12288;
  uint32_t htv = 49152;
  uint8_t llr_scale = 0x20;
  uint8_t llr_clip = 64;
};

struct Job {
  uint8_t tag = 0;
  uint8_t set = 0;
  uint16_t group = 0;
  uint8_t declared = 0;
  uint8_t status = kStOk;
  bool holds_ref = false;
  bool sigma2_clamped = false;
  uint32_t sigma2 = 0;
  Cfg cfg;
};

struct Eoj {
  bool prior_cut = false;  // TLAST cut the a priori LLRs of the job's last vector
  bool report = false;  // accepted job whose set takes a report
  uint8_t tag = 0;
  uint8_t set = 0;
  uint16_t group = 0;
  uint8_t status = kStOk;
  uint8_t declared = 0;
  uint8_t delivered = 0;
  bool holds_ref = false;
  bool sigma2_clamped = false;
};

using CMat = std::array<std::array<Cplx, kMaxAntennas>, kMaxStreams>;

struct Channel {
  Job job;
  CMat h;  // h[column][antenna], Q4.11
};

struct RMat {
  std::array<int32_t, kMaxStreams> diag{};  // Q6.11
  std::array<Cplx, kOffDiag> off{};         // index off_index(row, column)
};

// Extra fraction bits of every scaled R entry, laid out as RMat
struct CplxFrac {
  uint8_t i = 0;
  uint8_t q = 0;
};

struct RMatFrac {
  std::array<uint8_t, kMaxStreams> diag{};
  std::array<CplxFrac, kOffDiag> off{};
};

struct Gram {
  std::array<int32_t, kMaxStreams> diag{};  // Q15.16
  std::array<Cplx, kOffDiag> off{};
};

using Perm = std::array<uint8_t, kMaxStreams>;  // perm[i] = original stream of detection column i

struct QrRes {
  Job job;
  Perm perm{};
  RMat r;     // R of [H; sigma I] in detection order
  Gram gram;  // H^H H in detection order
  CMat qh;    // qh[row][antenna], Q1.14
  uint32_t inv_sigma2 = 0;
};

struct Ctx {
  Job job;
  Perm perm{};
  RMat r;  // columns scaled to the integer constellation grid
  RMatFrac r_frac;  // fraction bits of the scaled R below those of r
  CMat qh;
  uint32_t inv_sigma2 = 0;
  uint16_t kappa = 0;
  uint8_t chan_k = 0;
  bool singular = false;
};

struct SlotDesc {
  bool extrinsic = false;
  bool prior = false;
  bool report = false;  // the job takes a report
  uint8_t tag = 0;
  uint8_t set = 0;
  uint8_t streams = 0;
  uint8_t antennas = 0;
  std::array<uint8_t, kMaxStreams> mod_det{};  // modulation per detection column
  Perm perm{};
  uint8_t k_policy = 0;
  uint8_t k_fixed = 0;
  uint8_t chan_k = 0;
  uint8_t k_gamma_low = 0;
  uint8_t k_gamma_mid = 0;
  uint8_t k_gamma_high = 0;
  bool sic_en = false;
  uint32_t ltv = 0;
  uint32_t htv = 0;
  uint32_t sigma2 = 0;
  uint32_t inv_sigma2 = 0;
  uint8_t llr_scale = 0;
  uint8_t llr_clip = 0;
};

struct Bcast {
  bool valid = false;
  uint8_t slot = 0;
  uint8_t kind = kBcDesc;
  uint8_t index = 0;
  bool last = false;
  std::array<uint32_t, words_for(kBcastWidth)> payload{};  // little-endian words
};

struct Done {
  bool valid = false;
  Eoj eoj;
};

struct Dispatch {
  uint8_t slot = 0;
  uint8_t tag = 0;
  uint8_t ctx = 0;
};

struct Vec {
  std::array<int8_t, kMaxBits> la{};  // a priori LLRs in output order
  bool prior = false;
  std::array<Cplx, kMaxAntennas> y{};  // Q4.11
  uint8_t tag = 0;
  bool job_end = false;
};

struct Record {
  bool live = false;
  std::array<uint8_t, kMaxLevels> path{};  // symbol index per engine position
  uint32_t ped = 0;
  uint8_t pass_live = 0;  // bit m: member m's candidate present
  std::array<uint32_t, kMaxStreams> pass_ped{};
  std::array<int32_t, kMaxLevels> res{};  // Q8.11 per engine position
};

struct Bundle {
  bool prior = false;
  uint8_t slot = 0;
  uint8_t tag = 0;
  uint8_t first_index = 0;
  uint8_t members = 1;
  uint8_t levels = 0;
  bool job_end = false;
};

// Converted priors of one real level: bit t of neg and weight[t] for label bit t
struct PriorLevel {
  uint8_t neg = 0;
  std::array<uint32_t, kMaxLevelBits> weight{};  // PED units
};

// Converted priors of a bundle per engine position (hx_prior_t)
struct Prior {
  std::array<PriorLevel, kMaxLevels> level{};
};

// Raw a priori LLRs of a bundle, member m's position k at m * B + k
using BundleLa = std::array<int8_t, kMaxBits>;

struct LlrVec {
  uint8_t tag = 0;
  uint8_t index = 0;
  bool job_end = false;
  uint8_t bytes = 0;
  std::array<int8_t, kMaxBits> llr{};  // llr[0] is stream 0, bit 0
};

// Hard decisions of a finished bundle, LLR generator to quality unit
struct HardDec {
  uint8_t slot = 0;
  uint8_t tag = 0;
  uint8_t first_index = 0;
  uint8_t members = 0;
  uint8_t levels = 0;
  bool job_end = false;
  bool report = false;
  std::array<uint8_t, kMaxLevels> path{};  // member m's decision at positions m * levels upward
};

// Quality report of one job, codes per original stream
struct Report {
  uint8_t tag = 0;
  std::array<uint8_t, kMaxStreams> evm{};
  std::array<uint8_t, kMaxStreams> snr{};
};

struct Stat {
  bool valid = false;
  uint16_t nodes = 0;
  uint8_t decisions = 0;
  uint16_t k_sum = 0;
};

struct Err {
  uint8_t status = 0;
  uint8_t tag = 0;
  uint8_t set = 0;
  uint16_t group = 0;
};

inline bool operator==(const Cplx& a, const Cplx& b) { return a.i == b.i && a.q == b.q; }
inline bool operator!=(const Cplx& a, const Cplx& b) { return !(a == b); }

// Register block to configuration sets
struct CfgReq {
  bool stg_write = false;
  bool commit = false;
  uint8_t word = 0;
  uint32_t wdata = 0;
  bool rd_set = false;
  uint8_t rd_index = 0;
  uint8_t rd_word = 0;
};

// Configuration sets to register block
struct CfgRsp {
  uint32_t rdata = 0;
  bool refused = false;
  uint8_t locked = 0;
};

// BIT FIELDS
// Words are little-endian 32-bit words, as Verilator holds a packed value
// (VlWide for more than 64 bits, m_storage order). Bit 0 is the LSB of word 0.
uint64_t get_bits(const uint32_t* words, int lsb, int width);  // width <= 64
void set_bits(uint32_t* words, int lsb, int width, uint64_t value);
int64_t sign_extend(uint64_t value, int width);
using Words = std::vector<uint32_t>;
uint64_t to_u64(const Words& words);  // for structs of 64 bits or fewer
Words from_u64(uint64_t value, int bits);

// PACK AND UNPACK, first declared member most significant
Words pack(const Cfg&);
Words pack(const Job&);
Words pack(const Eoj&);
Words pack(const Channel&);
Words pack(const RMat&);
Words pack(const Gram&);
Words pack(const QrRes&);
Words pack(const Ctx&);
Words pack(const SlotDesc&);
Words pack(const Bcast&);
Words pack(const Done&);
Words pack(const Dispatch&);
Words pack(const Vec&);
Words pack(const Record&);
Words pack(const Bundle&);
Words pack(const Prior&);
Words pack(const LlrVec&);
Words pack(const RMatFrac&);
Words pack(const HardDec&);
Words pack(const Report&);
Words pack(const Stat&);
Words pack(const Err&);
Words pack(const CfgReq&);
Words pack(const CfgRsp&);

void unpack(const uint32_t* words, Cfg&);
void unpack(const uint32_t* words, Job&);
void unpack(const uint32_t* words, Eoj&);
void unpack(const uint32_t* words, Channel&);
void unpack(const uint32_t* words, RMat&);
void unpack(const uint32_t* words, Gram&);
void unpack(const uint32_t* words, QrRes&);
void unpack(const uint32_t* words, Ctx&);
void unpack(const uint32_t* words, SlotDesc&);
void unpack(const uint32_t* words, Bcast&);
void unpack(const uint32_t* words, Done&);
void unpack(const uint32_t* words, Dispatch&);
void unpack(const uint32_t* words, Vec&);
void unpack(const uint32_t* words, Record&);
void unpack(const uint32_t* words, Bundle&);
void unpack(const uint32_t* words, Prior&);
void unpack(const uint32_t* words, LlrVec&);
void unpack(const uint32_t* words, RMatFrac&);
void unpack(const uint32_t* words, HardDec&);
void unpack(const uint32_t* words, Report&);
void unpack(const uint32_t* words, Stat&);
void unpack(const uint32_t* words, Err&);
void unpack(const uint32_t* words, CfgReq&);
void unpack(const uint32_t* words, CfgRsp&);

// Equality of the packed form
#define HX_EQUALITY(T)                \
  bool operator==(const T&, const T&); \
  bool operator!=(const T&, const T&);
HX_EQUALITY(Cfg)
HX_EQUALITY(Job)
HX_EQUALITY(Eoj)
HX_EQUALITY(Channel)
HX_EQUALITY(RMat)
HX_EQUALITY(Gram)
HX_EQUALITY(QrRes)
HX_EQUALITY(Ctx)
HX_EQUALITY(SlotDesc)
HX_EQUALITY(Bcast)
HX_EQUALITY(Done)
HX_EQUALITY(Dispatch)
HX_EQUALITY(Vec)
HX_EQUALITY(Record)
HX_EQUALITY(Bundle)
HX_EQUALITY(Prior)
HX_EQUALITY(LlrVec)
HX_EQUALITY(RMatFrac)
HX_EQUALITY(HardDec)
HX_EQUALITY(Report)
HX_EQUALITY(Stat)
HX_EQUALITY(Err)
HX_EQUALITY(CfgReq)
HX_EQUALITY(CfgRsp)
#undef HX_EQUALITY

template <class T>
T unpack_as(const Words& words) {
  T value;
  unpack(words.data(), value);
  return value;
}

// Width from the field description, checked against kCfgBits and the rest
template <class T>
int packed_bits();

// CONFIGURATION REGISTERS
// Register words of a set, in the layout of STG_SHAPE to STG_LLR
std::array<uint32_t, 8> cfg_to_regs(const Cfg&);
Cfg cfg_from_regs(const std::array<uint32_t, 8>&);
bool cfg_shape_ok(const Cfg&);  // the set's own fields are in range

// UNIT FUNCTIONS
// Real matrix of the scaled complex R, r[l][j] = R(l, j) with real levels
// counted from the bottom of one member
struct RColumns {
  int levels = 0;
  std::array<std::array<int32_t, kMaxLevels>, kMaxLevels> r{};
};

struct TreeStats {
  uint64_t nodes = 0;      // child PEDs computed
  uint64_t decisions = 0;  // K decisions
  uint64_t k_sum = 0;      // sum of chosen K
  // saturation counts for the tests, not seen at any port
  uint64_t survivors = 0;          // survivors of every level
  uint64_t saturated = 0;          // survivors whose PED is 2^24 - 1
  uint64_t penalty_saturated = 0;  // of those, parent PED plus increment still below 2^24 - 1
  uint64_t saturated_ties = 0;     // levels whose last survivor and first child left out are
                                   // both at 2^24 - 1, so the tie rule chose the survivors
};

// Saturation counts of the LLR generator for the tests. A minimum is saturated
// when the first candidate of least z for that bit value has PED 2^24 - 1.
struct LlrStats {
  uint64_t members = 0;
  uint64_t members_saturated = 0;  // members with a saturated candidate in the list
  uint64_t positions = 0;          // positions whose list holds both bit values
  uint64_t one_saturated = 0;      // of those, exactly one minimum saturated
  uint64_t both_saturated = 0;     // both minima saturated
  // largest abs(LLR) over those, abs(LLR + L_A) for extrinsic output
  uint64_t both_saturated_largest = 0;
  void add(const LlrStats& other);
};

Job parse_header(const uint32_t* header_words, const std::array<Cfg, kNumSets>& sets,
                 uint8_t tag);
uint32_t clamp_sigma2(uint32_t code, bool* clamped);

QrRes qr(const Channel&);
Ctx cond(const QrRes&);
SlotDesc slot_desc(const Ctx&);
RColumns r_columns(const SlotDesc&, const RMat&);
std::vector<Bcast> broadcast(const Ctx&, uint8_t slot);
Record rotate(const Ctx&, const SlotDesc&, const std::vector<Vec>& members, uint8_t slot,
              uint8_t first_index, bool job_end, Bundle& bundle);

// A PRIORI LLRS
// Normalized reciprocal of f = inv_sigma2 * llr_scale: fn = floor(f 2^(15-e)),
// r = floor(2^31 / fn), with e the index of f's most significant one
struct PriorFactor {
  bool zero = true;  // f = 0
  int e = 0;
  uint32_t fn = 0;
  uint32_t r = 0;
};
PriorFactor prior_factor(uint32_t inv_sigma2, uint8_t llr_scale);
uint32_t prior_weight(const PriorFactor&, int magnitude);  // PED units, 0 <= magnitude <= 127
// Converted priors of a bundle per engine position, and its raw values
Prior prior_levels(const SlotDesc&, const std::vector<Vec>& members);
BundleLa bundle_la(const SlotDesc&, const std::vector<Vec>& members);
// Penalty of PAM index u on a level of b label bits
uint32_t prior_penalty(const PriorLevel&, int bits, int u);
// LLR count of a vector, and the first output position of each detection column
int llr_bytes(const SlotDesc&);
std::array<int, kMaxStreams> llr_offsets(const SlotDesc&);
// A search_k above zero is for model checks only. It replaces the K decision
// and SIC of every engine by that many survivors, up to kMaxSearchK, so that a
// small shape can keep every leaf. The block itself never goes past kMaxK.
constexpr int kMaxSearchK = 256;
std::vector<Record> tree(const SlotDesc&, const RColumns&, const Record& root, const Bundle&,
                         TreeStats* stats = nullptr, int search_k = 0);
// The same with the bundle's converted priors; a bundle with prior set takes
// the prior-mode search of every engine
std::vector<Record> tree(const SlotDesc&, const RColumns&, const Record& root, const Bundle&, const Prior&,
                         TreeStats* stats = nullptr, int search_k = 0);
std::vector<LlrVec> llr(const SlotDesc&, const std::vector<Record>&, const Bundle&);
// The same for a prior bundle, with its raw a priori LLRs (member m, position k at m * B + k)
std::vector<LlrVec> llr(const SlotDesc&, const std::vector<Record>&, const Bundle&, const BundleLa&,
                        LlrStats* stats = nullptr);

// Hard decision of every member, PAM index per original stream, I then Q
struct Decision {
  std::array<uint8_t, 2 * kMaxStreams> index{};
};
std::vector<Decision> hard_decisions(const SlotDesc&, const std::vector<Record>&, const Bundle&);

// The same decisions as handed to the quality unit, in detection order
HardDec hard_dec(const SlotDesc&, const std::vector<Record>&, const Bundle&);

// Bundle size for a slot: 1 above four streams, otherwise floor(16 / (2 n))
int bundle_members(int streams);

// QUALITY REPORTS
// Complex R at 16 fraction bits, rq = 32 t + 2 x - 15, [row][column] for row <= column
struct RqMat {
  std::array<std::array<int64_t, kMaxStreams>, kMaxStreams> re{};
  std::array<std::array<int64_t, kMaxStreams>, kMaxStreams> im{};
};

int64_t rq_entry(int32_t t, uint8_t x);
RqMat rq_matrix(const RMat& r, const RMatFrac& r_frac);

// LOG2 of an integer 1 <= x < 2^46, 10 fraction bits, and its table T
uint32_t qual_log2(uint64_t x);
uint32_t qual_log2_table(int f);

// Codes formed at slot load
struct QualSlot {
  std::array<uint8_t, kMaxStreams> snr{};      // SNR code per original stream
  std::array<int32_t, kMaxStreams> offset{};   // O_d per detection column
  std::array<int64_t, kMaxStreams> power{};    // P_d = rq(d, d)^2, 32 fraction bits
  std::array<int64_t, kMaxStreams> noise{};    // S_d, 32 fraction bits
};
QualSlot qual_slot(const SlotDesc&, const RqMat&);

// Error of one bundle member per detection row
struct MemberError {
  std::array<int64_t, kMaxStreams> big_re{};  // E, 16 fraction bits
  std::array<int64_t, kMaxStreams> big_im{};
  std::array<int32_t, kMaxStreams> e_re{};    // e, 12 fraction bits
  std::array<int32_t, kMaxStreams> e_im{};
  std::array<uint64_t, kMaxStreams> w{};      // e_re^2 + e_im^2, 24 fraction bits
};
MemberError member_error(const SlotDesc&, const RqMat&, const Record& root, const HardDec&, int member);

// Sums of a job over its members, per detection row
struct QualSums {
  std::array<uint64_t, kMaxStreams> sum{};
  int members = 0;
  void add(const MemberError&);
};
void qual_add_bundle(const SlotDesc&, const RqMat&, const Record& root, const HardDec&, QualSums&);

Report qual_report(const SlotDesc&, const QualSlot&, const QualSums&, uint8_t tag);

// OUTPUT BEATS
struct OutBeat {
  std::array<uint32_t, 4> tdata{};
  uint16_t tkeep = 0;
  uint16_t tuser = 0;
  bool tlast = false;
};

inline bool operator==(const OutBeat& a, const OutBeat& b) {
  return a.tdata == b.tdata && a.tkeep == b.tkeep && a.tuser == b.tuser && a.tlast == b.tlast;
}
inline bool operator!=(const OutBeat& a, const OutBeat& b) { return !(a == b); }

std::vector<OutBeat> vector_beats(const LlrVec&);
OutBeat status_beat(const Eoj&);
OutBeat report_beat(const Report&, uint8_t tag);
std::string describe(const OutBeat&);

// DETECTOR, transaction level
struct ApbResult {
  uint32_t prdata = 0;
  bool pslverr = false;
};

class Detector {
 public:
  Detector();
  void reset();

  // APB4, one completed access each
  ApbResult apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  ApbResult apb_read(uint32_t addr);

  // s_axis; in_ready() is low only where CTRL.IN_EN holds back a header,
  // since buffer backpressure is not modelled
  bool in_ready() const;
  void in_beat(const uint32_t words[8], bool last);

  // m_axis; expected beats in order. pop_out() marks the head beat accepted,
  // which applies a status beat's release, counters, error log and interrupt.
  // A job that takes a report leaves the jobs in flight at its report beat.
  bool out_pending() const { return !out_.empty(); }
  size_t out_count() const { return out_.size(); }
  const OutBeat& out_head() const { return out_.front().beat; }
  OutBeat pop_out();

  bool irq() const;

  // Marks a clock edge. Events between two calls are taken as one cycle in
  // the order input beat, APB access, output beat, which decides the case of
  // CNT_CLR meeting a counter increment. Without calls every event is taken
  // as a cycle of its own.
  void next_cycle() {
    cycle_marks_ = true;
    cleared_this_cycle_ = false;
  }

  // State for benches
  const std::array<Cfg, kNumSets>& sets() const { return sets_; }
  uint8_t set_lock() const;
  int jobs_in_flight() const { return jobs_in_flight_; }
  const TreeStats& tree_stats() const { return stats_; }
  const LlrStats& llr_stats() const { return llr_stats_; }
  // Contexts of accepted jobs in order, for unit benches downstream of QR
  const std::vector<Ctx>& contexts() const { return contexts_; }

 private:
  enum class InState { kHeader, kChannel, kNoise, kVectors, kPriors, kDrop };

  explicit Detector(int);

  void finish_job();
  void start_drop(uint8_t status);
  Report detect_job();

  // registers
  std::array<Cfg, kNumSets> sets_;
  Cfg staging_;
  bool in_en_ = true;
  uint8_t irq_status_ = 0;
  uint8_t irq_enable_ = 0;
  uint8_t refused_ = 0;
  uint32_t cnt_jobs_ = 0;
  uint32_t cnt_vectors_ = 0;
  uint32_t cnt_errors_ = 0;
  uint64_t cnt_nodes_ = 0;
  uint64_t cnt_ksum_ = 0;
  uint32_t cnt_kdec_ = 0;
  uint32_t nodes_hi_latch_ = 0;
  uint32_t ksum_hi_latch_ = 0;
  bool cleared_this_cycle_ = false;
  bool cycle_marks_ = false;
  std::deque<Err> errlog_;
  std::array<int, kNumSets> refs_{};
  int jobs_in_flight_ = 0;

  // input parser
  InState in_state_ = InState::kHeader;
  uint8_t next_tag_ = 0;
  Job job_;
  Channel chan_;
  int columns_seen_ = 0;
  std::vector<Vec> vectors_;
  uint8_t drop_status_ = kStOk;
  bool prior_cut_ = false;
  int prior_beat_ = 0;  // prior beats of the current vector seen

  // output
  struct Pending {
    OutBeat beat;
    bool is_status = false;
    bool is_report = false;
    Eoj eoj;
  };
  std::deque<Pending> out_;
  TreeStats stats_;
  LlrStats llr_stats_;
  std::vector<Ctx> contexts_;
};

}  // namespace hx
