#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

// JOB BOOK

// The k-th accepted job since a reset takes detection slot k mod 8 (doc/context.rst), so the
// slot of every job follows from the jobs sent and the reset points.
struct SentJob {
  uint8_t set = 0;
  hx::Cfg cfg;
  int vectors = 0;
  int epoch = 0;  // resets issued by the test before it was sent
};

struct JobBook {
  std::vector<SentJob> jobs;  // indexed by the bench's job sequence number
  int epoch = 0;
  uint8_t last_set = 0xFF;
  std::vector<int> mid_traffic_epochs;  // epochs that began with a reset in mid-traffic
};

JobOptions short_job(Bench& bench, int vectors) {
  JobOptions options;
  options.vectors = vectors;
  options.snr_db = bench.rng().range(8, 30);
  options.group = static_cast<uint16_t>(bench.rng().next());
  return options;
}

void send_on(Bench& bench, JobBook& book, uint8_t set, JobOptions options) {
  options.set = set;
  const uint64_t sequence = bench.sent_jobs();
  if (book.jobs.size() < sequence) book.jobs.resize(sequence);
  SentJob sent;
  sent.set = set;
  sent.cfg = bench.shadow(set);
  sent.vectors = options.vectors;
  sent.epoch = book.epoch;
  book.jobs.push_back(sent);
  book.last_set = set;
  bench.send(bench.job(bench.shadow(set), options));
}

bool same_shape(const hx::Cfg& a, const hx::Cfg& b) {
  return a.streams == b.streams && a.antennas == b.antennas;
}

// Vectors a bundle can hold (doc/rotation.rst)
int bundle_members(const hx::Cfg& cfg) {
  return cfg.streams == 1 ? 8 : cfg.streams == 2 ? 4 : cfg.streams <= 4 ? 2 : 1;
}

// Every bundle of the job leaves engines below position 16 unused, which then pass it through
bool passes_through(const SentJob& job) {
  return 2 * job.cfg.streams * std::min(job.vectors, bundle_members(job.cfg)) < 16;
}

// SETS

// Eight sets, one per stream count from 1 to 8, so that any two sets differ in shape. Stream 0
// of set s takes modulation (s + turn) mod 5, so every modulation is in use, and the other
// streams draw theirs. Five sets take fixed K from a counter running over 2 to 16 and three take
// the channel, γ and smaller-of-both policies.
struct SetPlan {
  int turn = 0;
  int next_k = 0;
};

hx::Cfg switch_cfg(Bench& bench, int streams, int antennas, int policy, SetPlan& plan, int set) {
  Rng& rng = bench.rng();
  hx::Cfg cfg = random_cfg(rng, streams, antennas);
  cfg.mod[0] = static_cast<uint8_t>((set + plan.turn) % 5);
  cfg.k_policy = static_cast<uint8_t>(policy);
  if (policy == hx::kKFixed) {
    cfg.k_fixed = static_cast<uint8_t>(2 + plan.next_k++ % 15);
  } else {
    cfg.k_fixed = static_cast<uint8_t>(rng.range(2, 16));
    cfg.k_low = static_cast<uint8_t>(rng.range(2, 8));
    cfg.k_high = static_cast<uint8_t>(rng.range(cfg.k_low, 16));
    cfg.k_gamma_low = static_cast<uint8_t>(rng.range(4, 16));
    cfg.k_gamma_mid = static_cast<uint8_t>(rng.range(2, cfg.k_gamma_low));
    cfg.k_gamma_high = static_cast<uint8_t>(rng.range(2, cfg.k_gamma_mid));
    cfg.sic_en = rng.chance(0.5);
    cfg.kappa_th = static_cast<uint16_t>(rng.range(0x0200, 0x2000));
  }
  return cfg;
}

std::vector<hx::Cfg> plan_sets(Bench& bench, SetPlan& plan) {
  Rng& rng = bench.rng();
  std::vector<int> streams = {1, 2, 3, 4, 5, 6, 7, 8};
  for (int index = 7; index > 0; --index) std::swap(streams[index], streams[rng.range(0, index)]);
  std::vector<int> policies = {hx::kKFixed,   hx::kKFixed, hx::kKFixed, hx::kKFixed,
                               hx::kKFixed,   hx::kKChannel, hx::kKGamma, hx::kKMin};
  for (int index = 7; index > 0; --index) std::swap(policies[index], policies[rng.range(0, index)]);

  std::vector<hx::Cfg> sets;
  for (int set = 0; set < 8; ++set) {
    const int count = streams[set];
    int antennas = count;
    if (count == 1) {
      antennas = 1 + plan.turn % 2;  // 1x1 and 1x2 in turn
    } else if (rng.chance(0.5)) {
      antennas = rng.range(count, 8);
    }
    sets.push_back(switch_cfg(bench, count, antennas, policies[set], plan, set));
  }
  ++plan.turn;
  return sets;
}

void program_sets(Bench& bench, const std::vector<hx::Cfg>& sets) {
  for (uint8_t set = 0; set < 8; ++set) setup(bench, set, sets[set]);
}

// Cycles per vector that a set's bundles hold one engine, with K taken at its largest
int engine_cycles(const hx::Cfg& cfg) {
  int k = cfg.k_fixed;
  if (cfg.k_policy != hx::kKFixed) k = std::max<int>(cfg.k_high, cfg.k_gamma_low);
  return std::max(1, k / bundle_members(cfg));
}

uint8_t next_set(Bench& bench, uint8_t previous, double repeat) {
  if (previous < 8 && bench.rng().chance(repeat)) return previous;
  uint8_t set = previous;
  while (set == previous) set = static_cast<uint8_t>(bench.rng().range(0, 7));
  return set;
}

// COVER

// Detected jobs in output order, with the output cycles of their first and last vector beats
struct Detected {
  uint64_t job = 0;
  uint64_t first_out = 0;
  uint64_t last_out = 0;
};

std::vector<Detected> detected_jobs(Bench& bench) {
  std::vector<Detected> detected;
  for (const VectorTiming& timing : bench.vector_timing()) {
    if (detected.empty() || detected.back().job != timing.job) {
      detected.push_back({timing.job, timing.out_first, timing.out_last});
    }
    detected.back().last_out = timing.out_last;
  }
  return detected;
}

// Counts, from the port activity and the slot rule, the situations that the tests aim at:
//  slot_switch_no_output_gap  consecutive detected jobs (so consecutive slots), where the last
//                             beat of the earlier job's last vector, the status beats between
//                             and the first beat of the later job's first vector were taken in
//                             consecutive cycles
//  slot_switch_pass_through   such a change to a job whose every bundle passes through some
//                             engines
//  slot_reuse_new_shape       a slot loaded for a job whose shape differs from that of the
//                             slot's previous job since the same reset
//  slot_switch_after_reset    the first two jobs after a reset in mid-traffic on different sets
void count_slot_cover(Bench& bench, const JobBook& book) {
  const std::vector<Detected> detected = detected_jobs(bench);
  uint64_t switches = 0;
  uint64_t set_changes = 0;
  uint64_t no_gap = 0;
  uint64_t pass_through = 0;
  uint64_t k_changes = 0;
  uint64_t reuses = 0;
  uint64_t reuse_changes = 0;
  uint64_t after_reset = 0;

  std::vector<std::vector<uint64_t>> by_epoch(static_cast<size_t>(book.epoch) + 1);
  for (const Detected& job : detected) {
    if (job.job >= book.jobs.size()) {
      bench.fail("test error: a detected job was not sent through the job book");
      return;
    }
    by_epoch[static_cast<size_t>(book.jobs[job.job].epoch)].push_back(job.job);
  }

  for (size_t index = 1; index < detected.size(); ++index) {
    const Detected& earlier = detected[index - 1];
    const Detected& later = detected[index];
    if (book.jobs[earlier.job].epoch != book.jobs[later.job].epoch) continue;
    ++switches;
    const SentJob& from = book.jobs[earlier.job];
    const SentJob& to = book.jobs[later.job];
    set_changes += from.set != to.set;
    pass_through += passes_through(to);
    k_changes += from.cfg.k_policy == hx::kKFixed && to.cfg.k_policy == hx::kKFixed &&
                 from.cfg.k_fixed != to.cfg.k_fixed;
    const uint64_t status_beats = later.job - earlier.job;
    no_gap += later.first_out == earlier.last_out + status_beats + 1;
  }

  for (size_t epoch = 0; epoch < by_epoch.size(); ++epoch) {
    const std::vector<uint64_t>& order = by_epoch[epoch];
    for (size_t rank = 8; rank < order.size(); ++rank) {
      ++reuses;
      reuse_changes += !same_shape(book.jobs[order[rank]].cfg, book.jobs[order[rank - 8]].cfg);
    }
    const bool mid_traffic = std::find(book.mid_traffic_epochs.begin(),
                                       book.mid_traffic_epochs.end(),
                                       static_cast<int>(epoch)) != book.mid_traffic_epochs.end();
    if (mid_traffic && order.size() >= 2 && book.jobs[order[0]].set != book.jobs[order[1]].set) {
      ++after_reset;
    }
  }

  std::printf("slots: %zu jobs detected, %" PRIu64 " slot changes between them (%" PRIu64
              " between sets, %" PRIu64 " with no output gap, %" PRIu64
              " to a job passed through engines, %" PRIu64 " between two fixed K), %" PRIu64
              " slot reuses (%" PRIu64 " with a new shape), %" PRIu64
              " resets in mid-traffic followed by two jobs on different sets\n",
              detected.size(), switches, set_changes, no_gap, pass_through, k_changes, reuses,
              reuse_changes, after_reset);
  if (no_gap) bench.cover().hit("slot_switch_no_output_gap", no_gap);
  if (pass_through) bench.cover().hit("slot_switch_pass_through", pass_through);
  if (reuse_changes) bench.cover().hit("slot_reuse_new_shape", reuse_changes);
  if (after_reset) bench.cover().hit("slot_switch_after_reset", after_reset);
}

uint64_t cover_count(Bench& bench, const char* name) {
  const auto found = bench.cover().hits.find(name);
  return found == bench.cover().hits.end() ? 0 : found->second;
}

// TRAINS

// One train: a job that holds the engines long enough for preprocessing to load the slots of the
// short jobs behind it, which then reach the tree back to back
void send_train(Bench& bench, JobBook& book, const std::vector<hx::Cfg>& sets, bool bursts) {
  Rng& rng = bench.rng();
  std::vector<uint8_t> heavy;
  for (uint8_t set = 0; set < 8; ++set) {
    if (sets[set].streams >= 5 && set != book.last_set) heavy.push_back(set);
  }
  const uint8_t carrier = *std::max_element(heavy.begin(), heavy.end(), [&](uint8_t a, uint8_t b) {
    return engine_cycles(sets[a]) < engine_cycles(sets[b]);
  });
  const int carrier_vectors = std::clamp(1100 / engine_cycles(sets[carrier]), 16, 64);
  send_on(bench, book, carrier, short_job(bench, carrier_vectors));
  if (bursts) bench.stall_output_at(bench.last_sent_job(), rng.range(100, 1500));

  const int shorts = rng.range(7, 10);
  for (int job = 0; job < shorts; ++job) {
    send_on(bench, book, next_set(bench, book.last_set, 0.1), short_job(bench, rng.range(1, 3)));
    if (bursts && rng.chance(0.15)) bench.stall_output_at(bench.last_sent_job(), rng.range(5, 300));
  }
}

}  // namespace

// SLOT SWITCHES

// Short jobs on eight sets of different shapes, modulations and K policies, submitted back to
// back so that consecutive bundles in the tree belong to different detection slots. Even phases
// run with the sink always ready, odd phases with tready low at random and in bursts.
void test_slot_switch_dense(Bench& bench, bool full) {
  JobBook book;
  SetPlan plan;
  plan.next_k = bench.rng().range(0, 14);
  const int phases = full ? 12 : 6;
  for (int phase = 0; phase < phases && bench.errors() == 0; ++phase) {
    bench.drain();
    const bool backpressure = phase % 2 == 1;
    bench.in_gap = 0.0;
    bench.out_stall = backpressure ? 0.1 * bench.rng().range(1, 5) : 0.0;
    const std::vector<hx::Cfg> sets = plan_sets(bench, plan);
    program_sets(bench, sets);
    const int trains = full ? 8 : 5;
    for (int train = 0; train < trains; ++train) send_train(bench, book, sets, backpressure);

    // short jobs alone, with no job to hide preprocessing behind
    for (int job = 0; job < 12; ++job) {
      send_on(bench, book, next_set(bench, book.last_set, 0.1),
              short_job(bench, bench.rng().range(1, 3)));
    }
  }
  bench.drain();
  count_slot_cover(bench, book);
  if (bench.errors() == 0 && cover_count(bench, "slot_switch_no_output_gap") == 0) {
    bench.fail("test error: no slot change left the output with no gap");
  }
}

// SLOT REUSE

// More than eight short jobs in flight, so that every slot is loaded again while the others hold
// jobs. Each accepted job takes a set other than that of the slot's previous job, and the sets
// all differ in shape, so the shape changes on every reuse. Rounds hold the output until the
// input is in, so that loads then wait for done pulses alone; or run with bursts of backpressure;
// or with none. A few jobs are rejected, which take no slot.
void test_slot_reuse(Bench& bench, bool full) {
  JobBook book;
  SetPlan plan;
  plan.next_k = bench.rng().range(0, 14);
  const int rounds = full ? 12 : 6;
  const uint64_t hold_limit = 12000;
  std::vector<hx::Cfg> accepted;  // set contents of every accepted job, in order
  for (int round = 0; round < rounds && bench.errors() == 0; ++round) {
    bench.drain();
    const int mode = round % 3;
    bench.in_gap = 0.0;
    bench.out_stall = mode == 1 ? 0.3 : 0.0;
    program_sets(bench, plan_sets(bench, plan));

    const int jobs = full ? 56 : 40;
    for (int job = 0; job < jobs; ++job) {
      JobOptions options = short_job(bench, bench.rng().range(1, 3));
      if (job > 0 && bench.rng().chance(0.08)) {
        options.fault = Fault::kReservedBit;
        send_on(bench, book, static_cast<uint8_t>(bench.rng().range(0, 7)), options);
        continue;
      }
      const size_t count = accepted.size();
      uint8_t set = 0;
      do {
        set = static_cast<uint8_t>(bench.rng().range(0, 7));
      } while ((count >= 8 && same_shape(bench.shadow(set), accepted[count - 8])) ||
               (count >= 1 && bench.shadow(set) == accepted[count - 1]));
      accepted.push_back(bench.shadow(set));
      send_on(bench, book, set, options);
      if (mode == 1 && bench.rng().chance(0.1)) {
        bench.stall_output_at(bench.last_sent_job(), bench.rng().range(20, 600));
      }
    }

    if (mode == 0) {
      bench.out_stall_burst = hold_limit;
      const uint64_t start = bench.cycle();
      while (!bench.source_idle() && bench.errors() == 0 && bench.cycle() - start < hold_limit - 800) {
        bench.run(1);
      }
      bench.run(600);
      std::printf("slot reuse round %d: %zu jobs in flight when the output is released at cycle "
                  "%" PRIu64 "\n",
                  round, bench.expected_jobs(), bench.cycle());
      if (bench.expected_jobs() <= 8) {
        bench.fail("test error: no more than eight jobs in flight when the output was released");
      }
      bench.out_stall_burst = 0;
    }
  }
  bench.drain();
  count_slot_cover(bench, book);
  if (bench.errors() == 0 && cover_count(bench, "slot_reuse_new_shape") == 0) {
    bench.fail("test error: no slot was loaded again with a new shape");
  }
}

// RESET, THEN A SWITCH

// Traffic over eight sets is cut by a reset while jobs are in flight. The first job after the
// reset is sent as soon as its set is committed again and has a single vector, so its bundle is
// the first in the tree; the second job follows on a set of another shape, and then a job on
// each remaining set as it is committed, and a stream of short jobs.
void test_reset_then_switch(Bench& bench, bool full) {
  JobBook book;
  SetPlan plan;
  plan.next_k = bench.rng().range(0, 14);
  Rng& rng = bench.rng();
  const int rounds = full ? 30 : 10;
  std::vector<hx::Cfg> sets = plan_sets(bench, plan);
  program_sets(bench, sets);
  for (int round = 0; round < rounds && bench.errors() == 0; ++round) {
    // traffic, cut in the middle
    bench.in_gap = rng.chance(0.5) ? 0.0 : 0.2;
    bench.out_stall = rng.chance(0.5) ? 0.0 : 0.4;
    const int before = rng.range(6, 14);
    for (int job = 0; job < before; ++job) {
      send_on(bench, book, next_set(bench, book.last_set, 0.0), short_job(bench, rng.range(1, 3)));
    }
    if (rng.chance(0.5)) bench.out_stall_burst = rng.range(50, 800);
    // a random point, but no later than the last job in flight; status beats leave one a cycle,
    // so the count of jobs in flight falls by one at most between two checks
    const int cut_after = rng.range(40, 1500);
    for (int cycle = 0; cycle < cut_after && bench.errors() == 0; ++cycle) {
      bench.run(1);
      if (bench.source_idle() && bench.expected_jobs() <= 1) break;
    }
    for (int wait = 0; wait < 4000 && bench.expected_jobs() == 0 && !bench.source_idle(); ++wait) {
      bench.run(1);
    }
    const bool mid_traffic = bench.expected_jobs() > 0;
    const hx::Cfg cut = bench.shadow(book.last_set);
    bench.out_stall_burst = 0;
    bench.reset(rng.range(1, 5), true, rng.chance(0.5));
    ++book.epoch;
    book.last_set = 0xFF;
    if (mid_traffic) book.mid_traffic_epochs.push_back(book.epoch);

    // the sets came back from reset disabled; the first job's set differs in shape from the last
    // set sent before the reset
    sets = plan_sets(bench, plan);
    uint8_t first = 0;
    do {
      first = static_cast<uint8_t>(rng.range(0, 7));
    } while (same_shape(sets[first], cut));
    const uint8_t second = next_set(bench, first, 0.0);
    bench.in_gap = 0.0;
    bench.out_stall = rng.chance(0.5) ? 0.0 : 0.3;
    setup(bench, first, sets[first]);
    send_on(bench, book, first, short_job(bench, 1));
    setup(bench, second, sets[second]);
    send_on(bench, book, second, short_job(bench, rng.range(1, 3)));
    const uint64_t second_job = bench.last_sent_job();
    for (uint8_t set = 0; set < 8; ++set) {
      if (set == first || set == second) continue;
      setup(bench, set, sets[set]);
      send_on(bench, book, set, short_job(bench, rng.range(1, 3)));
    }
    for (int job = 0; job < 16; ++job) {
      send_on(bench, book, next_set(bench, book.last_set, 0.0), short_job(bench, rng.range(1, 3)));
    }

    // the next reset comes only after the second job's first vector has left
    const auto second_out = [&]() {
      const auto& timing = bench.vector_timing();
      return !timing.empty() && timing.back().job >= second_job;
    };
    for (int wait = 0; wait < 20000 && !second_out() && bench.errors() == 0; ++wait) bench.run(1);
    bench.run(rng.range(0, 1000));
  }
  bench.drain();
  count_slot_cover(bench, book);
  const uint64_t switched = cover_count(bench, "slot_switch_after_reset");
  if (bench.errors() == 0 && switched != static_cast<uint64_t>(rounds)) {
    bench.fail("test error: " + std::to_string(rounds - static_cast<int>(switched)) +
               " resets met no job in flight or were not followed by two jobs on different sets");
  }
}

}  // namespace tb
