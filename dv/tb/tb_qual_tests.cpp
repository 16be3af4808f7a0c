#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "hx_detector_regs.h"
#include "tb_tests.h"

namespace tb {

namespace {

// HELPERS

hx::Cfg report_cfg(int streams, int antennas, int mod, int k) {
  hx::Cfg cfg = make_cfg(streams, antennas, mod, k);
  cfg.report = true;
  return cfg;
}

JobOptions job_of(Bench& bench, int vectors, double snr_db) {
  JobOptions options;
  options.vectors = vectors;
  options.snr_db = snr_db;
  options.group = static_cast<uint16_t>(bench.rng().next());
  return options;
}

// Commits a set once every header sent so far has been taken, so that no job waiting in the
// source meets a version of its set other than the one it was built for
void program(Bench& bench, uint8_t set, const hx::Cfg& cfg) {
  while (!bench.source_idle() && bench.errors() == 0) bench.run(1);
  setup(bench, set, cfg);
}

void send_on(Bench& bench, uint8_t set, JobOptions options) {
  options.set = set;
  bench.send(bench.job(bench.shadow(set), options));
}

uint64_t cover_count(Bench& bench, const char* name) {
  const auto found = bench.cover().hits.find(name);
  return found == bench.cover().hits.end() ? 0 : found->second;
}

void require_cover(Bench& bench, const char* name, const char* what) {
  if (bench.errors() == 0 && cover_count(bench, name) == 0) {
    bench.fail(std::string("test error: ") + what);
  }
}

// Runs until a report job's status beat has been taken, its report beat not yet
bool run_to_report(Bench& bench, uint64_t limit) {
  const uint64_t start = bench.cycle();
  while (!bench.report_waiting() && bench.errors() == 0) {
    if (bench.cycle() - start > limit) return false;
    bench.run(1);
  }
  return bench.report_waiting();
}

// One rejected job on a set, through a header fault or the set's own state
JobOptions rejected_job(Bench& bench) {
  static const Fault kFaults[] = {Fault::kReservedBit, Fault::kCountZero,    Fault::kCountHigh,
                                  Fault::kShortHeader, Fault::kShortChannel, Fault::kShortNoise};
  JobOptions options = job_of(bench, bench.rng().range(2, 6), 20.0);
  options.fault = kFaults[bench.rng().range(0, 5)];
  return options;
}

// MODEL VIEW OF A JOB

hx::Decision first_record(const hx::SlotDesc& desc, const std::vector<hx::Record>& records,
                          const hx::Bundle& bundle, int member) {
  hx::Decision decision;
  const int levels = 2 * desc.streams;
  for (const hx::Record& record : records) {
    const bool present = member == bundle.members - 1 ? record.live
                                                      : ((record.pass_live >> member) & 1);
    if (!present) continue;
    for (int column = 0; column < desc.streams; ++column) {
      const int pam = hx::pam_size(std::min<uint8_t>(desc.mod_det[column], hx::k1024Qam));
      for (int axis = 0; axis < 2; ++axis) {
        const int position = member * levels + levels - 1 - (2 * column + axis);
        decision.index[2 * desc.perm[column] + axis] =
            static_cast<uint8_t>(record.path[position] & (pam - 1));
      }
    }
    break;
  }
  return decision;
}

int sign_mismatches(const hx::Cfg& cfg, const hx::Decision& decision, const hx::LlrVec& llrs) {
  int mismatches = 0;
  int position = 0;
  for (int stream = 0; stream < cfg.streams; ++stream) {
    for (int axis = 0; axis < 2; ++axis) {
      for (int bit : pam_bits(decision.index[2 * stream + axis], cfg.mod[stream])) {
        const int llr = llrs.llr[position++];
        mismatches += (bit == 0 && llr < 0) || (bit == 1 && llr > 0);
      }
    }
  }
  return mismatches;
}

}  // namespace

// The job is rebuilt from its packet as the front end reads it, a prior job with the a priori
// LLRs of its prior beats. Only jobs of every declared vector are rebuilt.
DecisionCount model_decisions(const JobSpec& spec) {
  DecisionCount count;
  const hx::Cfg& cfg = spec.cfg;
  const int streams = cfg.streams;
  const int antennas = cfg.antennas;
  std::array<hx::Cfg, hx::kNumSets> sets{};
  sets[spec.options.set] = cfg;

  hx::Channel channel;
  channel.job = hx::parse_header(spec.beats[0].data.data(), sets, 0);
  channel.job.status = hx::kStOk;
  for (int column = 0; column < streams; ++column) {
    for (int antenna = 0; antenna < antennas; ++antenna) {
      const uint32_t word = spec.beats[1 + column].data[antenna];
      channel.h[column][antenna] = {static_cast<int16_t>(word & 0xFFFFu),
                                    static_cast<int16_t>(word >> 16)};
    }
  }
  bool clamped = false;
  channel.job.sigma2 = hx::clamp_sigma2(spec.beats[streams + 1].data[0], &clamped);
  channel.job.sigma2_clamped = clamped;

  std::vector<hx::Vec> vectors;
  const int priors = prior_beats(cfg);
  const int positions = llr_count(cfg);
  for (int vector = 0; vector < spec.options.vectors; ++vector) {
    const size_t at = spec.vector_beat[vector];
    const InBeat& beat = spec.beats[at];
    hx::Vec vec;
    for (int antenna = 0; antenna < antennas; ++antenna) {
      vec.y[antenna] = {static_cast<int16_t>(beat.data[antenna] & 0xFFFFu),
                        static_cast<int16_t>(beat.data[antenna] >> 16)};
    }
    vec.prior = cfg.prior;
    for (int position = 0; position < positions && priors > 0; ++position) {
      const InBeat& prior = spec.beats[at + 1 + position / 32];
      const int byte = position % 32;
      const auto code = static_cast<int8_t>((prior.data[byte / 4] >> (8 * (byte % 4))) & 0xFFu);
      vec.la[position] = prior_value(code);
    }
    vectors.push_back(vec);
  }

  const hx::Ctx context = hx::cond(hx::qr(channel));
  const hx::SlotDesc desc = hx::slot_desc(context);
  const hx::RColumns columns = hx::r_columns(desc, context.r);
  const int members = hx::bundle_members(streams);
  const int total = static_cast<int>(vectors.size());
  for (int first = 0; first < total; first += members) {
    const int last = std::min(total, first + members);
    const std::vector<hx::Vec> group(vectors.begin() + first, vectors.begin() + last);
    hx::Bundle bundle;
    const hx::Record root = hx::rotate(context, desc, group, 0, static_cast<uint8_t>(first),
                                       last == total, bundle);
    const hx::Prior prior = hx::prior_levels(desc, group);
    const std::vector<hx::Record> records = hx::tree(desc, columns, root, bundle, prior);
    const std::vector<hx::Decision> decisions = hx::hard_decisions(desc, records, bundle);
    const std::vector<hx::LlrVec> llrs = hx::llr(desc, records, bundle, hx::bundle_la(desc, group));
    for (int member = 0; member < bundle.members; ++member) {
      const hx::Decision head = first_record(desc, records, bundle, member);
      ++count.vectors;
      count.differ += !std::equal(head.index.begin(), head.index.begin() + 2 * streams,
                                  decisions[member].index.begin());
      // extrinsic LLRs may disagree with the hard decision, so only the others are checked
      const int mismatches = sign_mismatches(cfg, decisions[member], llrs[member]);
      if (desc.prior && desc.extrinsic) {
        count.extrinsic_differ += mismatches;
      } else {
        count.sign_mismatches += mismatches;
      }
    }
  }
  return count;
}

namespace {

// A 1x1 job built by hand: channel h, noise code sigma2 and noiseless vectors, so that the
// report saturates where the codes end
JobSpec single_stream_job(Bench& bench, uint8_t set, double h, uint32_t sigma2, int vectors) {
  const hx::Cfg& cfg = bench.shadow(set);
  JobSpec spec;
  spec.options = job_of(bench, vectors, 60.0);
  spec.options.set = set;
  spec.cfg = cfg;
  spec.llr_count = llr_count(cfg);
  spec.sent_vectors = vectors;
  auto code = [](double value) {
    const long scaled = std::lround(std::clamp(value * 2048.0, -32768.0, 32767.0));
    return static_cast<uint32_t>(scaled) & 0xFFFFu;
  };

  InBeat header;
  header.data[0] = set | static_cast<uint32_t>(vectors) << 8 |
                   static_cast<uint32_t>(spec.options.group) << 16;
  spec.beats.push_back(header);
  InBeat channel;
  for (auto& word : channel.data) word = static_cast<uint32_t>(bench.rng().next());
  channel.data[0] = code(h);
  spec.beats.push_back(channel);
  InBeat noise;
  noise.data[0] = sigma2;
  spec.beats.push_back(noise);

  const int pam = hx::pam_size(cfg.mod[0]);
  const double scale = 1.0 / std::sqrt(2.0 * (pam * pam - 1) / 3.0);
  for (int vector = 0; vector < vectors; ++vector) {
    const int index_i = bench.rng().range(0, pam - 1);
    const int index_q = bench.rng().range(0, pam - 1);
    spec.pam.push_back({index_i, index_q});
    InBeat beat;
    for (auto& word : beat.data) word = static_cast<uint32_t>(bench.rng().next());
    beat.data[0] = code(h * (2 * index_i - (pam - 1)) * scale) |
                   code(h * (2 * index_q - (pam - 1)) * scale) << 16;
    beat.last = vector == vectors - 1;
    spec.beats.push_back(beat);
  }
  spec.options.noise_free = true;
  return spec;
}

}  // namespace

// SHAPES

// Every shape n x m with n <= m and reports on. Even shapes take one modulation on every stream,
// running over all five, odd shapes a random one per stream. Each shape gets a job of several
// bundles and one special job: truncated, overlong, a zero column, a noise code below the
// minimum (zero among them), noiseless vectors on a diagonal channel, or a single vector.
// Jobs at the end aim at the ends of the code ranges.
void test_qual_shapes(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.in_gap = 0.2;
  bench.out_stall = 0.3;
  int index = 0;
  for (int streams = 1; streams <= 8; ++streams) {
    for (int antennas = streams; antennas <= 8; ++antennas, ++index) {
      const uint8_t set = static_cast<uint8_t>(index % 8);
      hx::Cfg cfg = random_cfg(rng, streams, antennas);
      if (index % 2 == 0) {
        for (int stream = 0; stream < streams; ++stream) {
          cfg.mod[stream] = static_cast<uint8_t>(index / 2 % 5);
        }
      }
      cfg.k_fixed = static_cast<uint8_t>(rng.range(2, 12));
      cfg.report = true;
      program(bench, set, cfg);
      bench.cover().hit("report_shape_" + std::to_string(streams) + "x" + std::to_string(antennas));

      const int members = hx::bundle_members(streams);
      send_on(bench, set, job_of(bench, rng.range(members, 3 * members + 1), rng.range(5, 40)));
      JobOptions special = job_of(bench, rng.range(2, 2 * members + 1), rng.range(5, 40));
      switch (index % 6) {
        case 0:
          special.fault = Fault::kTruncated;
          special.extra = rng.range(1, special.vectors - 1);
          break;
        case 1:
          special.fault = Fault::kOverlong;
          special.extra = rng.range(1, 4);
          break;
        case 2:
          special.channel = ChannelKind::kZeroColumn;
          break;
        case 3:
          special.sigma2_code = index / 6 % 2 == 0 ? 0 : rng.range(1, 15);
          break;
        case 4:
          special.noise_free = true;
          special.channel = ChannelKind::kDiagonal;
          special.snr_db = 40.0;
          break;
        default:
          special.vectors = 1;
          break;
      }
      send_on(bench, set, special);
      if (full) send_on(bench, set, job_of(bench, rng.range(1, 64), rng.range(0, 40)));
    }
  }

  // the ends of the codes at every modulation: |h|^2 / σ^2 far above the SNR range with
  // noiseless vectors, SNR of -10 dB, and vectors clipped at the input format
  bench.drain();
  for (int mod = hx::kQpsk; mod <= hx::k1024Qam; ++mod) {
    const uint8_t set = static_cast<uint8_t>(mod);
    setup(bench, set, report_cfg(1, 1, mod, 16));
    bench.send(single_stream_job(bench, set, 4.0, hx::kSigma2Min, rng.range(1, 8)));
    setup(bench, 5, report_cfg(2, 2, mod, 16));
    send_on(bench, 5, job_of(bench, rng.range(1, 4), -10.0));
    JobOptions clipped = job_of(bench, rng.range(1, 4), 20.0);
    clipped.clip_vectors = true;
    send_on(bench, 5, clipped);
    bench.drain();
  }
}

// ALTERNATING OPTION

// Sets with and without the report option alternate between adjacent jobs, 8x8 1024-QAM and
// 1x2 QPSK among them, under random backpressure and bursts. Rejected jobs on report sets come
// between them: header faults, a disabled set and a set whose own fields are out of range.
// Then sets 0 and 1 get new versions with the option flipped.
void test_qual_alternate(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.in_gap = 0.1;
  bench.out_stall = 0.5;
  const hx::Cfg big = make_cfg(8, 8, hx::k1024Qam, 10);
  const hx::Cfg small = make_cfg(1, 2, hx::kQpsk, 2);
  hx::Cfg big_report = big;
  big_report.report = true;
  hx::Cfg small_report = small;
  small_report.report = true;
  setup(bench, 0, big_report);
  setup(bench, 1, small);
  setup(bench, 2, big);
  setup(bench, 3, small_report);
  hx::Cfg mixed = random_cfg(rng, 4, 4);
  mixed.k_policy = hx::kKGamma;
  mixed.sic_en = true;
  mixed.report = true;
  setup(bench, 4, mixed);
  setup(bench, 5, random_cfg(rng, 3, 5));
  hx::Cfg disabled = random_cfg(rng, 2, 2);
  disabled.enable = false;
  disabled.report = true;
  setup(bench, 6, disabled);
  hx::Cfg bad_shape = random_cfg(rng, 4, 4);
  bad_shape.antennas = 3;
  bad_shape.report = true;
  setup(bench, 7, bad_shape);

  // report, plain, plain, report: 8x8 1024-QAM then 1x2 QPSK in both orders of the option
  const uint8_t order[] = {0, 1, 2, 3};
  const uint8_t report_sets[] = {0, 3, 4};
  const int rounds = full ? 80 : 32;
  for (int round = 0; round < rounds; ++round) {
    uint8_t set = order[round % 4];
    if (rng.chance(0.2)) set = round % 2 == 0 ? 4 : 5;
    const int length = round % 3 == 0 ? 1 : rng.range(1, 8);
    send_on(bench, set, job_of(bench, length, 25.0));
    if ((set == 0 || set == 2) && rng.chance(0.4)) {
      bench.stall_output_at(bench.last_sent_job(), rng.range(100, 400));
    }
    if (rng.chance(0.3)) {
      const int choice = rng.range(0, 4);
      if (choice < 3) {
        send_on(bench, report_sets[choice], rejected_job(bench));
      } else {
        send_on(bench, static_cast<uint8_t>(3 + choice), job_of(bench, rng.range(1, 4), 20.0));
      }
    }
  }
  bench.drain();
  if (bench.errors() == 0 && bench.held_between(0, 1) + bench.held_between(2, 3) == 0) {
    bench.fail("test error: no 8x8 1024-QAM beat was held with 1x2 QPSK vectors behind it");
  }

  // new versions of sets 0 and 1 with the option flipped
  hx::Cfg small_flipped = small;
  small_flipped.report = true;
  setup(bench, 0, big);
  setup(bench, 1, small_flipped);
  for (int round = 0; round < rounds / 2; ++round) {
    send_on(bench, static_cast<uint8_t>(round % 2), job_of(bench, rng.range(1, 4), 25.0));
    if (round % 8 == 7) bench.stall_output_at(bench.last_sent_job(), rng.range(100, 300));
  }
  bench.drain();
  require_cover(bench, "m_axis_held_in_burst", "no output burst held an offered beat");
  require_cover(bench, "report_set_rejected", "no rejected job on a report set");
  require_cover(bench, "report_then_plain", "no plain job right after a report job");
  require_cover(bench, "plain_then_report", "no report job right after a plain job");
}

// LONG STALL

// m_axis_tready held low for 400 to 700 cycles from the first offered beat of a job, while
// 16-vector jobs keep coming, so that every engine fills before the output is released and the
// tree drains in a burst. 8x8 and 2x2 16-QAM at K = 2 and K = 10, alone and mixed.
void test_qual_stall(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.in_gap = 0.0;
  bench.out_stall = 0.0;
  setup(bench, 0, report_cfg(8, 8, hx::k16Qam, 2));
  setup(bench, 1, report_cfg(8, 8, hx::k16Qam, 10));
  setup(bench, 2, report_cfg(2, 2, hx::k16Qam, 2));
  setup(bench, 3, report_cfg(2, 2, hx::k16Qam, 10));
  const std::vector<std::vector<uint8_t>> phases = {{0}, {1}, {2}, {3}, {0, 2}, {1, 3}, {0, 3}};
  const int jobs = full ? 12 : 6;
  for (const auto& sets : phases) {
    const uint64_t first = bench.sent_jobs();
    for (int job = 0; job < jobs; ++job) {
      send_on(bench, sets[static_cast<size_t>(job) % sets.size()], job_of(bench, 16, 20.0));
    }
    bench.stall_output_at(first, static_cast<uint64_t>(rng.range(400, 700)));
    bench.stall_output_at(first + static_cast<uint64_t>(jobs) / 2,
                          static_cast<uint64_t>(rng.range(400, 600)));
    bench.drain();
  }
  require_cover(bench, "m_axis_held_in_burst", "no output burst held an offered beat");
  require_cover(bench, "report_held", "no report beat was held by backpressure");
}

// LEAST METRIC

// Low-SNR 16-QAM jobs, where the MMSE bias correction often makes the candidate of least metric
// z another than the first record. The model rebuilds every job and counts the vectors whose
// hard decision differs from the first record, and the test fails if a run has none. The LLR
// signs of the model must encode the same decisions.
void test_qual_least_z(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.in_gap = 0.1;
  bench.out_stall = 0.2;
  setup(bench, 0, report_cfg(1, 1, hx::k16Qam, 4));
  setup(bench, 1, report_cfg(2, 2, hx::k16Qam, 8));
  setup(bench, 2, report_cfg(4, 4, hx::k16Qam, 10));
  setup(bench, 3, report_cfg(8, 8, hx::k16Qam, 10));
  DecisionCount total;
  const int jobs = full ? 48 : 16;
  for (int job = 0; job < jobs; ++job) {
    const uint8_t set = static_cast<uint8_t>(job % 4);
    JobOptions options = job_of(bench, rng.range(4, 16), rng.range(-3, 8));
    options.set = set;
    JobSpec spec = bench.job(bench.shadow(set), options);
    const DecisionCount count = model_decisions(spec);
    total.vectors += count.vectors;
    total.differ += count.differ;
    total.sign_mismatches += count.sign_mismatches;
    bench.send(spec);
  }
  bench.drain();
  std::printf("least_z: %d of %d vectors take a hard decision other than the first record, "
              "%d LLR signs disagree with it\n",
              total.differ, total.vectors, total.sign_mismatches);
  if (total.sign_mismatches) bench.fail("model LLR signs disagree with its hard decisions");
  if (total.differ == 0) bench.fail("test error: no vector whose least-z candidate is not first");
  bench.cover().hit("least_z_not_first", static_cast<uint64_t>(total.differ));
}

// STATUS WHILE A REPORT WAITS

// A report beat held by backpressure after its status beat: STATUS reads BUSY and counts the
// job, and once the report beat has left, reads zero with nothing else in flight. Some rounds
// queue further jobs behind the report job.
void test_qual_busy(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  setup(bench, 0, report_cfg(8, 8, hx::k16Qam, 10));
  setup(bench, 1, report_cfg(2, 2, hx::kQpsk, 4));
  setup(bench, 2, random_cfg(rng, 4, 4));
  const int rounds = full ? 24 : 9;
  for (int round = 0; round < rounds && bench.errors() == 0; ++round) {
    bench.out_stall = 0.0;
    send_on(bench, static_cast<uint8_t>(round % 2), job_of(bench, rng.range(1, 6), 20.0));
    const int behind = round % 3;
    for (int job = 0; job < behind; ++job) {
      send_on(bench, static_cast<uint8_t>(rng.range(0, 2)), job_of(bench, rng.range(1, 4), 20.0));
    }
    if (!run_to_report(bench, 20000)) {
      bench.fail("test error: the report job's status beat never left");
      return;
    }
    const uint64_t held_before = bench.report_held_cycles();
    bench.out_stall_burst = 300;
    bench.run(static_cast<uint64_t>(rng.range(1, 6)));
    for (int read = 0; read < 2; ++read) {
      const ApbOutcome status = bench.apb_read(HX_STATUS);
      if (!(status.prdata & HX_STATUS_BUSY) || HX_STATUS_JOBS(status.prdata) < 1) {
        bench.fail("STATUS reads " + std::to_string(status.prdata) +
                   " while a report beat waits after its status beat");
      }
      bench.run(static_cast<uint64_t>(rng.range(0, 40)));
    }
    if (bench.report_held_cycles() == held_before) {
      bench.fail("test error: the report beat was not offered while the output was held");
    }

    // release; with nothing behind it, the block is idle once the report beat has left
    bench.out_stall_burst = 0;
    while (bench.report_waiting() && bench.errors() == 0) bench.run(1);
    if (behind == 0) {
      const ApbOutcome status = bench.apb_read(HX_STATUS);
      if (status.prdata != 0) {
        bench.fail("STATUS reads " + std::to_string(status.prdata) + " after the last report beat");
      }
    }
    bench.drain();
    if (bench.apb_read(HX_STATUS).prdata != 0) bench.fail("STATUS is not zero once drained");
  }
}

// RESET WITH REPORTS IN FLIGHT

// Resets in mid-traffic on report sets, every second one while a report beat waits behind
// backpressure. A job header and an APB access are offered in the first cycle after each
// reset; the sets are back at reset then, so that job is rejected as disabled.
void test_qual_reset(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  const int rounds = full ? 12 : 6;
  int held_resets = 0;
  int busy_resets = 0;
  for (int round = 0; round < rounds && bench.errors() == 0; ++round) {
    bench.in_gap = 0.1;
    bench.out_stall = 0.3;
    for (uint8_t set = 0; set < 4; ++set) {
      const int streams = rng.range(1, 8);
      hx::Cfg cfg = random_cfg(rng, streams, rng.range(streams, 8));
      cfg.report = set != 3;
      program(bench, set, cfg);
    }
    for (int job = 0; job < 6; ++job) {
      send_on(bench, static_cast<uint8_t>(rng.range(0, 3)), job_of(bench, rng.range(1, 10), 20.0));
    }
    if (round % 2 == 1) {
      bench.out_stall = 0.0;
      if (run_to_report(bench, 20000)) {
        bench.out_stall_burst = 50;
        bench.run(static_cast<uint64_t>(rng.range(1, 4)));
        held_resets += bench.report_waiting();
      }
    } else {
      bench.run(static_cast<uint64_t>(rng.range(20, 600)));
    }
    busy_resets += bench.jobs_in_flight() > 0;
    bench.out_stall_burst = 0;
    bench.send_at_release(bench.job(hx::Cfg{}, job_of(bench, rng.range(1, 4), 20.0)));
    bench.reset(rng.range(1, 5), true, rng.chance(0.5));
  }
  for (uint8_t set = 0; set < 3; ++set) program(bench, set, report_cfg(2 + 2 * set, 8, set, 6));
  for (int job = 0; job < 6; ++job) {
    send_on(bench, static_cast<uint8_t>(job % 3), job_of(bench, rng.range(1, 8), 20.0));
  }
  bench.drain();
  std::printf("qual_reset: %d resets, %d with jobs in flight, %d while a report beat waited\n",
              rounds, busy_resets, held_resets);
  if (bench.errors() == 0 && held_resets == 0) {
    bench.fail("test error: no reset met a report beat waiting after its status beat");
  }
}

// IDLE CYCLES BEFORE THE STATUS BEAT

// Every shape n x m with n <= m, QPSK and 1024-QAM on every stream, reports on, m_axis always
// ready and the input back to back. The bench measures every report job and fails one above the
// limit; the test prints the worst per shape and fails if a shape got no measurement.
void test_qual_idle(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.in_gap = 0.0;
  bench.out_stall = 0.0;
  int index = 0;
  for (int streams = 1; streams <= 8; ++streams) {
    for (int antennas = streams; antennas <= 8; ++antennas) {
      for (int mod : {hx::kQpsk, hx::k1024Qam}) {
        const uint8_t set = static_cast<uint8_t>(index++ % 8);
        program(bench, set, report_cfg(streams, antennas, mod, rng.range(2, 12)));
        const int members = hx::bundle_members(streams);
        std::vector<int> lengths = {1, members + 1, 16};
        if (full) lengths.insert(lengths.end(), {members, 64});
        for (int length : lengths) send_on(bench, set, job_of(bench, length, rng.range(10, 35)));
      }
    }
  }
  bench.drain();

  // worst per shape and modulation
  std::map<std::tuple<int, int, int>, std::pair<int, int>> worst;  // to worst and count
  for (const JobTiming& job : bench.job_timing()) {
    if (!job.report) continue;
    auto& entry = worst[{job.cfg.streams, job.cfg.antennas, job.cfg.mod[0]}];
    if (job.idle_before_status < 0) continue;
    entry.first = std::max(entry.first, job.idle_before_status);
    ++entry.second;
  }
  int overall = 0;
  std::string overall_shape;
  for (const auto& [key, entry] : worst) {
    const auto [streams, antennas, mod] = key;
    const std::string name = std::to_string(streams) + "x" + std::to_string(antennas) +
                             (mod == hx::kQpsk ? " qpsk" : " 1024-qam");
    std::printf("idle: %-12s worst %d cycles over %d jobs\n", name.c_str(), entry.first,
                entry.second);
    if (entry.second == 0) bench.fail("test error: no report job measured at " + name);
    if (entry.first >= overall) {
      overall = entry.first;
      overall_shape = name;
    }
  }
  if (worst.size() != 72) {
    bench.fail("test error: " + std::to_string(worst.size()) + " of 72 shapes were measured");
  }
  std::printf("MEASURE qual_idle_worst %d cycles at %s (target <= %d) %s\n", overall,
              overall_shape.c_str(), Bench::kReportIdleLimit,
              overall <= Bench::kReportIdleLimit ? "PASS" : "FAIL");
}

}  // namespace tb
