#include <algorithm>
#include <cstdio>

#include "hx_model.h"

namespace hx {

namespace {

constexpr uint16_t kUserStatus = 1u << 14;
constexpr uint16_t kUserReport = 1u << 15;

uint16_t user_word(uint8_t tag, uint8_t index, bool status) {
  return uint16_t(tag | (index & 0x3F) << 8 | (status ? kUserStatus : 0));
}

}  // namespace

std::vector<OutBeat> vector_beats(const LlrVec& v) {
  std::vector<OutBeat> beats;
  int count = v.bytes;
  int total = (count + 15) / 16;
  for (int j = 0; j < total; ++j) {
    OutBeat beat;
    int used = std::min(16, count - 16 * j);
    for (int k = 0; k < used; ++k)
      beat.tdata[k / 4] |= uint32_t(uint8_t(v.llr[16 * j + k])) << (8 * (k % 4));
    beat.tkeep = used == 16 ? 0xFFFF : uint16_t((1u << used) - 1);
    beat.tuser = user_word(v.tag, v.index, false);
    beat.tlast = j == total - 1;
    beats.push_back(beat);
  }
  return beats;
}

OutBeat status_beat(const Eoj& e) {
  OutBeat beat;
  beat.tdata[0] = uint32_t(e.tag) | uint32_t(e.status & 0xF) << 8 | uint32_t(e.sigma2_clamped) << 12 |
                  uint32_t(e.prior_cut) << 13 | uint32_t(e.delivered & 0x7F) << 16 | uint32_t(e.declared & 0x7F) << 24;
  beat.tdata[1] = uint32_t(e.group) | uint32_t(e.set & 0x7) << 16;
  beat.tkeep = 0xFFFF;
  beat.tuser = user_word(e.tag, 0, true);
  beat.tlast = true;
  return beat;
}

OutBeat report_beat(const Report& r, uint8_t tag) {
  OutBeat beat;
  for (int k = 0; k < kMaxStreams; ++k) {
    beat.tdata[k / 4] |= uint32_t(r.snr[k]) << (8 * (k % 4));
    beat.tdata[2 + k / 4] |= uint32_t(r.evm[k]) << (8 * (k % 4));
  }
  beat.tkeep = 0xFFFF;
  beat.tuser = uint16_t(kUserReport | tag);
  beat.tlast = true;
  return beat;
}

std::string describe(const OutBeat& b) {
  char text[128];
  std::snprintf(text, sizeof text, "tdata %08x_%08x_%08x_%08x tkeep %04x tuser %04x tlast %d", b.tdata[3],
                b.tdata[2], b.tdata[1], b.tdata[0], b.tkeep, b.tuser, b.tlast);
  return text;
}

}  // namespace hx
