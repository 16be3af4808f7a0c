#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "hx_model.h"
#include "tb_rng.h"

namespace tb {

using InWords = std::array<uint32_t, 8>;

struct InBeat {
  InWords data{};
  bool last = false;
  int gap_before = 0;  // cycles the source waits before offering this beat
};

// How a job departs from a well-formed packet
enum class Fault {
  kNone,
  kReservedBit,   // a reserved header bit set
  kCountZero,     // declared count 0
  kCountHigh,     // declared count above 64
  kShortHeader,   // TLAST on the header
  kShortChannel,  // TLAST on a channel beat
  kShortNoise,    // TLAST on the noise beat
  kTruncated,     // TLAST before the declared count
  kOverlong,      // beats after the declared count
  kPriorCut,      // TLAST on the vector beat or a prior beat of vector cut_vector
};

// A priori LLRs of a prior job; bytes at and beyond the LLR count are random in every kind
enum class PriorKind {
  kRandom,      // every code, -128 and 0 among them
  kStrong,      // magnitudes near and at 127, either sign, and the code -128
  kContrary,    // the sign opposite to the bit sent
  kConsistent,  // consistent Gaussian priors of the bits sent
  kZero,        // no prior on any bit
};

enum class ChannelKind { kRayleigh, kDiagonal, kZeroColumn, kFullScale };

struct JobOptions {
  uint8_t set = 0;
  uint16_t group = 0;
  int vectors = 4;  // declared count
  Fault fault = Fault::kNone;
  int extra = 0;      // vectors sent beyond or short of the declared count
  ChannelKind channel = ChannelKind::kRayleigh;
  double snr_db = 20.0;
  bool noise_free = false;
  bool clip_vectors = false;       // full-scale y, clipped at the input format
  int64_t sigma2_code = -1;        // forced noise code, or -1 for the channel's own
  PriorKind prior = PriorKind::kRandom;  // used where the set has the prior option
  int cut_vector = 0;  // kPriorCut: the vector whose beats TLAST cuts
  int cut_beat = 0;    // kPriorCut: 0 on the vector beat, j + 1 on prior beat j
};

// One generated packet and what the testbench itself knows about it
struct JobSpec {
  JobOptions options;
  hx::Cfg cfg;                       // set contents the packet was built for
  std::vector<InBeat> beats;
  int sent_vectors = 0;              // vector beats in the packet
  std::vector<std::vector<int>> pam;  // per vector, per stream: I index then Q index
  int llr_count = 0;                 // LLRs per vector under cfg
  int zero_column = -1;              // original stream of the zero column, if the channel has one
  std::vector<size_t> vector_beat;   // position of each vector beat in beats
  std::vector<std::vector<int8_t>> la;  // per vector, the a priori codes of its LLR positions
};

// Gray label of a PAM index, most significant bit first
std::vector<int> pam_bits(int index, int mod);

int llr_count(const hx::Cfg& cfg);
int beats_per_vector(const hx::Cfg& cfg);
// Prior beats after each vector beat: one per 32 LLRs with the prior option, otherwise none
int prior_beats(const hx::Cfg& cfg);

// Register words of a set in the STG_SHAPE to STG_LLR layout
std::array<uint32_t, 8> cfg_words(const hx::Cfg& cfg);

JobSpec make_job(Rng& rng, const hx::Cfg& cfg, const JobOptions& options);

// The status code the specification gives the packet, from the set and the fault alone
uint8_t expected_status(const hx::Cfg& cfg, const JobOptions& options);
// The prior-cut flag of the status beat, from the same
bool expected_prior_cut(const hx::Cfg& cfg, const JobOptions& options);

// The a priori code of a byte as the block reads it
int8_t prior_value(int8_t code);

hx::Cfg random_cfg(Rng& rng, int streams, int antennas);
std::string cfg_name(const hx::Cfg& cfg);

}  // namespace tb
