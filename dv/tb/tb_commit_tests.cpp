#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "hx_detector_regs.h"
#include "tb_tests.h"

namespace tb {

namespace {

// SETS AND OFFSETS

constexpr uint8_t kCommitSet = 2;  // the set whose commit meets the headers
constexpr uint8_t kTwinSet = 5;    // a valid version of the commit set's old shape
constexpr uint8_t kOtherSet = 6;   // another shape
constexpr int kFirstOffset = -3;   // header beat taken three cycles before the access phase
constexpr int kLastOffset = 4;
// Cycles between the last background beat and the race, so that the front end has a free
// channel bank and takes the header beat in the cycle it is offered.
constexpr uint64_t kSettleCycles = 200;

// One change of the commit set, the version before the commit and the one staged for it
struct Change {
  std::string name;
  hx::Cfg before;
  hx::Cfg after;
  hx::Cfg twin;  // the old shape as a valid version, for the background jobs
};

// Where the header of a round goes and what else is in flight
struct Round {
  int offset = 0;         // cycle the header beat is taken, counted from the commit's access phase
  bool other_set = false;  // the header names the twin set instead of the commit set
  bool held = false;       // a job on the commit set's old version is in flight at the commit
};

std::string offset_name(int offset) {
  if (offset < 0) return "m" + std::to_string(-offset);
  if (offset > 0) return "p" + std::to_string(offset);
  return "0";
}

hx::Cfg valid_twin(hx::Cfg cfg) {
  cfg.enable = true;
  for (int stream = 0; stream < cfg.streams && stream < 8; ++stream) {
    cfg.mod[stream] = std::min<uint8_t>(cfg.mod[stream], hx::k1024Qam);
  }
  cfg.k_gamma_mid = std::max<uint8_t>(cfg.k_gamma_mid, 1);
  return cfg;
}

// Shape, modulation and option changes between valid versions, then changes that make the
// set invalid for a header or valid again, so that the status of the next header follows the
// new version
std::vector<Change> make_changes(Rng& rng) {
  std::vector<Change> changes;
  auto add = [&](const std::string& name, const hx::Cfg& before, const hx::Cfg& after) {
    Change change;
    change.name = name;
    change.before = before;
    change.after = after;
    change.twin = valid_twin(before);
    changes.push_back(change);
  };

  hx::Cfg before = random_cfg(rng, 8, 8);
  hx::Cfg after = random_cfg(rng, 2, 4);
  after.report = true;
  add("8x8 to 2x4 with report", before, after);

  before = make_cfg(1, 2, hx::kQpsk, rng.range(2, 16));
  after = make_cfg(8, 8, hx::k1024Qam, rng.range(4, 16));
  after.prior = true;
  after.extrinsic = rng.chance(0.5);
  add("1x2 QPSK to 8x8 1024-QAM with priors", before, after);

  before = random_cfg(rng, 4, 4);
  before.prior = true;
  before.extrinsic = true;
  before.k_policy = hx::kKGamma;
  before.sic_en = true;
  after = random_cfg(rng, 3, 5);
  after.report = true;
  add("4x4 extrinsic to 3x5 with report", before, after);

  before = random_cfg(rng, 4, 4);
  after = before;
  after.streams = 5;
  after.mod[4] = static_cast<uint8_t>(rng.range(0, 4));
  add("4x4 to 5 streams on 4 antennas", before, after);

  before = random_cfg(rng, 6, 8);
  before.report = rng.chance(0.5);
  after = before;
  after.enable = false;
  add("6x8 to disabled", before, after);

  before = random_cfg(rng, 2, 2);
  before.enable = false;
  after = random_cfg(rng, 7, 8);
  after.prior = rng.chance(0.5);
  add("disabled 2x2 to 7x8", before, after);

  before = random_cfg(rng, 3, 3);
  before.mod[1] = static_cast<uint8_t>(rng.range(5, 7));
  after = random_cfg(rng, 3, 6);
  add("3x3 with a modulation code above 4 to 3x6", before, after);

  before = random_cfg(rng, 5, 5);
  before.report = true;
  after = before;
  after.k_gamma_mid = 0;
  add("5x5 to a K field of 0", before, after);
  return changes;
}

JobOptions background_job(Bench& bench, uint8_t set) {
  JobOptions options;
  options.set = set;
  options.vectors = bench.rng().range(1, 8);
  options.snr_db = bench.rng().range(10, 30);
  options.group = static_cast<uint16_t>(bench.rng().next());
  options.prior = PriorKind::kRandom;
  return options;
}

// The racing header, now and then with a fault whose code ranks against that of the set
JobOptions racing_job(Bench& bench, uint8_t set) {
  JobOptions options = background_job(bench, set);
  options.vectors = bench.rng().range(2, 6);
  const int pick = bench.rng().range(0, 19);
  if (pick == 0) options.fault = Fault::kReservedBit;
  if (pick == 1) options.fault = Fault::kCountHigh;
  if (pick == 2) options.fault = Fault::kTruncated;
  if (pick == 3) options.fault = Fault::kOverlong;
  options.extra = 1;
  return options;
}

bool accepted(const hx::Cfg& cfg, const JobOptions& options) {
  return !hx::rejected(expected_status(cfg, options));
}

void write_staging(Bench& bench, const hx::Cfg& cfg) {
  const auto words = cfg_words(cfg);
  for (int word = 0; word < 8; ++word) bench.apb_write(HX_STG_SHAPE + 4u * word, words[word]);
}

// ONE ROUND

void run_round(Bench& bench, const Change& change, const Round& round) {
  Rng& rng = bench.rng();
  Cover& cover = bench.cover();
  bench.drain();
  if (bench.errors()) return;

  setup(bench, kCommitSet, change.before);
  setup(bench, kTwinSet, change.twin);
  hx::Cfg other = random_cfg(rng, rng.range(1, 8), 8);
  setup(bench, kOtherSet, other);

  // jobs of the old shape on other sets, and on the commit set in a held round, kept in
  // flight by holding the output until well after the race
  bench.in_gap = 0.2;
  bench.out_stall = 0.2;
  const JobOptions twin_options = background_job(bench, kTwinSet);
  bench.send(bench.job(bench.shadow(kTwinSet), twin_options));
  const JobOptions other_options = background_job(bench, kOtherSet);
  bench.send(bench.job(bench.shadow(kOtherSet), other_options));
  bool commit_set_held = false;
  if (round.held) {
    const JobOptions held_options = background_job(bench, kCommitSet);
    bench.send(bench.job(bench.shadow(kCommitSet), held_options));
    commit_set_held = accepted(change.before, held_options);
  }
  bench.out_stall_burst = kSettleCycles + 300 + rng.range(0, 200);
  write_staging(bench, change.after);
  while (!bench.source_idle() && bench.errors() == 0) bench.run(1);
  bench.run(kSettleCycles);
  if (bench.errors()) return;
  if (bench.jobs_in_flight() < 2) {
    bench.fail("test error: the background jobs left before the commit");
    return;
  }

  // the version the header must meet, from the offset alone
  const uint8_t target = round.other_set ? kTwinSet : kCommitSet;
  const JobOptions options = racing_job(bench, target);
  const bool header_first = !round.other_set && round.offset <= -1;
  const bool header_holds = header_first && accepted(change.before, options);
  const bool refused = commit_set_held || header_holds;
  hx::Cfg version = bench.shadow(target);
  if (!round.other_set && round.offset >= 0 && !refused) version = change.after;
  JobSpec spec = bench.job(version, options);

  // the race
  bench.in_gap = 0.0;
  const size_t first_job = bench.job_timing().size();
  if (round.offset >= -1) spec.beats[0].gap_before = round.offset + 1;
  bench.send(spec);
  if (round.offset < -1) bench.run(static_cast<uint64_t>(-round.offset - 1));
  const ApbOutcome commit = bench.apb_write(HX_COMMIT, kCommitSet);
  const uint64_t commit_cycle = bench.cycle();
  bench.run(static_cast<uint64_t>(std::max(round.offset, 0) + 2));
  if (bench.errors()) return;

  // the header met the commit where it was meant to, and took the version the offset gives
  char text[240];
  if (bench.job_timing().size() != first_job + 1) {
    std::snprintf(text, sizeof(text), "test error: %zu headers accepted in the race, expected 1",
                  bench.job_timing().size() - first_job);
    bench.fail(text);
    return;
  }
  const JobTiming& timing = bench.job_timing()[first_job];
  const int seen_offset = static_cast<int>(static_cast<int64_t>(timing.header_cycle - 1) -
                                           static_cast<int64_t>(commit_cycle));
  if (seen_offset != round.offset) {
    std::snprintf(text, sizeof(text),
                  "test error: header beat taken at offset %d of the commit, planned %d",
                  seen_offset, round.offset);
    bench.fail(text);
    return;
  }
  const bool lands = accepted(version, options);
  std::printf("commit_header: %s, header on set %u at offset %d%s: commit %s, header %s "
              "(status %u)\n",
              change.name.c_str(), target, round.offset, round.held ? ", set held" : "",
              commit.pslverr ? "refused" : "taken",
              version == change.after && !round.other_set ? "on the new version"
                                                          : "on the old version",
              expected_status(version, options));
  if (commit.pslverr != refused) {
    std::snprintf(text, sizeof(text), "commit at offset %d: pslverr %d, expected %d", round.offset,
                  commit.pslverr, refused);
    bench.fail(text);
  }
  if (!(timing.cfg == version) || timing.set != target) {
    std::snprintf(text, sizeof(text), "header at offset %d met set %u as %s, expected %s",
                  round.offset, timing.set, cfg_name(timing.cfg).c_str(),
                  cfg_name(version).c_str());
    bench.fail(text);
  }

  // the registers that show the outcome
  const ApbOutcome refused_bits = bench.apb_read(HX_REFUSED);
  const bool refused_bit = refused_bits.prdata & (1u << kCommitSet);
  const ApbOutcome lock = bench.apb_read(HX_SET_LOCK);
  const bool commit_set_locked = lock.prdata & (1u << kCommitSet);
  const bool expect_locked = commit_set_held || (!round.other_set && lands);
  if (refused_bit != refused || commit_set_locked != expect_locked) {
    std::snprintf(text, sizeof(text),
                  "after the race REFUSED bit %d and SET_LOCK bit %d of set %u, expected %d and %d",
                  refused_bit, commit_set_locked, kCommitSet, refused, expect_locked);
    bench.fail(text);
  }
  bench.apb_write(HX_REFUSED, 0xFF);
  bench.apb_write(HX_IRQ_STATUS, 0xF);

  // cover points of the race
  const std::string where = offset_name(round.offset);
  if (round.other_set) {
    cover.hit("commit_header_other_offset_" + where);
  } else if (!round.held) {
    cover.hit("commit_header_offset_" + where);
  }
  if (round.held && commit_set_held && round.offset >= 0 && !round.other_set) {
    cover.hit("commit_header_refused_in_flight");
  }
  if (!round.other_set && !round.held && round.offset == -1) {
    cover.hit(header_holds ? "commit_header_refused_by_header" : "commit_header_beside_rejected");
  }
  if (!round.other_set && !refused && round.offset == 0) {
    const bool old_lands = accepted(change.before, options);
    if (old_lands && !lands) cover.hit("commit_header_new_rejected");
    if (!old_lands && lands) cover.hit("commit_header_new_accepted");
    if (lands && old_lands && change.after.streams != change.before.streams) {
      cover.hit("commit_header_new_shape");
    }
  }
  cover.hit("commit_header_jobs_in_flight");
}

}  // namespace

// A commit that changes one set meets a header on that set, or on another, at every offset
// of the header beat from the commit's access phase, with jobs of the old shape in flight
void test_commit_header(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.apb_write(HX_IRQ_ENABLE, HX_IRQ_REFUSED | HX_IRQ_ERR);
  const std::vector<Change> changes = make_changes(rng);
  const int count = static_cast<int>(changes.size());

  // every change at every offset; the other set and held rounds on a seed's own choice
  const int other_first = rng.range(0, count - 1);
  const int held_offsets[] = {-1, 0, 1};
  for (int index = 0; index < count; ++index) {
    const Change& change = changes[index];
    for (int offset = kFirstOffset; offset <= kLastOffset; ++offset) {
      Round round;
      round.offset = offset;
      run_round(bench, change, round);
      const bool other = full || index == other_first || index == (other_first + 3) % count;
      if (other) {
        round.other_set = true;
        run_round(bench, change, round);
      }
      const bool held = full || offset == held_offsets[(index + other_first) % 3];
      if (held) {
        round.other_set = false;
        round.held = true;
        run_round(bench, change, round);
      }
      if (bench.errors()) return;
    }
  }
  bench.drain();
}

}  // namespace tb
