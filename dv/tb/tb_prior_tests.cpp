#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "hx_detector_regs.h"
#include "tb_tests.h"

namespace tb {

namespace {

// HELPERS

constexpr uint16_t kUserStatus = 1u << 14;
constexpr uint16_t kUserReport = 1u << 15;

const PriorKind kAllKinds[] = {PriorKind::kRandom, PriorKind::kStrong, PriorKind::kContrary,
                               PriorKind::kConsistent, PriorKind::kZero};

hx::Cfg prior_cfg(int streams, int antennas, int mod, int k, bool extrinsic) {
  hx::Cfg cfg = make_cfg(streams, antennas, mod, k);
  cfg.prior = true;
  cfg.extrinsic = extrinsic;
  return cfg;
}

JobOptions prior_job(Bench& bench, int vectors, PriorKind kind, double snr_db) {
  JobOptions options;
  options.vectors = vectors;
  options.snr_db = snr_db;
  options.prior = kind;
  options.group = static_cast<uint16_t>(bench.rng().next());
  return options;
}

PriorKind any_kind(Bench& bench) { return kAllKinds[bench.rng().range(0, 4)]; }

// Puts the a priori codes of one vector into its prior beats, byte k of beat j for LLR position
// 32 j + k
void write_priors(JobSpec& spec, size_t vector, const std::vector<int8_t>& codes) {
  const int priors = prior_beats(spec.cfg);
  for (int beat = 0; beat < priors; ++beat) {
    const size_t at = spec.vector_beat[vector] + 1 + static_cast<size_t>(beat);
    if (at >= spec.beats.size()) break;
    for (int byte = 0; byte < 32; ++byte) {
      const size_t position = 32 * static_cast<size_t>(beat) + byte;
      if (position >= codes.size()) break;
      uint32_t& word = spec.beats[at].data[byte / 4];
      const int shift = 8 * (byte % 4);
      const auto code = static_cast<uint32_t>(static_cast<uint8_t>(codes[position]));
      word = (word & ~(0xFFu << shift)) | (code << shift);
    }
  }
  spec.la[vector] = codes;
}

// Replaces every zero a priori code of a job by a random non-zero one
void nonzero_priors(Bench& bench, JobSpec& spec) {
  for (size_t vector = 0; vector < spec.la.size(); ++vector) {
    std::vector<int8_t> codes = spec.la[vector];
    for (int8_t& code : codes) {
      while (code == 0) code = static_cast<int8_t>(bench.rng().range(-128, 127));
    }
    write_priors(spec, vector, codes);
  }
}

// Commits a set once every header sent so far has been taken, so that no job waiting in the
// source meets a version of its set other than the one it was built for
void program(Bench& bench, uint8_t set, const hx::Cfg& cfg) {
  while (!bench.source_idle() && bench.errors() == 0) bench.run(1);
  setup(bench, set, cfg);
}

// Runs a packet through a model of its own, holding only the packet's set, and compares the
// status beat with the reading of the specification that the bench checks the block against
void check_model_status(Bench& bench, const JobSpec& spec) {
  hx::Detector model;
  const auto words = cfg_words(spec.cfg);
  for (int word = 0; word < 8; ++word) model.apb_write(HX_STG_SHAPE + 4u * word, words[word]);
  model.apb_write(HX_COMMIT, spec.options.set);
  for (const InBeat& beat : spec.beats) model.in_beat(beat.data.data(), beat.last);

  int vectors = 0;
  while (model.out_pending() && !(model.out_head().tuser & kUserStatus)) {
    vectors += model.pop_out().tlast;
  }
  if (!model.out_pending()) {
    bench.fail("model: no status beat for a prior job packet");
    return;
  }
  const hx::OutBeat status = model.pop_out();
  const uint32_t code = (status.tdata[0] >> 8) & 0xFu;
  const bool cut = (status.tdata[0] & HX_STB_PRIOR_CUT) != 0;
  const uint32_t delivered = (status.tdata[0] >> 16) & 0x7Fu;
  const uint8_t expected = expected_status(spec.cfg, spec.options);
  const bool expected_cut = expected_prior_cut(spec.cfg, spec.options);
  int expected_delivered = spec.options.vectors;
  if (hx::rejected(expected)) expected_delivered = 0;
  if (expected == hx::kStTruncated) expected_delivered = spec.sent_vectors;
  if (code != expected || cut != expected_cut ||
      static_cast<int>(delivered) != expected_delivered || vectors != expected_delivered) {
    char text[320];
    std::snprintf(text, sizeof(text),
                  "model: status %u, prior cut %d, %u delivered, %d vector packets for a job (%s) "
                  "that the specification gives status %u, prior cut %d, %d delivered",
                  code, cut, delivered, vectors, cfg_name(spec.cfg).c_str(), expected, expected_cut,
                  expected_delivered);
    bench.fail(text);
  }
}

void send_on(Bench& bench, uint8_t set, JobOptions options) {
  options.set = set;
  JobSpec spec = bench.job(bench.shadow(set), options);
  if (spec.cfg.prior) check_model_status(bench, spec);
  bench.send(spec);
}

uint64_t cover_count(Bench& bench, const std::string& name) {
  const auto found = bench.cover().hits.find(name);
  return found == bench.cover().hits.end() ? 0 : found->second;
}

void require_cover(Bench& bench, const std::string& name, const std::string& what) {
  if (bench.errors() == 0 && cover_count(bench, name) == 0) bench.fail("test error: " + what);
}

// The vector beats of every job at the output, in job order, from the output log
std::vector<std::vector<hx::OutBeat>> vector_beats_by_job(const std::vector<hx::OutBeat>& log) {
  std::vector<std::vector<hx::OutBeat>> jobs(1);
  for (const hx::OutBeat& beat : log) {
    if (beat.tuser & kUserReport) continue;
    if (beat.tuser & kUserStatus) {
      jobs.emplace_back();
    } else {
      jobs.back().push_back(beat);
    }
  }
  jobs.pop_back();
  return jobs;
}

// The same job on a set without the prior option: its prior beats dropped and the header
// naming the other set
JobSpec without_priors(const JobSpec& spec, uint8_t set, const hx::Cfg& cfg) {
  JobSpec plain = spec;
  plain.cfg = cfg;
  plain.options.set = set;
  plain.beats.clear();
  plain.vector_beat.clear();
  plain.la.clear();
  const size_t first_vector = spec.vector_beat.front();
  for (size_t beat = 0; beat < first_vector; ++beat) plain.beats.push_back(spec.beats[beat]);
  for (size_t at : spec.vector_beat) {
    plain.vector_beat.push_back(plain.beats.size());
    plain.beats.push_back(spec.beats[at]);
    plain.beats.back().last = false;
  }
  plain.beats.back().last = true;
  plain.beats[0].data[0] = (plain.beats[0].data[0] & ~0x7u) | set;
  return plain;
}

// Output of a lone packet as the model gives it, vector beats only
std::vector<hx::OutBeat> model_vector_beats(const JobSpec& spec) {
  hx::Detector model;
  const auto words = cfg_words(spec.cfg);
  for (int word = 0; word < 8; ++word) model.apb_write(HX_STG_SHAPE + 4u * word, words[word]);
  model.apb_write(HX_COMMIT, spec.options.set);
  for (const InBeat& beat : spec.beats) model.in_beat(beat.data.data(), beat.last);
  std::vector<hx::OutBeat> beats;
  while (model.out_pending()) {
    const hx::OutBeat beat = model.pop_out();
    if (!(beat.tuser & (kUserStatus | kUserReport))) beats.push_back(beat);
  }
  return beats;
}

// Two packets' vector beats, equal but for the tag; returns the first differing beat or -1
int first_difference(const std::vector<hx::OutBeat>& a, const std::vector<hx::OutBeat>& b) {
  if (a.size() != b.size()) return static_cast<int>(std::min(a.size(), b.size()));
  for (size_t index = 0; index < a.size(); ++index) {
    const bool same = a[index].tdata == b[index].tdata && a[index].tkeep == b[index].tkeep &&
                      a[index].tlast == b[index].tlast &&
                      (a[index].tuser & 0xFF00u) == (b[index].tuser & 0xFF00u);
    if (!same) return static_cast<int>(index);
  }
  return -1;
}

// Sign check of the model for every job of every declared vector: without the extrinsic option
// each LLR agrees in sign with the hard decision
struct SignTally {
  DecisionCount total;
  void add(const JobSpec& spec) {
    if (expected_status(spec.cfg, spec.options) != hx::kStOk) return;
    const DecisionCount count = model_decisions(spec);
    total.vectors += count.vectors;
    total.sign_mismatches += count.sign_mismatches;
    total.extrinsic_differ += count.extrinsic_differ;
  }
  void report(Bench& bench, const char* test) const {
    std::printf("%s: %d vectors rebuilt, %d LLR signs disagree with the hard decision, %d "
                "extrinsic LLRs differ from it in sign\n",
                test, total.vectors, total.sign_mismatches, total.extrinsic_differ);
    if (total.sign_mismatches) bench.fail("model LLR signs disagree with its hard decisions");
    if (total.extrinsic_differ) bench.cover().hit("extrinsic_sign_differs");
  }
};

}  // namespace

// SHAPES

// Every shape n x m with n <= m at every modulation, one job each, with priors on. The jobs run
// over K = 2, 10 and 16 and random, strong and contrary priors, so that every nine consecutive
// jobs take each pair, and the extrinsic option changes every nine jobs. Under +full every pair
// runs at every shape and modulation. The model's LLR signs must agree with its hard decisions
// in every job without the extrinsic option.
void test_prior_shapes(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.in_gap = 0.2;
  bench.out_stall = 0.3;
  const int ks[] = {2, 10, 16};
  const PriorKind kinds[] = {PriorKind::kRandom, PriorKind::kStrong, PriorKind::kContrary};
  SignTally signs;
  int index = 0;
  int set = 0;
  for (int streams = 1; streams <= 8; ++streams) {
    for (int antennas = streams; antennas <= 8; ++antennas) {
      for (int mod = hx::kQpsk; mod <= hx::k1024Qam; ++mod) {
        const int pairs = full ? 9 : 1;
        for (int pair = 0; pair < pairs; ++pair, ++index) {
          const int choice = full ? pair : index % 9;
          const hx::Cfg cfg =
              prior_cfg(streams, antennas, mod, ks[choice / 3], index / 9 % 2 == 1);
          program(bench, static_cast<uint8_t>(set), cfg);
          const int members = hx::bundle_members(streams);
          JobOptions options = prior_job(bench, rng.range(1, 2 * members + 1), kinds[choice % 3],
                                         rng.range(5, 30));
          options.set = static_cast<uint8_t>(set);
          JobSpec spec = bench.job(bench.shadow(static_cast<uint8_t>(set)), options);
          signs.add(spec);
          check_model_status(bench, spec);
          bench.send(spec);
          bench.cover().hit("prior_mod_" + std::to_string(mod));
          bench.cover().hit("prior_k_" + std::to_string(ks[choice / 3]));
          set = (set + 1) % 8;
        }
      }
    }
  }
  bench.drain();
  signs.report(bench, "prior_shapes");
}

// ALTERNATING OPTIONS

// Sets with and without priors, a posteriori and extrinsic, alternating between adjacent jobs
// under random backpressure and bursts: 8x8 1024-QAM and 1x2 QPSK in each mode, a 4x4 γ-K set
// with SIC, a 3x5 set and a 2x2 set whose extrinsic bit is set without the prior option. Then
// sets 0 and 1 get new versions with their modes exchanged.
void test_prior_alternate(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.in_gap = 0.1;
  bench.out_stall = 0.5;
  const hx::Cfg big = make_cfg(8, 8, hx::k1024Qam, 10);
  const hx::Cfg small = make_cfg(1, 2, hx::kQpsk, 2);
  setup(bench, 0, prior_cfg(8, 8, hx::k1024Qam, 10, false));
  setup(bench, 1, small);
  setup(bench, 2, prior_cfg(8, 8, hx::k1024Qam, 10, true));
  setup(bench, 3, prior_cfg(1, 2, hx::kQpsk, 2, false));
  hx::Cfg gamma = random_cfg(rng, 4, 4);
  gamma.k_policy = hx::kKGamma;
  gamma.sic_en = true;
  gamma.prior = true;
  gamma.extrinsic = true;
  setup(bench, 4, gamma);
  hx::Cfg odd = random_cfg(rng, 3, 5);
  odd.prior = true;
  setup(bench, 5, odd);
  hx::Cfg ignored = make_cfg(2, 2, hx::k16Qam, 6);
  ignored.extrinsic = true;
  setup(bench, 6, ignored);
  setup(bench, 7, prior_cfg(1, 2, hx::kQpsk, 2, true));

  // prior, plain, extrinsic, prior: 8x8 1024-QAM then 1x2 QPSK, and the others at random
  const uint8_t order[] = {0, 1, 2, 3, 0, 7, 2, 1};
  SignTally signs;
  const int rounds = full ? 96 : 40;
  for (int round = 0; round < rounds; ++round) {
    uint8_t set = order[round % 8];
    if (rng.chance(0.25)) set = static_cast<uint8_t>(rng.range(4, 6));
    JobOptions options = prior_job(bench, round % 3 == 0 ? 1 : rng.range(1, 8), any_kind(bench),
                                   rng.range(10, 30));
    options.set = set;
    JobSpec spec = bench.job(bench.shadow(set), options);
    signs.add(spec);
    if (spec.cfg.prior) check_model_status(bench, spec);
    bench.send(spec);
    if ((set == 0 || set == 2) && rng.chance(0.4)) {
      bench.stall_output_at(bench.last_sent_job(), rng.range(100, 400));
    }
  }
  bench.drain();
  if (bench.errors() == 0 && bench.held_between(0, 1) + bench.held_between(2, 3) +
                                     bench.held_between(2, 1) + bench.held_between(0, 7) ==
                                 0) {
    bench.fail("test error: no 8x8 1024-QAM beat was held with 1x2 QPSK vectors behind it");
  }

  // new versions with the modes exchanged
  hx::Cfg small_extrinsic = small;
  small_extrinsic.prior = true;
  small_extrinsic.extrinsic = true;
  setup(bench, 0, big);
  setup(bench, 1, small_extrinsic);
  for (int round = 0; round < rounds / 2; ++round) {
    send_on(bench, static_cast<uint8_t>(round % 2),
            prior_job(bench, rng.range(1, 4), any_kind(bench), 25.0));
    if (round % 8 == 7) bench.stall_output_at(bench.last_sent_job(), rng.range(100, 300));
  }
  bench.drain();
  signs.report(bench, "prior_alternate");
  require_cover(bench, "m_axis_held_in_burst", "no output burst held an offered beat");
  for (const char* point : {"prior_mode_plain_to_app", "prior_mode_app_to_plain",
                            "prior_mode_plain_to_ext", "prior_mode_ext_to_plain",
                            "prior_mode_app_to_ext", "prior_mode_ext_to_app"}) {
    require_cover(bench, point, std::string("no output mode change ") + point);
  }
}

// ALL PRIORS ZERO

// Every shape n x m with n <= m: a job with all priors zero on a prior set, the same job on the
// same set without the prior option, and the same job on a set with the prior and extrinsic
// options. All three must leave the same vector beats, and each is compared with the model
// as every job is. Bytes at and beyond the LLR count carry random bits. The model must agree
// before the packets are sent.
void test_prior_zero(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.in_gap = 0.2;
  bench.out_stall = 0.3;
  struct Triple {
    uint64_t prior = 0;
    uint64_t plain = 0;
    uint64_t extrinsic = 0;
    std::string name;
  };
  std::vector<Triple> triples;
  int index = 0;
  for (int streams = 1; streams <= 8; ++streams) {
    for (int antennas = streams; antennas <= 8; ++antennas, ++index) {
      hx::Cfg cfg = random_cfg(rng, streams, antennas);
      if (index % 2 == 0) {
        for (int stream = 0; stream < streams; ++stream) cfg.mod[stream] = index / 2 % 5;
      }
      if (index % 4 == 1) {
        cfg.k_policy = hx::kKGamma;
        cfg.sic_en = true;
      }
      const uint8_t base = static_cast<uint8_t>(3 * (index % 2));
      hx::Cfg with_prior = cfg;
      with_prior.prior = true;
      hx::Cfg with_extrinsic = with_prior;
      with_extrinsic.extrinsic = true;
      program(bench, base, with_prior);
      setup(bench, static_cast<uint8_t>(base + 1), cfg);
      setup(bench, static_cast<uint8_t>(base + 2), with_extrinsic);

      const int members = hx::bundle_members(streams);
      for (int job = 0; job < (full ? 3 : 1); ++job) {
        JobOptions options = prior_job(bench, rng.range(1, 3 * members), PriorKind::kZero,
                                       rng.range(0, 30));
        options.set = base;
        const JobSpec spec = bench.job(bench.shadow(base), options);
        const JobSpec plain =
            without_priors(spec, static_cast<uint8_t>(base + 1), bench.shadow(base + 1));
        JobSpec extrinsic = spec;
        extrinsic.cfg = with_extrinsic;
        extrinsic.options.set = static_cast<uint8_t>(base + 2);
        extrinsic.beats[0].data[0] = (extrinsic.beats[0].data[0] & ~0x7u) | (base + 2u);

        // the model first
        const auto model_prior = model_vector_beats(spec);
        const auto model_plain = model_vector_beats(plain);
        const auto model_extrinsic = model_vector_beats(extrinsic);
        const int differ = first_difference(model_prior, model_plain);
        if (differ >= 0) {
          bench.fail("model: zero priors change vector beat " + std::to_string(differ) + " at " +
                     cfg_name(cfg));
        }
        const int differ_extrinsic = first_difference(model_extrinsic, model_plain);
        if (differ_extrinsic >= 0) {
          bench.fail("model: zero priors with the extrinsic option change vector beat " +
                     std::to_string(differ_extrinsic) + " at " + cfg_name(cfg));
        }

        bench.send(spec);
        triples.push_back({bench.last_sent_job(), 0, 0, cfg_name(cfg)});
        bench.send(plain);
        triples.back().plain = bench.last_sent_job();
        bench.send(extrinsic);
        triples.back().extrinsic = bench.last_sent_job();
      }
    }
  }
  bench.drain();

  // the two runs side by side
  const auto jobs = vector_beats_by_job(bench.out_log());
  int compared = 0;
  for (const Triple& triple : triples) {
    if (triple.extrinsic >= jobs.size()) {
      bench.fail("test error: job " + std::to_string(triple.extrinsic) + " never left");
      break;
    }
    const int differ = first_difference(jobs[triple.prior], jobs[triple.plain]);
    if (differ >= 0) {
      bench.fail("zero priors change vector beat " + std::to_string(differ) + " of job " +
                 std::to_string(triple.prior) + " at " + triple.name);
    }
    const int differ_extrinsic = first_difference(jobs[triple.extrinsic], jobs[triple.plain]);
    if (differ_extrinsic >= 0) {
      bench.fail("zero priors with the extrinsic option change vector beat " +
                 std::to_string(differ_extrinsic) + " of job " + std::to_string(triple.extrinsic) +
                 " at " + triple.name);
    }
    ++compared;
  }
  std::printf("prior_zero: %d shapes, %d job triples compared\n", index, compared);
  if (bench.errors() == 0) bench.cover().hit("prior_zero_equal", static_cast<uint64_t>(compared));
}

// TLAST INSIDE THE PRIORS

// TLAST on the vector beat and on every prior beat of the first, a middle and the last declared
// vector, at shapes of one, two and three prior beats, each between complete jobs on another
// set. Then overlong jobs whose extra beats end on every beat of a vector, and truncated jobs
// that end on a last prior beat. The status code, the prior-cut flag and the delivered count
// come from the specification and must match the model's as well as the block's.
void test_prior_tlast(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.in_gap = 0.1;
  bench.out_stall = 0.3;
  struct Shape {
    hx::Cfg cfg;
    int vectors;
  };
  std::vector<Shape> shapes = {
      {prior_cfg(8, 8, hx::k1024Qam, 10, false), 5},  // three prior beats
      {prior_cfg(4, 4, hx::k1024Qam, 6, true), 7},    // two
      {prior_cfg(8, 8, hx::k16Qam, 4, false), 4},     // one, all 32 bytes used
      {prior_cfg(1, 2, hx::kQpsk, 2, true), 19},      // one, 4 bytes used, bundles of eight
      {prior_cfg(2, 4, hx::k256Qam, 8, false), 9},    // one, 32 bytes, bundles of four
  };
  hx::Cfg mixed = random_cfg(rng, 3, 3);
  mixed.prior = true;
  mixed.extrinsic = rng.chance(0.5);
  shapes.push_back({mixed, 6});
  setup(bench, 7, random_cfg(rng, 2, 2));

  int set = 0;
  for (const Shape& shape : shapes) {
    program(bench, static_cast<uint8_t>(set), shape.cfg);
    const int priors = prior_beats(shape.cfg);
    const int middle = rng.range(1, shape.vectors - 2);
    for (int vector : {0, middle, shape.vectors - 1}) {
      for (int beat = 0; beat <= priors; ++beat) {
        JobOptions options = prior_job(bench, shape.vectors, any_kind(bench), rng.range(10, 30));
        options.fault = Fault::kPriorCut;
        options.cut_vector = vector;
        options.cut_beat = beat;
        send_on(bench, static_cast<uint8_t>(set), options);
        if (full || rng.chance(0.5)) send_on(bench, 7, prior_job(bench, 2, PriorKind::kRandom, 20));
      }
    }
    for (int round = 0; round < (full ? 8 : 4); ++round) {
      JobOptions overlong = prior_job(bench, rng.range(1, shape.vectors), any_kind(bench), 20);
      overlong.fault = Fault::kOverlong;
      overlong.extra = rng.range(1, 3);
      send_on(bench, static_cast<uint8_t>(set), overlong);
      JobOptions truncated = prior_job(bench, shape.vectors, any_kind(bench), 20);
      truncated.fault = Fault::kTruncated;
      truncated.extra = rng.range(1, shape.vectors - 1);
      send_on(bench, static_cast<uint8_t>(set), truncated);
    }
    set = (set + 1) % 7;
  }
  bench.drain();
  require_cover(bench, "prior_cut", "no status beat with the prior-cut flag");
  require_cover(bench, "prior_truncated_whole", "no truncated prior job without the flag");
  require_cover(bench, "prior_overlong", "no overlong prior job");
  for (const char* point : {"prior_tlast_vector_beat", "prior_tlast_beat_0", "prior_tlast_beat_1",
                            "prior_tlast_beat_2"}) {
    require_cover(bench, point, std::string("no ") + point);
  }
}

// FULL RAW VECTOR BUFFER

// Prior jobs of 64 vectors at 8x8 1024-QAM and then at 1x2 QPSK, sent back to back while
// m_axis_tready is held low, until a vector or prior beat has waited 100 cycles for
// s_axis_tready. A bank conflict holds a beat for one cycle only, so the buffer is then full.
// The output is released and everything drains and is compared with the model.
void test_prior_full_buffer(Bench& bench, bool full) {
  bench.in_gap = 0.0;
  bench.out_stall = 0.0;
  struct Phase {
    hx::Cfg cfg;
    int jobs;
    const char* name;
  };
  const Phase phases[] = {
      {prior_cfg(8, 8, hx::k1024Qam, 10, false), 12, "8x8 1024-QAM"},
      {prior_cfg(1, 2, hx::kQpsk, 10, true), 16, "1x2 QPSK"},
  };
  const uint64_t full_hold = 100;
  for (const Phase& phase : phases) {
    program(bench, 0, phase.cfg);
    bench.clear_input_hold();
    bench.out_stall_burst = 1000000;
    for (int job = 0; job < phase.jobs + (full ? 4 : 0); ++job) {
      send_on(bench, 0, prior_job(bench, 64, any_kind(bench), 20));
    }
    const uint64_t start = bench.cycle();
    while (bench.longest_input_hold() < full_hold && !bench.source_idle() &&
           bench.errors() == 0 && bench.cycle() - start < 100000) {
      bench.run(1);
    }
    const uint64_t held = bench.longest_input_hold();
    const uint64_t stall = bench.cycle() - start;
    bench.out_stall_burst = 0;
    bench.drain();
    std::printf("prior_full_buffer: %s, m_axis_tready held low for %" PRIu64
                " cycles, a vector or prior beat waited %" PRIu64 " cycles\n",
                phase.name, stall, held);
    if (held >= full_hold) {
      bench.cover().hit("prior_full_buffer");
    } else if (bench.errors() == 0) {
      bench.fail(std::string("test error: the raw vector buffer never filled at ") + phase.name);
    }
  }
}

// RESET IN MID-TRAFFIC

// Resets at random points of traffic on prior sets of random shapes, options and kinds, some
// with a burst of backpressure, with a job header and an APB access in the first cycle after
// each; the sets are back at reset then, so that job is rejected as disabled. It fails unless a
// reset met a prior job in flight.
void test_prior_reset(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  const int rounds = full ? 12 : 6;
  for (int round = 0; round < rounds && bench.errors() == 0; ++round) {
    bench.in_gap = 0.1;
    bench.out_stall = 0.3;
    for (uint8_t set = 0; set < 4; ++set) {
      const int streams = rng.range(1, 8);
      hx::Cfg cfg = random_cfg(rng, streams, rng.range(streams, 8));
      cfg.prior = set != 3;
      cfg.extrinsic = rng.chance(0.5);
      cfg.report = rng.chance(0.3);
      program(bench, set, cfg);
    }
    for (int job = 0; job < 6; ++job) {
      JobOptions options = prior_job(bench, rng.range(1, 10), any_kind(bench), 20.0);
      if (rng.chance(0.2)) {
        options.fault = Fault::kPriorCut;
        options.cut_vector = rng.range(0, options.vectors - 1);
        options.cut_beat = rng.range(0, 3);
      }
      send_on(bench, static_cast<uint8_t>(rng.range(0, 3)), options);
    }
    if (round % 2 == 1) bench.out_stall_burst = rng.range(50, 300);
    bench.run(static_cast<uint64_t>(rng.range(20, 600)));
    bench.out_stall_burst = 0;
    const JobOptions late = prior_job(bench, rng.range(1, 4), PriorKind::kRandom, 20);
    bench.send_at_release(bench.job(hx::Cfg{}, late));
    bench.reset(rng.range(1, 5), true, rng.chance(0.5));
  }
  for (uint8_t set = 0; set < 3; ++set) {
    program(bench, set, prior_cfg(2 + 2 * set, 8, set, 6, set == 1));
  }
  for (int job = 0; job < 6; ++job) {
    send_on(bench, static_cast<uint8_t>(job % 3),
            prior_job(bench, rng.range(1, 8), any_kind(bench), 20.0));
  }
  bench.drain();
  require_cover(bench, "reset_prior_in_flight", "no reset met a prior job in flight");
}

// QUALITY REPORTS

// Prior jobs with the report option at 8x8 1024-QAM, 8x8 QPSK, 4x4 16-QAM, 2x2 64-QAM, 1x2
// QPSK and a 3x5 set, a posteriori and extrinsic, with every prior kind, zero columns, noiseless
// vectors, truncated, prior-cut and overlong jobs, and plain report jobs between them.
void test_prior_report(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.in_gap = 0.1;
  bench.out_stall = 0.3;
  std::vector<hx::Cfg> sets = {
      prior_cfg(8, 8, hx::k1024Qam, 10, false), prior_cfg(8, 8, hx::kQpsk, 6, true),
      prior_cfg(4, 4, hx::k16Qam, 10, true),    prior_cfg(2, 2, hx::k64Qam, 8, false),
      prior_cfg(1, 2, hx::kQpsk, 4, false),     make_cfg(4, 4, hx::k16Qam, 6),
  };
  hx::Cfg odd = random_cfg(rng, 3, 5);
  odd.prior = true;
  odd.extrinsic = true;
  sets.push_back(odd);
  for (size_t set = 0; set < sets.size(); ++set) {
    sets[set].report = true;
    setup(bench, static_cast<uint8_t>(set), sets[set]);
  }

  const int rounds = full ? 80 : 32;
  for (int round = 0; round < rounds; ++round) {
    const auto set = static_cast<uint8_t>(rng.range(0, static_cast<int>(sets.size()) - 1));
    const int members = hx::bundle_members(sets[set].streams);
    JobOptions options = prior_job(bench, rng.range(1, 2 * members + 2), any_kind(bench),
                                   rng.range(5, 35));
    switch (rng.range(0, 9)) {
      case 0:
        options.channel = ChannelKind::kZeroColumn;
        break;
      case 1:
        options.noise_free = true;
        options.channel = ChannelKind::kDiagonal;
        options.snr_db = 40.0;
        break;
      case 2:
        options.fault = Fault::kPriorCut;
        options.cut_vector = rng.range(0, options.vectors - 1);
        options.cut_beat = rng.range(0, 3);
        break;
      case 3:
        options.fault = Fault::kOverlong;
        options.extra = rng.range(1, 3);
        break;
      case 4:
        options.vectors = std::max(options.vectors, 2);
        options.fault = Fault::kTruncated;
        options.extra = rng.range(1, options.vectors - 1);
        break;
      default:
        break;
    }
    send_on(bench, set, options);
    if (rng.chance(0.1)) bench.stall_output_at(bench.last_sent_job(), rng.range(100, 400));
  }
  bench.drain();
  require_cover(bench, "report_prior", "no report beat of a prior job");
}

// PED SATURATION

namespace {

// One shape of the saturation test, each job on one of two sets: a small LLR scale, or the
// reset scale at a lower SNR
struct SaturateShape {
  int streams;
  int antennas;
  int mod;
  const char* name;
  uint8_t small_scale;
  double small_snr[2];  // dB, lowest and highest
  double reset_snr[2];
};

constexpr uint8_t kResetScale = 0x20;

// Rewrites the priors of every vector sent to magnitude 127 against the bit sent, with the code
// -128 on some bits 0
void contradict_priors(Bench& bench, JobSpec& spec) {
  for (size_t vector = 0; vector < spec.vector_beat.size(); ++vector) {
    std::vector<int8_t> codes;
    for (int stream = 0; stream < spec.cfg.streams; ++stream) {
      for (int axis = 0; axis < 2; ++axis) {
        for (int bit : pam_bits(spec.pam[vector][2 * stream + axis], spec.cfg.mod[stream])) {
          const bool minimum = bit == 0 && bench.rng().chance(0.1);
          codes.push_back(static_cast<int8_t>(bit == 0 ? (minimum ? -128 : -127) : 127));
        }
      }
    }
    write_priors(spec, vector, codes);
  }
}

// Largest less least sum of s^2 / Es over the real levels of a vector, the spread of the
// symbol energy that the metric subtracts
double energy_spread(const hx::Cfg& cfg) {
  double spread = 0.0;
  for (int stream = 0; stream < cfg.streams; ++stream) {
    const double points = hx::pam_size(cfg.mod[stream]);
    const double energy = 2.0 * (points * points - 1.0) / 3.0;
    spread += 2.0 * ((points - 1.0) * (points - 1.0) - 1.0) / energy;
  }
  return spread;
}

// Leaves of the whole tree, capped above 16
int leaves(const hx::Cfg& cfg) {
  int count = 1;
  for (int stream = 0; stream < cfg.streams && count <= 16; ++stream) {
    count *= hx::pam_size(cfg.mod[stream]) * hx::pam_size(cfg.mod[stream]);
  }
  return count;
}

}  // namespace

// Priors of magnitude 127 against every bit sent, at 1x2 16-QAM, 4x4 256-QAM and 8x8 1024-QAM,
// K = 16 and 2, a posteriori and extrinsic, at low SNR and small LLR scales, so that the
// penalties of the priors saturate partial distances. Every LLR is compared with the model as
// in every test. Each phase counts from the model the saturated survivors, those that their
// penalty saturated, the levels whose survivors were chosen among ties at 2^24 - 1 and the LLRs
// whose two minima are saturated, and fails when one of them is zero. Where K keeps every leaf,
// the candidate that agrees with every prior is in the list, so an LLR with one saturated
// minimum is required there instead of the tie and the two. An LLR whose minima are both
// saturated depends only on the symbol energies of the candidates, so its magnitude (with
// extrinsic output, that of LLR + L_A) must stay within llr_scale / 16 times their spread, plus
// one code. The shapes run in the order of that bound at the reset scale, and the largest such
// LLR of the run so far is checked after each phase.
void test_prior_saturate(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.in_gap = 0.2;
  bench.out_stall = 0.3;
  const SaturateShape shapes[] = {
      {1, 2, hx::k16Qam, "1x2 16-QAM", 2, {-10.0, 4.0}, {-14.0, -8.0}},
      {4, 4, hx::k256Qam, "4x4 256-QAM", 4, {-4.0, 10.0}, {-10.0, 2.0}},
      {8, 8, hx::k1024Qam, "8x8 1024-QAM", 2, {-4.0, 10.0}, {0.0, 12.0}},
  };
  SignTally signs;
  uint8_t set = 0;
  for (const SaturateShape& shape : shapes) {
    for (int k : {16, 2}) {
      for (bool extrinsic : {false, true}) {
        hx::Cfg small = prior_cfg(shape.streams, shape.antennas, shape.mod, k, extrinsic);
        small.llr_scale = shape.small_scale;
        const hx::Cfg reset = prior_cfg(shape.streams, shape.antennas, shape.mod, k, extrinsic);
        const uint8_t sets[] = {set, static_cast<uint8_t>((set + 1) % 8)};
        program(bench, sets[0], small);
        setup(bench, sets[1], reset);
        bench.drain();
        const hx::TreeStats tree_before = bench.model().tree_stats();
        const hx::LlrStats llr_before = bench.model().llr_stats();

        const int members = hx::bundle_members(shape.streams);
        const int jobs = full ? 16 : 6;
        for (int job = 0; job < jobs; ++job) {
          const bool on_small = job % 2 == 0;
          const double* range = on_small ? shape.small_snr : shape.reset_snr;
          const double snr = range[0] + (range[1] - range[0]) * rng.uniform();
          JobOptions options =
              prior_job(bench, rng.range(1, 2 * members + 1), PriorKind::kContrary, snr);
          options.set = sets[on_small ? 0 : 1];
          JobSpec spec = bench.job(bench.shadow(options.set), options);
          contradict_priors(bench, spec);
          signs.add(spec);
          check_model_status(bench, spec);
          bench.send(spec);
        }
        bench.drain();

        // counts of this phase, from the model
        const hx::TreeStats& tree = bench.model().tree_stats();
        const hx::LlrStats& llrs = bench.model().llr_stats();
        const uint64_t survivors = tree.survivors - tree_before.survivors;
        const uint64_t saturated = tree.saturated - tree_before.saturated;
        const uint64_t by_penalty = tree.penalty_saturated - tree_before.penalty_saturated;
        const uint64_t ties = tree.saturated_ties - tree_before.saturated_ties;
        const uint64_t vectors = llrs.members - llr_before.members;
        const uint64_t vectors_saturated = llrs.members_saturated - llr_before.members_saturated;
        const uint64_t positions = llrs.positions - llr_before.positions;
        const uint64_t one = llrs.one_saturated - llr_before.one_saturated;
        const uint64_t both = llrs.both_saturated - llr_before.both_saturated;
        const char* mode = extrinsic ? "extrinsic" : "a posteriori";
        std::printf("prior_saturate: %s K %d %s: %" PRIu64 " of %" PRIu64
                    " survivors saturated, %" PRIu64 " by their penalty, %" PRIu64
                    " levels tied at saturation, %" PRIu64 " of %" PRIu64
                    " vectors with a saturated candidate, %" PRIu64 " of %" PRIu64
                    " LLRs with both bit values have both minima saturated and %" PRIu64
                    " one\n",
                    shape.name, k, mode, saturated, survivors, by_penalty, ties,
                    vectors_saturated, vectors, both, positions, one);
        bench.cover().hit("prior_sat_survivor", saturated);
        bench.cover().hit("prior_sat_penalty", by_penalty);
        bench.cover().hit("prior_sat_tie", ties);
        bench.cover().hit("prior_sat_one_minimum", one);
        bench.cover().hit(extrinsic ? "prior_sat_minima_ext" : "prior_sat_minima_app", both);
        const bool every_leaf = k >= leaves(small);
        const bool reached = by_penalty > 0 && (every_leaf ? one > 0 : ties > 0 && both > 0);
        if (bench.errors() == 0 && !reached) {
          bench.fail(std::string("test error: the saturation corner was not reached at ") +
                     shape.name + " K " + std::to_string(k) + " " + mode);
        }

        const double bound = kResetScale / 16.0 * energy_spread(small) + 1.0;
        if (static_cast<double>(llrs.both_saturated_largest) > bound) {
          bench.fail("model: an LLR with both minima saturated is " +
                     std::to_string(llrs.both_saturated_largest) + " codes from the channel-free "
                     "value, beyond the energy bound at " + shape.name);
        }
        set = static_cast<uint8_t>((set + 2) % 8);
      }
    }
  }
  std::printf("prior_saturate: largest LLR with both minima saturated %" PRIu64
              " codes (LLR + L_A with extrinsic output)\n",
              bench.model().llr_stats().both_saturated_largest);
  signs.report(bench, "prior_saturate");
}

// REGISTERS

// STG_SHAPE read-back with bits 18 and 19 in each combination and random other bits, the
// committed sets' SHAPE words, and the ID. The values are checked against the register table
// as well as against the model.
void test_prior_regs(Bench& bench, bool) {
  const uint32_t shape_fields = 0x000F3FF1u;
  const ApbOutcome id = bench.apb_read(HX_ID);
  if (id.prdata != 0x48580102u) bench.fail("ID reads " + std::to_string(id.prdata));
  const ApbOutcome reset_shape = bench.apb_read(HX_STG_SHAPE);
  if (reset_shape.prdata & (HX_SHAPE_PRIOR | HX_SHAPE_EXTRINSIC)) {
    bench.fail("STG_SHAPE resets with the prior or extrinsic bit set");
  }

  for (int round = 0; round < 16; ++round) {
    const uint32_t options = static_cast<uint32_t>(round % 4) << 18;
    const uint32_t value = (static_cast<uint32_t>(bench.rng().next()) & ~(3u << 18)) | options;
    bench.apb_write(HX_STG_SHAPE, value);
    const ApbOutcome seen = bench.apb_read(HX_STG_SHAPE);
    if (seen.prdata != (value & shape_fields)) {
      bench.fail("STG_SHAPE reads " + std::to_string(seen.prdata) + " after a write of " +
                 std::to_string(value));
    }
    const auto set = static_cast<uint8_t>(round % 8);
    bench.apb_write(HX_COMMIT, set);
    const ApbOutcome committed = bench.apb_read(HX_SET_SHAPE(set));
    if ((committed.prdata & (3u << 18)) != options) {
      bench.fail("SET" + std::to_string(set) + "_SHAPE reads " + std::to_string(committed.prdata) +
                 " after a commit of " + std::to_string(value & shape_fields));
    }
    bench.cover().hit("prior_regs_options_" + std::to_string(round % 4));
  }

  // a job on each combination once the sets are valid again
  for (uint8_t set = 0; set < 4; ++set) {
    hx::Cfg cfg = make_cfg(2, 2, hx::k16Qam, 4);
    cfg.prior = set & 1;
    cfg.extrinsic = (set >> 1) & 1;
    setup(bench, set, cfg);
    bench.apb_read(HX_SET_SHAPE(set));
    send_on(bench, set, prior_job(bench, 3, PriorKind::kRandom, 20.0));
  }
  bench.drain();
  bench.apb_read(HX_ID);
}

// TEST MODE

namespace {

// Words of the reported case: 3x3, 1024-QAM on every stream, fixed K = 4 and the prior option
constexpr uint32_t kCaseShape = 0x00040331u;
constexpr uint32_t kCaseMod = 0x00924924u;
constexpr uint32_t kCaseK = 0x000C0204u;
constexpr int64_t kCaseSigma2 = 7864;

// A job whose zero priors are replaced, checked by a model of its own first
void send_nonzero(Bench& bench, uint8_t set, JobOptions options) {
  options.set = set;
  JobSpec spec = bench.job(bench.shadow(set), options);
  if (spec.cfg.prior) {
    nonzero_priors(bench, spec);
    check_model_status(bench, spec);
  }
  bench.send(spec);
}

hx::Cfg random_option_set(Rng& rng, bool prior, bool extrinsic, bool report) {
  const int streams = rng.range(1, 8);
  hx::Cfg cfg = random_cfg(rng, streams, rng.range(streams, 8));
  cfg.k_policy = static_cast<uint8_t>(rng.range(0, 3));
  cfg.sic_en = rng.chance(0.4);
  cfg.k_low = static_cast<uint8_t>(rng.range(1, 8));
  cfg.k_high = static_cast<uint8_t>(rng.range(cfg.k_low, 16));
  cfg.k_gamma_low = static_cast<uint8_t>(rng.range(4, 16));
  cfg.k_gamma_mid = static_cast<uint8_t>(rng.range(2, cfg.k_gamma_low));
  cfg.k_gamma_high = static_cast<uint8_t>(rng.range(1, cfg.k_gamma_mid));
  cfg.prior = prior;
  cfg.extrinsic = extrinsic;
  cfg.report = report;
  return cfg;
}

// Set 0 committed through the staging registers with the case's words, the others at their
// reset values, then one packet of three vectors, each with one prior beat of non-zero codes,
// sent one beat a cycle with m_axis_tready high. The packet is printed for replay.
void prior_case(Bench& bench) {
  bench.in_gap = 0.0;
  bench.out_stall = 0.0;
  const hx::Cfg cfg = prior_cfg(3, 3, hx::k1024Qam, 4, false);
  const auto words = cfg_words(cfg);
  const auto reset_words = cfg_words(hx::Cfg{});
  if (words[0] != kCaseShape || words[1] != kCaseMod || words[2] != kCaseK ||
      !std::equal(words.begin() + 3, words.end(), reset_words.begin() + 3)) {
    bench.fail("test error: the set of the reported case has other words");
  }
  program(bench, 0, cfg);

  JobOptions options = prior_job(bench, 3, PriorKind::kRandom, 20.0);
  options.set = 0;
  options.sigma2_code = kCaseSigma2;
  JobSpec spec = bench.job(bench.shadow(0), options);
  nonzero_priors(bench, spec);
  check_model_status(bench, spec);
  for (size_t beat = 0; beat < spec.beats.size(); ++beat) {
    const InWords& data = spec.beats[beat].data;
    std::printf("prior_test_mode: case beat %2zu %08x_%08x_%08x_%08x_%08x_%08x_%08x_%08x last %d\n",
                beat, data[7], data[6], data[5], data[4], data[3], data[2], data[1], data[0],
                spec.beats[beat].last);
  }
  bench.send(spec);
  bench.drain();
}

}  // namespace

// test_en high from before a reset to the end. First the reported case, then three phases of
// prior jobs of 2 to 12 vectors with non-zero priors, queued back to back: eight sets of random
// shape, modulations and K policy, one a posteriori, one extrinsic, one without priors and the
// rest at random, some with reports, first with continuous input and m_axis_tready high, then
// with input gaps, random backpressure and output bursts. The last phase alternates 8x8
// 1024-QAM extrinsic, 1x2 QPSK a posteriori, a 4x4 γ-K set with SIC and reports, and 2x2
// without priors under output bursts. The model gives the output with test_en low.
void test_prior_test_mode(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.set_test_en(true);
  bench.reset(4, true);
  prior_case(bench);

  const int jobs = full ? 80 : 24;
  for (int phase = 0; phase < 3 && (bench.errors() == 0 || bench.keep_going()); ++phase) {
    bench.drain();
    bench.in_gap = phase == 1 ? 0.2 : 0.0;
    bench.out_stall = phase == 1 ? 0.3 : 0.0;
    int sets = 8;
    if (phase < 2) {
      for (uint8_t set = 0; set < 8; ++set) {
        const bool prior = set < 2 || (set < 7 && rng.chance(0.8));
        const bool extrinsic = set == 1 || (set > 1 && rng.chance(0.5));
        program(bench, set, random_option_set(rng, prior, extrinsic, rng.chance(0.3)));
      }
    } else {
      sets = 4;
      hx::Cfg gamma = random_cfg(rng, 4, 4);
      gamma.k_policy = hx::kKGamma;
      gamma.sic_en = true;
      gamma.prior = true;
      gamma.report = true;
      program(bench, 0, prior_cfg(8, 8, hx::k1024Qam, 10, true));
      program(bench, 1, prior_cfg(1, 2, hx::kQpsk, 2, false));
      program(bench, 2, gamma);
      program(bench, 3, make_cfg(2, 2, hx::k16Qam, 6));
    }

    const uint64_t first_job = bench.sent_jobs();
    for (int job = 0; job < jobs; ++job) {
      const auto set = static_cast<uint8_t>(phase < 2 ? rng.range(0, sets - 1) : job % sets);
      const JobOptions options = prior_job(bench, rng.range(2, 12), any_kind(bench),
                                           rng.range(5, 30));
      send_nonzero(bench, set, options);
      if (phase > 0 && rng.chance(0.15)) {
        bench.stall_output_at(bench.last_sent_job(), rng.range(50, 400));
      }
    }
    if (phase > 0) {
      bench.stall_output_at(first_job + rng.range(0, jobs - 1), rng.range(50, 400));
    }
  }
  bench.drain();
  require_cover(bench, "prior_vector_out_test_en", "no prior vector left with test_en high");
  require_cover(bench, "prior_app_out_test_en", "no a posteriori vector with test_en high");
  require_cover(bench, "prior_ext_out_test_en", "no extrinsic vector with test_en high");
  require_cover(bench, "prior_back_to_back_test_en", "no prior job right after another");
  require_cover(bench, "m_axis_held_in_burst", "no output burst held an offered beat");
}

}  // namespace tb
