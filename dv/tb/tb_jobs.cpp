#include "tb_jobs.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <sstream>

namespace tb {

namespace {

using Complex = std::complex<double>;

constexpr double kSampleScale = 2048.0;  // Q4.11
constexpr double kSigma2Scale = 262144.0;  // U6.18

int pam_size(int mod) { return 2 << mod; }

// complex-symbol energy on the odd-integer grid
double symbol_energy(int mod) {
  const double points = pam_size(mod);
  return 2.0 * (points * points - 1.0) / 3.0;
}

uint32_t sample_code(double value) {
  const double scaled = std::nearbyint(value * kSampleScale);
  const double clipped = std::clamp(scaled, -32768.0, 32767.0);
  return static_cast<uint32_t>(static_cast<int32_t>(clipped)) & 0xFFFFu;
}

uint32_t cplx_word(Complex value) {
  return sample_code(value.real()) | (sample_code(value.imag()) << 16);
}

Complex gaussian(Rng& rng, double variance) {
  const double deviation = std::sqrt(variance / 2.0);
  return {rng.normal() * deviation, rng.normal() * deviation};
}

void fill_garbage(Rng& rng, InWords& words, int first_antenna) {
  for (int antenna = first_antenna; antenna < 8; ++antenna) {
    words[antenna] = static_cast<uint32_t>(rng.next());
  }
}

bool shape_ok(const hx::Cfg& cfg) {
  if (cfg.streams < 1 || cfg.streams > 8) return false;
  if (cfg.antennas < cfg.streams || cfg.antennas > 8) return false;
  for (int stream = 0; stream < cfg.streams; ++stream) {
    if (cfg.mod[stream] > 4) return false;
  }
  for (int k : {cfg.k_fixed, cfg.k_low, cfg.k_high, cfg.k_gamma_low, cfg.k_gamma_mid,
                cfg.k_gamma_high}) {
    if (k < 1 || k > 16) return false;
  }
  return true;
}

int declared_field(const JobOptions& options, Rng& rng) {
  switch (options.fault) {
    case Fault::kCountZero:
      return 0;
    case Fault::kCountHigh:
      return rng.range(65, 127);
    default:
      return options.vectors;
  }
}

// A priori code of one bit; bit is the label sent and mean the consistent prior's mean
int8_t prior_code(Rng& rng, PriorKind kind, int bit, double mean, double scale) {
  const int sign = bit == 0 ? 1 : -1;
  switch (kind) {
    case PriorKind::kRandom:
      return static_cast<int8_t>(rng.range(-128, 127));
    case PriorKind::kStrong: {
      const int choice = rng.range(0, 9);
      if (choice == 0) return -128;
      const int magnitude = choice < 5 ? 127 : rng.range(112, 126);
      return static_cast<int8_t>(rng.chance(0.5) ? magnitude : -magnitude);
    }
    case PriorKind::kContrary: {
      if (bit == 0 && rng.chance(0.1)) return -128;
      const int magnitude = rng.chance(0.2) ? 127 : rng.range(1, 126);
      return static_cast<int8_t>(-sign * magnitude);
    }
    case PriorKind::kConsistent: {
      const double value = scale * (mean * sign + std::sqrt(2.0 * mean) * rng.normal());
      return static_cast<int8_t>(std::clamp(std::nearbyint(value), -127.0, 127.0));
    }
    default:
      return 0;
  }
}

}  // namespace

std::vector<int> pam_bits(int index, int mod) {
  const int width = mod + 1;
  const int gray = index ^ (index >> 1);
  std::vector<int> bits;
  for (int bit = width - 1; bit >= 0; --bit) bits.push_back((gray >> bit) & 1);
  return bits;
}

int llr_count(const hx::Cfg& cfg) {
  int count = 0;
  for (int stream = 0; stream < cfg.streams && stream < 8; ++stream) {
    count += 2 * (cfg.mod[stream] + 1);
  }
  return count;
}

int beats_per_vector(const hx::Cfg& cfg) { return (llr_count(cfg) + 15) / 16; }

int prior_beats(const hx::Cfg& cfg) { return cfg.prior ? (llr_count(cfg) + 31) / 32 : 0; }

std::array<uint32_t, 8> cfg_words(const hx::Cfg& cfg) {
  std::array<uint32_t, 8> words{};
  words[0] = (cfg.enable ? 1u : 0u) | ((cfg.streams & 0xFu) << 4) | ((cfg.antennas & 0xFu) << 8) |
             ((cfg.k_policy & 0x3u) << 12) | ((cfg.sic_en ? 1u : 0u) << 16) |
             ((cfg.report ? 1u : 0u) << 17) | ((cfg.prior ? 1u : 0u) << 18) |
             ((cfg.extrinsic ? 1u : 0u) << 19);
  for (int stream = 0; stream < 8; ++stream) words[1] |= (cfg.mod[stream] & 0x7u) << (3 * stream);
  words[2] = (cfg.k_fixed & 0x1Fu) | ((cfg.k_low & 0x1Fu) << 8) | ((cfg.k_high & 0x1Fu) << 16);
  words[3] = (cfg.k_gamma_low & 0x1Fu) | ((cfg.k_gamma_mid & 0x1Fu) << 8) |
             ((cfg.k_gamma_high & 0x1Fu) << 16);
  words[4] = cfg.kappa_th;
  words[5] = cfg.ltv & 0xFFFFFFu;
  words[6] = cfg.htv & 0xFFFFFFu;
  words[7] = cfg.llr_scale | ((cfg.llr_clip & 0x7Fu) << 8);
  return words;
}

uint8_t expected_status(const hx::Cfg& cfg, const JobOptions& options) {
  if (!cfg.enable) return hx::kStDisabled;
  if (options.fault == Fault::kCountZero || options.fault == Fault::kCountHigh) return hx::kStCount;
  if (options.fault == Fault::kReservedBit) return hx::kStReserved;
  if (!shape_ok(cfg)) return hx::kStShape;
  switch (options.fault) {
    case Fault::kShortHeader:
    case Fault::kShortChannel:
    case Fault::kShortNoise:
      return hx::kStShort;
    case Fault::kTruncated:
      return hx::kStTruncated;
    case Fault::kOverlong:
      return hx::kStOverlong;
    case Fault::kPriorCut: {
      const bool complete = options.cut_beat >= prior_beats(cfg);
      const bool last = options.cut_vector + 1 >= options.vectors;
      return complete && last ? hx::kStOk : hx::kStTruncated;
    }
    default:
      return hx::kStOk;
  }
}

bool expected_prior_cut(const hx::Cfg& cfg, const JobOptions& options) {
  return options.fault == Fault::kPriorCut && cfg.prior &&
         options.cut_beat < prior_beats(cfg) && expected_status(cfg, options) == hx::kStTruncated;
}

int8_t prior_value(int8_t code) { return code == -128 ? int8_t{-127} : code; }

JobSpec make_job(Rng& rng, const hx::Cfg& cfg, const JobOptions& options) {
  JobSpec job;
  job.options = options;
  job.cfg = cfg;
  job.llr_count = llr_count(cfg);

  const int streams = std::clamp<int>(cfg.streams, 1, 8);
  const int antennas = std::clamp<int>(cfg.antennas, 1, 8);

  // HEADER
  InBeat header;
  header.data[0] = (options.set & 0x7u) | ((declared_field(options, rng) & 0x7Fu) << 8) |
                   (static_cast<uint32_t>(options.group) << 16);
  if (options.fault == Fault::kReservedBit) {
    const int choice = rng.range(0, 5 + 224);
    if (choice < 5) {
      header.data[0] |= 1u << (3 + choice);
    } else if (choice == 5) {
      header.data[0] |= 1u << 15;
    } else {
      const int bit = 32 + (choice - 6);
      header.data[bit / 32] |= 1u << (bit % 32);
    }
  }
  header.last = options.fault == Fault::kShortHeader;
  job.beats.push_back(header);
  if (header.last) return job;

  // CHANNEL
  std::vector<std::vector<Complex>> h(streams, std::vector<Complex>(antennas));
  const int zero_column = rng.range(0, streams - 1);
  if (options.channel == ChannelKind::kZeroColumn) job.zero_column = zero_column;
  for (int column = 0; column < streams; ++column) {
    for (int antenna = 0; antenna < antennas; ++antenna) {
      switch (options.channel) {
        case ChannelKind::kDiagonal:
          h[column][antenna] = gaussian(rng, 0.04) + (antenna == column ? 1.0 : 0.0);
          break;
        case ChannelKind::kFullScale:
          h[column][antenna] = {rng.chance(0.5) ? 16.0 : -16.0, rng.chance(0.5) ? 16.0 : -16.0};
          break;
        case ChannelKind::kZeroColumn:
          h[column][antenna] = column == zero_column ? Complex{} : gaussian(rng, 1.0);
          break;
        default:
          h[column][antenna] = gaussian(rng, 1.0);
          break;
      }
    }
  }

  const int short_at = options.fault == Fault::kShortChannel ? rng.range(0, streams - 1) : -1;
  for (int column = 0; column < streams; ++column) {
    InBeat beat;
    for (int antenna = 0; antenna < antennas; ++antenna) {
      beat.data[antenna] = cplx_word(h[column][antenna]);
    }
    fill_garbage(rng, beat.data, antennas);
    beat.last = column == short_at;
    job.beats.push_back(beat);
    if (beat.last) return job;
  }

  // NOISE
  const double sigma2 = streams / std::pow(10.0, options.snr_db / 10.0);
  InBeat noise;
  for (auto& word : noise.data) word = static_cast<uint32_t>(rng.next());
  const int64_t code = options.sigma2_code >= 0
                           ? options.sigma2_code
                           : std::min<int64_t>(0xFFFFFF, std::llround(sigma2 * kSigma2Scale));
  noise.data[0] = (noise.data[0] & 0xFF000000u) | static_cast<uint32_t>(code & 0xFFFFFF);
  noise.last = options.fault == Fault::kShortNoise;
  job.beats.push_back(noise);
  if (noise.last) return job;

  // VECTORS
  int sent = options.vectors;
  if (options.fault == Fault::kTruncated) sent = std::max(1, options.vectors - options.extra);
  if (options.fault == Fault::kOverlong) sent = options.vectors + std::max(1, options.extra);
  if (options.fault == Fault::kCountZero || options.fault == Fault::kCountHigh ||
      options.fault == Fault::kReservedBit) {
    sent = std::max(1, options.vectors);
  }

  // prior jobs: a consistent prior's mean for the job, TLAST cuts and extra beats
  const int priors = prior_beats(cfg);
  const bool consistent = priors > 0 && options.prior == PriorKind::kConsistent;
  const double prior_mean = consistent ? 0.5 + 7.5 * rng.uniform() : 0.0;
  const double prior_scale = cfg.llr_scale / 16.0;
  if (options.fault == Fault::kPriorCut) sent = std::clamp(options.cut_vector + 1, 1, 64);

  for (int vector = 0; vector < sent; ++vector) {
    std::vector<int> indexes;
    std::vector<Complex> symbols(streams);
    for (int stream = 0; stream < streams; ++stream) {
      const int mod = std::min<int>(cfg.mod[stream], 4);
      const int points = pam_size(mod);
      const int index_i = rng.range(0, points - 1);
      const int index_q = rng.range(0, points - 1);
      indexes.push_back(index_i);
      indexes.push_back(index_q);
      const double scale = 1.0 / std::sqrt(symbol_energy(mod));
      symbols[stream] = Complex(2 * index_i - (points - 1), 2 * index_q - (points - 1)) * scale;
    }
    job.pam.push_back(indexes);

    InBeat beat;
    for (int antenna = 0; antenna < antennas; ++antenna) {
      Complex value{};
      for (int stream = 0; stream < streams; ++stream) value += h[stream][antenna] * symbols[stream];
      if (!options.noise_free) value += gaussian(rng, sigma2);
      if (options.clip_vectors) value *= 64.0;
      beat.data[antenna] = cplx_word(value);
    }
    fill_garbage(rng, beat.data, antennas);
    beat.last = vector == sent - 1 && priors == 0;
    job.vector_beat.push_back(job.beats.size());
    job.beats.push_back(beat);
    if (priors == 0) continue;

    // PRIOR BEATS, byte k of beat j for LLR position 32 j + k
    std::vector<int> bits;
    for (int stream = 0; stream < streams; ++stream) {
      const int mod = std::min<int>(cfg.mod[stream], 4);
      for (int axis = 0; axis < 2; ++axis) {
        for (int bit : pam_bits(indexes[2 * stream + axis], mod)) bits.push_back(bit);
      }
    }
    std::vector<int8_t> codes;
    for (int bit : bits) {
      codes.push_back(prior_code(rng, options.prior, bit, prior_mean, prior_scale));
    }
    job.la.push_back(codes);
    for (int index = 0; index < priors; ++index) {
      InBeat prior;
      for (auto& word : prior.data) word = static_cast<uint32_t>(rng.next());
      for (int byte = 0; byte < 32; ++byte) {
        const size_t position = 32 * static_cast<size_t>(index) + byte;
        if (position >= codes.size()) break;
        uint32_t& word = prior.data[byte / 4];
        const int shift = 8 * (byte % 4);
        const auto code = static_cast<uint32_t>(static_cast<uint8_t>(codes[position]));
        word = (word & ~(0xFFu << shift)) | (code << shift);
      }
      prior.last = vector == sent - 1 && index == priors - 1;
      job.beats.push_back(prior);
    }
  }

  // TLAST on the chosen beat of the last vector sent; the beats after it are never sent
  if (options.fault == Fault::kPriorCut) {
    const int beat = std::clamp(options.cut_beat, 0, priors);
    const size_t cut = job.vector_beat.back() + static_cast<size_t>(beat);
    job.beats.resize(cut + 1);
    job.beats.back().last = true;
  }

  // the extra beats of an overlong prior job may end on any beat of its last extra vector
  if (options.fault == Fault::kOverlong && priors > 0) {
    const size_t declared_end = job.vector_beat[options.vectors - 1] + priors + 1;
    const int spare = static_cast<int>(job.beats.size() - declared_end - 1);
    const size_t keep = declared_end + 1 + static_cast<size_t>(rng.range(0, spare));
    job.beats.resize(keep);
    job.beats.back().last = true;
  }
  job.sent_vectors = sent;
  return job;
}

hx::Cfg random_cfg(Rng& rng, int streams, int antennas) {
  hx::Cfg cfg;
  cfg.enable = true;
  cfg.streams = static_cast<uint8_t>(streams);
  cfg.antennas = static_cast<uint8_t>(antennas);
  for (int stream = 0; stream < 8; ++stream) {
    cfg.mod[stream] = static_cast<uint8_t>(stream < streams ? rng.range(0, 4) : 0);
  }
  cfg.k_policy = hx::kKFixed;
  cfg.k_fixed = static_cast<uint8_t>(rng.range(1, 16));
  return cfg;
}

std::string cfg_name(const hx::Cfg& cfg) {
  static const char* const kModNames[] = {"qpsk", "16", "64", "256", "1024", "?", "?", "?"};
  std::ostringstream text;
  text << int(cfg.streams) << "x" << int(cfg.antennas) << " mod";
  for (int stream = 0; stream < cfg.streams && stream < 8; ++stream) {
    text << (stream ? "," : " ") << kModNames[cfg.mod[stream] & 7];
  }
  text << " kpol " << int(cfg.k_policy) << " k " << int(cfg.k_fixed) << " sic " << cfg.sic_en
       << " report " << cfg.report << " prior " << cfg.prior << " extrinsic " << cfg.extrinsic;
  return text.str();
}

}  // namespace tb
