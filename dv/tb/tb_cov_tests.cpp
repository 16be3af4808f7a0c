#include <algorithm>
#include <cstdint>
#include <map>
#include <string>

#include "tb_tests.h"

namespace tb {

namespace {

// HELPERS

// I and Q each negated, with -32768 taken to 32767
uint32_t negate_word(uint32_t word) {
  auto negate = [](uint32_t half) {
    const int32_t value = static_cast<int16_t>(half & 0xFFFFu);
    return static_cast<uint32_t>(static_cast<uint16_t>(std::min<int32_t>(-value, 32767)));
  };
  return negate(word) | (negate(word >> 16) << 16);
}

// Columns from first_copy on are copies of column 0, every second one negated. The vectors
// stay those of the generated channel, so only the model comparison checks these jobs.
void send_collinear(Bench& bench, uint8_t set, int first_copy, int64_t sigma2_code) {
  JobOptions options;
  options.set = set;
  options.group = static_cast<uint16_t>(bench.rng().next());
  options.vectors = 3;
  options.channel = ChannelKind::kFullScale;
  options.sigma2_code = sigma2_code;
  JobSpec spec = bench.job(bench.shadow(set), options);
  const int streams = bench.shadow(set).streams;
  for (int column = first_copy; column < streams; ++column) {
    for (int antenna = 0; antenna < 8; ++antenna) {
      const uint32_t word = spec.beats[1].data[antenna];
      spec.beats[1 + column].data[antenna] = column % 2 ? negate_word(word) : word;
    }
  }
  bench.send(spec);
}

// TESTS

// full-scale channels whose columns repeat column 0 with either sign, at the smallest,
// a mid-range and the largest noise code
void test_cov_collinear(Bench& bench, bool) {
  bench.out_stall = 0.2;
  setup(bench, 0, make_cfg(2, 2, hx::kQpsk, 4));
  setup(bench, 1, make_cfg(4, 8, hx::k16Qam, 8));
  setup(bench, 2, make_cfg(8, 8, hx::k64Qam, 10));
  for (int64_t code : {16, 17, 4096, 0xFFFFFF}) {
    send_collinear(bench, 0, 1, code);
    send_collinear(bench, 1, 1, code);
    send_collinear(bench, 1, 2, code);
    send_collinear(bench, 2, 1, code);
    send_collinear(bench, 2, 4, code);
  }
  bench.drain();
}

}  // namespace

const std::map<std::string, TestFunction>& coverage_tests() {
  static const std::map<std::string, TestFunction> table = {
      {"cov_collinear", test_cov_collinear},
  };
  return table;
}

}  // namespace tb
