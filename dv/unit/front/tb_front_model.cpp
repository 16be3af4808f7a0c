// DPI bridge from the front end testbench to the reference model's header
// check, noise clamp and configuration register layout.
#include <array>
#include <cstdint>

#include "hx_model.h"
#include "svdpi.h"

namespace {

uint32_t word_of(const svBitVecVal* bits, int index) { return uint32_t(bits[index]); }

}  // namespace

// header: 256 bits; set_words: 64 words, set s word w at index 8 s + w
extern "C" void model_header(const svBitVecVal* header, const svBitVecVal* set_words, int tag,
                             int* status, int* holds_ref, int* set, int* declared, int* group,
                             svBitVecVal* cfg_words) {
  std::array<hx::Cfg, hx::kNumSets> sets;
  for (int s = 0; s < hx::kNumSets; ++s) {
    std::array<uint32_t, 8> regs{};
    for (int w = 0; w < 8; ++w) regs[w] = word_of(set_words, 8 * s + w);
    sets[s] = hx::cfg_from_regs(regs);
  }
  uint32_t words[8];
  for (int i = 0; i < 8; ++i) words[i] = word_of(header, i);
  hx::Job job = hx::parse_header(words, sets, uint8_t(tag));
  *status = job.status;
  *holds_ref = job.holds_ref;
  *set = job.set;
  *declared = job.declared;
  *group = job.group;
  std::array<uint32_t, 8> regs = hx::cfg_to_regs(job.cfg);
  for (int w = 0; w < 8; ++w) cfg_words[w] = regs[w];
}

extern "C" int model_clamp(int code, int* clamped) {
  bool low = false;
  uint32_t value = hx::clamp_sigma2(uint32_t(code), &low);
  *clamped = low;
  return int(value);
}

extern "C" int model_shape_ok(const svBitVecVal* set_words) {
  std::array<uint32_t, 8> regs{};
  for (int w = 0; w < 8; ++w) regs[w] = word_of(set_words, w);
  return hx::cfg_shape_ok(hx::cfg_from_regs(regs));
}
