#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "hx_detector_regs.h"
#include "tb_tests.h"

namespace tb {

namespace {

// Replays a case file from dv/tests/cases; its format is described in doc/model.rst.
struct CaseLine {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  InBeat beat;
};

struct Packet {
  std::vector<InBeat> beats;
  uint64_t sequence = 0;
};

bool read_case(Bench& bench, const std::string& path, std::vector<CaseLine>& lines) {
  std::ifstream file(path);
  if (!file) {
    bench.fail("case file " + path + " cannot be read");
    return false;
  }
  std::string text;
  int number = 0;
  while (std::getline(file, text)) {
    ++number;
    if (text.empty() || text[0] == '#') continue;
    std::istringstream fields(text);
    std::string kind;
    fields >> kind;
    CaseLine line;
    if (kind == "W") {
      fields >> std::hex >> line.addr >> line.data;
      line.write = true;
    } else if (kind == "I") {
      int last = 0;
      std::string digits;
      fields >> last >> digits;
      if (digits.size() != 64) {
        bench.fail(path + ":" + std::to_string(number) + ": a beat needs 64 hex digits");
        return false;
      }
      line.beat.last = last != 0;
      for (int word = 0; word < 8; ++word) {
        line.beat.data[7 - word] =
            static_cast<uint32_t>(std::stoul(digits.substr(8 * word, 8), nullptr, 16));
      }
    } else {
      bench.fail(path + ":" + std::to_string(number) + ": unknown line kind " + kind);
      return false;
    }
    if (fields.fail()) {
      bench.fail(path + ":" + std::to_string(number) + ": malformed line");
      return false;
    }
    lines.push_back(line);
  }
  return true;
}

// The packet is described under the set as it stands now, which the case file has committed.
uint64_t send_packet(Bench& bench, const std::vector<InBeat>& beats, uint64_t& sequence) {
  JobSpec spec;
  spec.beats = beats;
  spec.options.set = static_cast<uint8_t>(beats[0].data[0] & 0x7u);
  spec.cfg = bench.shadow(spec.options.set);
  spec.llr_count = llr_count(spec.cfg);
  spec.sent_vectors = static_cast<int>(beats.size()) - spec.cfg.streams - 2;
  spec.options.vectors = spec.sent_vectors;
  spec.options.group = static_cast<uint16_t>(beats[0].data[0] >> 16);
  bench.send(spec);
  return sequence++;
}

const VectorTiming* timing_of(Bench& bench, uint64_t job, int index) {
  for (const VectorTiming& timing : bench.vector_timing()) {
    if (timing.job == job && timing.index == index) return &timing;
  }
  bench.fail("job " + std::to_string(job) + " vector " + std::to_string(index) + " never left");
  return nullptr;
}

int vectors_out(const Bench& bench, uint64_t job) {
  int count = 0;
  for (const VectorTiming& timing : bench.vector_timing()) count += timing.job == job;
  return count;
}

int8_t llr_of(const hx::OutBeat& beat, int position) {
  return static_cast<int8_t>((beat.tdata[position / 4] >> (8 * (position % 4))) & 0xFFu);
}

bool measure(Bench& bench, const char* name, double value, double limit) {
  const bool ok = value <= limit;
  std::printf("MEASURE %s %.3f cycles (target <= %.3f) %s\n", name, value, limit,
              ok ? "PASS" : "FAIL");
  if (!ok) bench.fail(std::string(name) + " is above its target");
  return ok;
}

// CASE CHECKS

// LLR signs in the order I sign, I amplitude, Q sign, Q amplitude, as the generator states them
void check_bias(Bench& bench) {
  const int signs[2][4] = {{-1, 1, -1, -1}, {1, 1, 1, 1}};
  int vector = 0;
  for (const hx::OutBeat& beat : bench.out_log()) {
    if (beat.tuser & (1u << 14)) continue;
    if (vector < 2) {
      for (int position = 0; position < 4; ++position) {
        const int llr = llr_of(beat, position);
        if (llr * signs[vector][position] <= 0) {
          bench.fail("bias case vector " + std::to_string(vector) + " LLR " +
                     std::to_string(position) + " is " + std::to_string(llr) +
                     ", the wrong sign for the level the point lies at");
        }
      }
    }
    ++vector;
  }
  if (vector != 2) bench.fail("bias case: " + std::to_string(vector) + " vector beats, not 2");
}

void check_pass_through(Bench& bench) {
  if (vectors_out(bench, 0) != 1 || vectors_out(bench, 1) != 1) {
    bench.fail("pass-through case: each job must send exactly one vector packet");
    return;
  }
  const VectorTiming* full = timing_of(bench, 0, 0);
  const VectorTiming* six = timing_of(bench, 1, 0);
  if (full && six && six->out_first <= full->out_last) {
    bench.fail("pass-through case: the six-stream packet left before the 8x8 packet ended");
  }
}

// kappa is not seen at the ports, so the model's context of the job is checked, and the LLRs
// that matched the model bit for bit show that the block used the same K
void check_zero_column(Bench& bench) {
  const auto& contexts = bench.model().contexts();
  if (contexts.empty()) {
    bench.fail("zero-column case: the model formed no context");
    return;
  }
  const hx::Ctx& context = contexts.back();
  const hx::Cfg& cfg = bench.shadow(context.job.set);
  if (!context.singular || context.kappa != 0xFFFFu || context.chan_k != cfg.k_high) {
    char text[160];
    std::snprintf(text, sizeof(text),
                  "zero-column case: model context kappa %04x singular %d channel K %u, K_high %u",
                  context.kappa, context.singular, context.chan_k, cfg.k_high);
    bench.fail(text);
  }
}

// Distance from the first LLR beat of the last 1x2 vector to the first LLR beat of the 8x8 job
bool handover_of(Bench& bench, uint64_t narrow_job, uint64_t wide_job, double& handover) {
  const int narrow_vectors = vectors_out(bench, narrow_job);
  const VectorTiming* last_narrow = timing_of(bench, narrow_job, narrow_vectors - 1);
  const VectorTiming* first_wide = timing_of(bench, wide_job, 0);
  if (!last_narrow || !first_wide) return false;
  handover = static_cast<double>(first_wide->out_first) -
             static_cast<double>(last_narrow->out_first);
  return true;
}

// Handover of the same packets sent again with the output held until the 8x8 context is
// resident, so that only the tree, the LLR generator and the output formatter remain in it
bool resident_handover(Bench& bench, const std::vector<Packet>& packets, uint64_t& sequence,
                       double& resident) {
  const uint64_t hold_limit = 20000;
  const uint64_t settle = 400;
  bench.out_stall_burst = hold_limit;
  std::vector<uint64_t> resent;
  for (const Packet& packet : packets) resent.push_back(send_packet(bench, packet.beats, sequence));
  const uint64_t hold_start = bench.cycle();
  while (!bench.source_idle() && bench.errors() == 0) {
    if (bench.cycle() - hold_start > hold_limit - settle) {
      bench.fail("backlog reference: the input did not finish while the output was held");
      return false;
    }
    bench.run(1);
  }
  bench.run(settle);
  bench.out_stall_burst = 0;
  bench.drain();
  if (bench.errors()) return false;
  return handover_of(bench, resent[resent.size() - 2], resent.back(), resident);
}

// Bubble that the 8x8 preprocessing leaves at the output behind the backlog, defined in
// doc/verification.rst
void check_backlog(Bench& bench, const std::vector<Packet>& packets, uint64_t& sequence) {
  double handover = 0.0;
  if (!handover_of(bench, packets[packets.size() - 2].sequence, packets.back().sequence,
                   handover)) {
    return;
  }

  double resident = 0.0;
  if (!resident_handover(bench, packets, sequence, resident)) return;
  std::printf("backlog: handover %.0f cycles, %.0f with the 8x8 context resident\n", handover,
              resident);
  measure(bench, "tree_idle_after_backlog", handover - resident, 16.0);
}

// The same bubble when the 1x2 jobs have filled the raw vector buffer before the 8x8 header
void check_full_backlog(Bench& bench, const std::vector<Packet>& packets, uint64_t& sequence) {
  const int raw_buffer_vectors = 512;

  // The source offers a beat in every cycle, so every cycle from the first header beat to the
  // 8x8 header beat that took no beat had s_axis_tready low.
  const auto& jobs = bench.job_timing();
  const uint64_t wide = packets.back().sequence;
  const uint64_t last_narrow = packets[packets.size() - 2].sequence;
  if (jobs.size() <= wide) {
    bench.fail("full backlog: the 8x8 header was never accepted");
    return;
  }
  uint64_t beats_before = 1;
  for (size_t index = 0; index + 1 < packets.size(); ++index) {
    beats_before += packets[index].beats.size();
  }
  const uint64_t span = jobs[wide].header_cycle - jobs[packets.front().sequence].header_cycle + 1;

  // A bank conflict holds a vector beat for one cycle, so a vector beat held for two cycles or
  // more met a full raw vector buffer.
  uint64_t first_full_job = 0;
  int full_holds = 0;
  int last_full_holds = 0;
  const VectorTiming* previous = nullptr;
  for (const VectorTiming& timing : bench.vector_timing()) {
    if (timing.job >= wide) break;
    if (previous && previous->job == timing.job && timing.in_cycle >= previous->in_cycle + 3) {
      if (full_holds++ == 0) first_full_job = timing.job;
      last_full_holds += timing.job == last_narrow;
    }
    previous = &timing;
  }
  std::printf("full backlog: s_axis_tready low in %" PRIu64 " of %" PRIu64
              " cycles before the 8x8 header was taken\n",
              span - beats_before, span);
  if (full_holds > 0) {
    std::printf("full backlog: %d vector beats held by a full raw vector buffer from job %" PRIu64
                ", %d of them in the last 1x2 job\n",
                full_holds, first_full_job, last_full_holds);
  }
  if (last_full_holds == 0) {
    bench.fail("full backlog: no vector beat of the last 1x2 job was held by a full raw vector "
               "buffer, so the 8x8 header did not meet a full buffer");
    return;
  }

  double handover = 0.0;
  if (!handover_of(bench, last_narrow, wide, handover)) return;

  // the reference sends the 1x2 jobs that fit the raw vector buffer and the 8x8 job, because a
  // longer backlog cannot enter while the output is held
  std::vector<Packet> tail = {packets.back()};
  int vectors = 0;
  for (size_t index = packets.size() - 1; index-- > 0;) {
    const Packet& packet = packets[index];
    vectors += static_cast<int>(packet.beats.size()) -
               bench.shadow(static_cast<uint8_t>(packet.beats[0].data[0] & 0x7u)).streams - 2;
    if (vectors > raw_buffer_vectors) break;
    tail.insert(tail.begin(), packet);
  }

  double resident = 0.0;
  if (!resident_handover(bench, tail, sequence, resident)) return;
  std::printf("full backlog: handover %.0f cycles, %.0f with the 8x8 context resident behind %zu "
              "1x2 jobs\n",
              handover, resident, tail.size() - 1);
  measure(bench, "tree_idle_after_full_backlog", handover - resident, 16.0);
}

void run_case(Bench& bench, const std::string& name) {
  std::vector<CaseLine> lines;
  if (!read_case(bench, "dv/tests/cases/" + name + ".txt", lines)) return;

  // the backlog cases must run back to back to measure the handover
  const bool backlog = name.rfind("backlog_", 0) == 0;
  if (!backlog) {
    bench.in_gap = 0.2;
    bench.out_stall = 0.3;
  }

  std::vector<Packet> packets;
  std::vector<InBeat> beats;
  uint64_t sequence = 0;
  for (const CaseLine& line : lines) {
    if (line.write) {
      if (bench.apb_write(line.addr, line.data).pslverr) {
        bench.fail("case write to " + std::to_string(line.addr) + " was refused");
      }
      continue;
    }
    beats.push_back(line.beat);
    if (line.beat.last) {
      packets.push_back({beats, 0});
      packets.back().sequence = send_packet(bench, beats, sequence);
      beats.clear();
    }
  }
  if (!beats.empty()) bench.fail("case file ends inside a packet");
  bench.drain();
  if (bench.errors()) return;

  if (name == "bias_1x1_16qam") {
    check_bias(bench);
  } else if (name == "pass_through_8x8_6x8") {
    check_pass_through(bench);
  } else if (name == "kappa_zero_column") {
    check_zero_column(bench);
  } else if (name == "backlog_1x2_then_8x8") {
    check_backlog(bench, packets, sequence);
  } else if (name == "backlog_full_1x2_then_8x8") {
    check_full_backlog(bench, packets, sequence);
  } else {
    bench.fail("no check is defined for case " + name);
  }
  bench.cover().hit("case_" + name);
}

}  // namespace

void test_case_bias(Bench& bench, bool) { run_case(bench, "bias_1x1_16qam"); }
void test_case_pass_through(Bench& bench, bool) { run_case(bench, "pass_through_8x8_6x8"); }
void test_case_zero_column(Bench& bench, bool) { run_case(bench, "kappa_zero_column"); }
void test_case_backlog(Bench& bench, bool) { run_case(bench, "backlog_1x2_then_8x8"); }
void test_case_backlog_full(Bench& bench, bool) { run_case(bench, "backlog_full_1x2_then_8x8"); }

}  // namespace tb
