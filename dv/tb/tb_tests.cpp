#include "tb_tests.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <optional>

#include "hx_detector_regs.h"

namespace tb {

// HELPERS

hx::Cfg make_cfg(int streams, int antennas, int mod, int k) {
  hx::Cfg cfg;
  cfg.enable = true;
  cfg.streams = static_cast<uint8_t>(streams);
  cfg.antennas = static_cast<uint8_t>(antennas);
  for (auto& entry : cfg.mod) entry = static_cast<uint8_t>(mod);
  cfg.k_fixed = static_cast<uint8_t>(k);
  return cfg;
}

// Commits a set, waiting for its jobs to leave when the set is still referenced
void setup(Bench& bench, uint8_t set, const hx::Cfg& cfg) {
  for (int attempt = 0; attempt < 400; ++attempt) {
    if (bench.program_set(set, cfg)) return;
    bench.run(200);
    if (bench.errors()) return;
  }
  bench.fail("set " + std::to_string(set) + " stayed referenced");
}

namespace {

void send_jobs(Bench& bench, uint8_t set, int count, JobOptions options) {
  options.set = set;
  for (int job = 0; job < count; ++job) {
    options.group = static_cast<uint16_t>(bench.rng().next());
    bench.send(bench.job(bench.shadow(set), options));
  }
}

JobOptions vectors(int count, double snr_db = 20.0) {
  JobOptions options;
  options.vectors = count;
  options.snr_db = snr_db;
  return options;
}

void traffic_noise(Bench& bench) {
  bench.in_gap = 0.2;
  bench.out_stall = 0.3;
}

// Fails unless an output burst of the test held an offered beat
void require_held_bursts(Bench& bench) {
  if (bench.errors()) return;
  const auto found = bench.cover().hits.find("m_axis_held_in_burst");
  if (found == bench.cover().hits.end() || found->second == 0) {
    bench.fail("test error: no output burst held an offered beat");
  }
}

// Target figures of a run with +prior or +report carry the suffix _prior or _report
std::string target_name(Bench& bench, const std::string& name) {
  std::string text = name;
  if (bench.prior_all()) text += "_prior";
  if (bench.report_all()) text += "_report";
  return text;
}

bool measure(const std::string& name, double value, const char* unit, const char* relation,
             double limit) {
  const bool ok = std::string(relation) == ">=" ? value >= limit : value <= limit;
  std::printf("MEASURE %s %.3f %s (target %s %.3f) %s\n", name.c_str(), value, unit, relation,
              limit, ok ? "PASS" : "FAIL");
  return ok;
}

// REGISTERS

void test_regs(Bench& bench, bool) {
  const std::map<uint32_t, uint32_t> reset_values = {
      {HX_ID, HX_ID_VALUE},     {HX_CTRL, 1},          {HX_STATUS, 0},
      {HX_IRQ_STATUS, 0},       {HX_IRQ_ENABLE, 0},    {HX_SET_LOCK, 0},
      {HX_REFUSED, 0},          {HX_COMMIT, 0},        {HX_STG_SHAPE, 0x880},
      {HX_STG_MOD, 0x00249249}, {HX_STG_K, 0x000C020A}, {HX_STG_KGAMMA, 0x0002050A},
      {HX_STG_KAPPA, 0x0A00},   {HX_STG_LTV, 0x3000},  {HX_STG_HTV, 0xC000},
      {HX_STG_LLR, 0x4020},     {HX_CNT_JOBS, 0},      {HX_ERRLOG_STATUS, 0},
      {HX_ERRLOG_POP, 0}};
  for (const auto& [addr, value] : reset_values) {
    const ApbOutcome seen = bench.apb_read(addr);
    if (seen.prdata != value) {
      bench.fail("reset value of 0x" + std::to_string(addr) + " is " + std::to_string(seen.prdata));
    }
  }
  for (uint8_t set = 0; set < 8; ++set) {
    const ApbOutcome shape = bench.apb_read(HX_SET_SHAPE(set));
    const ApbOutcome llr = bench.apb_read(HX_SET_LLR(set));
    if (shape.prdata != 0x880 || llr.prdata != 0x4020) bench.fail("set reset value");
  }

  // staging fields hold what was written, unused bits read zero
  for (uint32_t addr = HX_STG_SHAPE; addr <= HX_STG_LLR; addr += 4) {
    bench.apb_write(addr, static_cast<uint32_t>(bench.rng().next()));
    bench.apb_read(addr);
  }

  // error responses
  bench.apb_write(HX_STG_LLR, 0x1234, 0x3);
  bench.apb_write(HX_ID, 0);
  bench.apb_write(0x0F0, 1);
  bench.apb_read(0x0F0);
  bench.apb_write(HX_SET_K(3), 5);
  bench.apb_read(0x204);

  // interrupt sources
  bench.apb_write(HX_IRQ_ENABLE, 0xF);
  const hx::Cfg cfg = make_cfg(2, 2, hx::k16Qam, 4);
  setup(bench, 1, cfg);
  send_jobs(bench, 1, 2, vectors(3));
  bench.drain();
  bench.apb_read(HX_IRQ_STATUS);
  bench.apb_write(HX_IRQ_STATUS, 0x8);
  bench.apb_read(HX_CNT_JOBS);
  bench.apb_read(HX_CNT_VECTORS);

  // a commit to a set that a job still references
  bench.out_stall_burst = 400;
  send_jobs(bench, 1, 1, vectors(8));
  bench.run(40);
  bench.apb_read(HX_SET_LOCK);
  bench.program_set(1, make_cfg(1, 2, hx::kQpsk, 2));
  bench.apb_read(HX_REFUSED);
  bench.drain();
  bench.apb_write(HX_REFUSED, 0x2);
  bench.apb_write(HX_IRQ_STATUS, 0xF);

  // the error log fills, overflows and pops
  JobOptions bad = vectors(2);
  bad.fault = Fault::kReservedBit;
  send_jobs(bench, 1, 10, bad);
  bench.drain();
  bench.apb_read(HX_ERRLOG_STATUS);
  for (int entry = 0; entry < 9; ++entry) bench.apb_read(HX_ERRLOG_POP);
  bench.apb_read(HX_IRQ_STATUS);

  // counters clear, and the 64-bit counters latch their upper half
  bench.apb_read(HX_CNT_NODES_LO);
  bench.apb_read(HX_CNT_NODES_HI);
  bench.apb_write(HX_CTRL, 0x3);
  bench.apb_read(HX_CNT_JOBS);
  bench.apb_read(HX_CTRL);

  // IN_EN low holds the input from the next header
  bench.apb_write(HX_CTRL, 0x0);
  const size_t held = bench.expected_jobs();
  send_jobs(bench, 1, 1, vectors(2));
  bench.run(300);
  if (bench.expected_jobs() > held) bench.fail("a header was taken with CTRL.IN_EN low");
  bench.apb_write(HX_CTRL, 0x1);
  bench.drain();
}

// Register reads and writes that meet traffic; the model decides every outcome
void test_regs_traffic(Bench& bench, bool full) {
  traffic_noise(bench);
  setup(bench, 0, random_cfg(bench.rng(), 4, 4));
  setup(bench, 1, random_cfg(bench.rng(), 2, 8));
  bench.apb_write(HX_IRQ_ENABLE, static_cast<uint32_t>(bench.rng().range(0, 15)));
  const uint32_t exact[] = {HX_CNT_JOBS, HX_CNT_VECTORS, HX_CNT_ERRORS, HX_SET_LOCK,
                            HX_IRQ_STATUS, HX_REFUSED, HX_ERRLOG_STATUS, HX_ERRLOG_POP};
  const uint32_t timing_dependent[] = {HX_STATUS, HX_CNT_NODES_LO, HX_CNT_NODES_HI,
                                       HX_CNT_KSUM_LO, HX_CNT_KSUM_HI, HX_CNT_KDEC};
  const int jobs = full ? 80 : 24;
  for (int job = 0; job < jobs; ++job) {
    JobOptions options = vectors(bench.rng().range(1, 8));
    if (bench.rng().chance(0.3)) options.fault = Fault::kReservedBit;
    send_jobs(bench, static_cast<uint8_t>(job % 2), 1, options);
    for (int access = 0; access < 6; ++access) {
      const int choice = bench.rng().range(0, 9);
      if (choice < 6) {
        bench.apb_read(exact[bench.rng().range(0, 7)]);
      } else if (choice == 6) {
        bench.apb_read(timing_dependent[bench.rng().range(0, 5)], false);
      } else if (choice == 7) {
        bench.apb_write(HX_IRQ_STATUS, static_cast<uint32_t>(bench.rng().range(0, 15)));
      } else if (choice == 8) {
        bench.apb_write(HX_CTRL, bench.rng().chance(0.2) ? 0x3 : 0x1);
      } else {
        bench.program_set(static_cast<uint8_t>(bench.rng().range(0, 1)), bench.shadow(job % 2));
      }
      bench.run(bench.rng().range(0, 20));
    }
  }
  bench.drain();
}

// CTRL.IN_EN written low in the middle of a packet lets that packet finish
void test_in_enable(Bench& bench, bool) {
  setup(bench, 0, make_cfg(4, 4, hx::k16Qam, 6));
  for (int round = 0; round < 4; ++round) {
    bench.in_gap = 0.5;
    send_jobs(bench, 0, 2, vectors(12));
    bench.run(static_cast<uint64_t>(bench.rng().range(4, 30)));
    bench.apb_write(HX_CTRL, 0x0);
    bench.run(600);
    const size_t held = bench.expected_jobs();
    bench.run(300);
    if (bench.expected_jobs() != held) bench.fail("a header was taken with CTRL.IN_EN low");
    bench.apb_write(HX_CTRL, 0x1);
    bench.drain();
  }
}

// TRAFFIC

void test_smoke(Bench& bench, bool) {
  setup(bench, 0, make_cfg(2, 2, hx::k16Qam, 4));
  send_jobs(bench, 0, 3, vectors(4));
  bench.drain();
}

void test_shapes(Bench& bench, bool full) {
  traffic_noise(bench);
  int set = 0;
  for (int streams = 1; streams <= 8; ++streams) {
    std::vector<int> antenna_counts = {streams, 8};
    if (full) {
      antenna_counts.clear();
      for (int antennas = streams; antennas <= 8; ++antennas) antenna_counts.push_back(antennas);
    } else {
      antenna_counts.push_back(bench.rng().range(streams, 8));
    }
    for (int antennas : antenna_counts) {
      hx::Cfg cfg = random_cfg(bench.rng(), streams, antennas);
      setup(bench, static_cast<uint8_t>(set), cfg);
      send_jobs(bench, static_cast<uint8_t>(set), 2, vectors(bench.rng().range(1, 5)));
      set = (set + 1) % 8;
      bench.cover().hit("shape_" + std::to_string(streams) + "x" + std::to_string(antennas));
    }
  }
  bench.drain();
}

void test_kfixed(Bench& bench, bool) {
  traffic_noise(bench);
  for (int k = 1; k <= 16; ++k) {
    const uint8_t set = static_cast<uint8_t>(k % 8);
    const int streams = k % 2 ? 4 : 8;
    hx::Cfg cfg = random_cfg(bench.rng(), streams, 8);
    cfg.k_fixed = static_cast<uint8_t>(k);
    setup(bench, set, cfg);
    send_jobs(bench, set, 1, vectors(bench.rng().range(2, 6)));
    bench.cover().hit("k_fixed_" + std::to_string(k));
  }
  bench.drain();
}

void test_kpolicy(Bench& bench, bool) {
  traffic_noise(bench);
  uint8_t set = 0;
  for (int policy = 0; policy < 4; ++policy) {
    for (int sic = 0; sic < 2; ++sic) {
      for (int streams : {8, 4, 2}) {
        hx::Cfg cfg = random_cfg(bench.rng(), streams, streams);
        cfg.k_policy = static_cast<uint8_t>(policy);
        cfg.sic_en = sic;
        cfg.k_low = static_cast<uint8_t>(bench.rng().range(1, 8));
        cfg.k_high = static_cast<uint8_t>(bench.rng().range(cfg.k_low, 16));
        setup(bench, set, cfg);
        JobOptions options = vectors(4, bench.rng().range(5, 30));
        options.channel = bench.rng().chance(0.3) ? ChannelKind::kZeroColumn : ChannelKind::kRayleigh;
        send_jobs(bench, set, 2, options);
        set = static_cast<uint8_t>((set + 1) % 8);
        bench.cover().hit("k_policy_" + std::to_string(policy) + "_sic_" + std::to_string(sic));
      }
    }
  }
  bench.drain();
}

void test_joblen(Bench& bench, bool full) {
  traffic_noise(bench);
  setup(bench, 2, random_cfg(bench.rng(), 2, 4));
  std::vector<int> lengths = {1, 64, 2, 63, 17};
  for (int extra = 0; extra < (full ? 20 : 4); ++extra) lengths.push_back(bench.rng().range(1, 64));
  for (int length : lengths) send_jobs(bench, 2, 1, vectors(length));
  bench.drain();
}

void test_noise_free(Bench& bench, bool) {
  traffic_noise(bench);
  uint8_t set = 0;
  for (int streams = 1; streams <= 8; ++streams) {
    for (int mod = 0; mod <= 5; ++mod) {
      hx::Cfg cfg = make_cfg(streams, std::min(8, streams + bench.rng().range(0, 2)), mod % 5, 8);
      if (mod == 5) cfg = random_cfg(bench.rng(), streams, streams);
      cfg.k_fixed = 8;
      setup(bench, set, cfg);
      JobOptions options = vectors(3, 40.0);
      options.noise_free = true;
      options.channel = ChannelKind::kDiagonal;
      send_jobs(bench, set, 1, options);
      set = static_cast<uint8_t>((set + 1) % 8);
    }
  }
  bench.drain();
}

// ERRORS

void test_errors(Bench& bench, bool) {
  bench.in_gap = 0.1;
  bench.out_stall = 0.5;
  setup(bench, 0, random_cfg(bench.rng(), 4, 4));
  setup(bench, 1, random_cfg(bench.rng(), 8, 8));

  // a disabled set and sets whose own fields are out of range
  hx::Cfg disabled = random_cfg(bench.rng(), 2, 2);
  disabled.enable = false;
  setup(bench, 2, disabled);
  hx::Cfg no_streams = random_cfg(bench.rng(), 2, 2);
  no_streams.streams = 0;
  setup(bench, 3, no_streams);
  hx::Cfg few_antennas = random_cfg(bench.rng(), 4, 4);
  few_antennas.antennas = 3;
  setup(bench, 4, few_antennas);
  hx::Cfg bad_mod = random_cfg(bench.rng(), 3, 3);
  bad_mod.mod[1] = 5;
  setup(bench, 5, bad_mod);
  hx::Cfg bad_k = random_cfg(bench.rng(), 2, 2);
  bad_k.k_fixed = 17;
  setup(bench, 6, bad_k);

  const Fault faults[] = {Fault::kNone,         Fault::kReservedBit,  Fault::kCountZero,
                          Fault::kCountHigh,    Fault::kShortHeader,  Fault::kShortChannel,
                          Fault::kShortNoise,   Fault::kTruncated,    Fault::kOverlong};
  for (int round = 0; round < 2; ++round) {
    for (Fault fault : faults) {
      JobOptions options = vectors(bench.rng().range(2, 12));
      options.fault = fault;
      options.extra = bench.rng().range(1, 4);
      send_jobs(bench, static_cast<uint8_t>(round), 1, options);
      send_jobs(bench, static_cast<uint8_t>(1 - round), 1, vectors(2));
    }
    for (uint8_t set = 2; set <= 6; ++set) send_jobs(bench, set, 1, vectors(2));
  }
  bench.drain();
}

void test_truncated_switch(Bench& bench, bool) {
  bench.out_stall = 0.7;
  setup(bench, 0, make_cfg(8, 8, hx::k64Qam, 10));
  setup(bench, 1, make_cfg(1, 2, hx::kQpsk, 4));
  for (int round = 0; round < 6; ++round) {
    const uint8_t first = static_cast<uint8_t>(round % 2);
    JobOptions truncated = vectors(16);
    truncated.fault = Fault::kTruncated;
    truncated.extra = 11;
    send_jobs(bench, first, 1, truncated);
    bench.stall_output_at(bench.last_sent_job(), 200);
    send_jobs(bench, static_cast<uint8_t>(1 - first), 1, vectors(16));
  }
  bench.drain();
  require_held_bursts(bench);
  if (bench.errors() == 0 && bench.held_between(0, 1) + bench.held_between(1, 0) == 0) {
    bench.fail("test error: no burst held a beat with the other set's vectors behind it");
  }
}

void test_malformed_mid(Bench& bench, bool) {
  bench.out_stall = 0.2;
  setup(bench, 0, random_cfg(bench.rng(), 4, 8));
  const Fault faults[] = {Fault::kReservedBit, Fault::kCountZero, Fault::kShortHeader,
                          Fault::kShortChannel, Fault::kCountHigh};
  for (Fault fault : faults) {
    send_jobs(bench, 0, 2, vectors(6));
    JobOptions options = vectors(5);
    options.fault = fault;
    send_jobs(bench, 0, 1, options);
  }
  send_jobs(bench, 0, 2, vectors(6));
  bench.drain();
}

void test_reconfig(Bench& bench, bool full) {
  bench.out_stall = 0.6;
  setup(bench, 0, make_cfg(8, 8, hx::k1024Qam, 10));
  setup(bench, 1, make_cfg(1, 2, hx::kQpsk, 2));
  const int rounds = full ? 40 : 12;
  for (int round = 0; round < rounds; ++round) {
    const int length = round % 3 == 0 ? 1 : bench.rng().range(1, 8);
    send_jobs(bench, static_cast<uint8_t>(round % 2), 1, vectors(length, 25.0));
    if (round % 5 == 4) bench.stall_output_at(bench.last_sent_job(), 300);
  }
  bench.drain();
  require_held_bursts(bench);
  if (bench.errors() == 0 && bench.held_between(0, 1) == 0) {
    bench.fail("test error: no 8x8 1024-QAM beat was held with 1x2 QPSK vectors behind it");
  }

  // a new version of a set once its jobs have left
  setup(bench, 0, make_cfg(1, 2, hx::kQpsk, 3));
  setup(bench, 1, make_cfg(8, 8, hx::k1024Qam, 12));
  for (int round = 0; round < 6; ++round) {
    send_jobs(bench, static_cast<uint8_t>(round % 2), 1, vectors(2, 25.0));
  }
  bench.drain();
}

void test_commit_race(Bench& bench, bool) {
  bench.out_stall = 0.4;
  setup(bench, 3, make_cfg(4, 4, hx::k16Qam, 6));
  for (int round = 0; round < 30; ++round) {
    send_jobs(bench, 3, 1, vectors(bench.rng().range(1, 4)));
    bench.run(bench.rng().range(0, 30));
    hx::Cfg cfg = random_cfg(bench.rng(), 4, 4);
    bench.program_set(3, cfg);  // taken or refused, as the model decides
    if (bench.errors()) return;
    bench.drain();
    setup(bench, 3, make_cfg(4, 4, hx::k16Qam, 6));
  }
  bench.drain();
}

void test_sigma_zero(Bench& bench, bool) {
  setup(bench, 0, make_cfg(4, 4, hx::k16Qam, 8));
  setup(bench, 1, make_cfg(8, 8, hx::k256Qam, 10));
  for (int64_t code : {0, 1, 15, 16, 17}) {
    for (uint8_t set : {0, 1}) {
      JobOptions options = vectors(3, 30.0);
      options.sigma2_code = code;
      send_jobs(bench, set, 1, options);
    }
  }
  bench.drain();
}

// very low SNR drives partial distances into saturation
void test_low_snr(Bench& bench, bool) {
  traffic_noise(bench);
  setup(bench, 0, make_cfg(8, 8, hx::k1024Qam, 16));
  setup(bench, 1, make_cfg(4, 4, hx::k256Qam, 12));
  setup(bench, 2, make_cfg(2, 2, hx::k64Qam, 16));
  for (uint8_t set : {0, 1, 2, 0}) {
    send_jobs(bench, set, 1, vectors(4, bench.rng().range(-10, 0)));
  }
  bench.drain();
}

void test_clip_input(Bench& bench, bool) {
  traffic_noise(bench);
  setup(bench, 0, make_cfg(8, 8, hx::k1024Qam, 16));
  setup(bench, 1, make_cfg(2, 4, hx::kQpsk, 4));
  for (uint8_t set : {0, 1}) {
    JobOptions options = vectors(4);
    options.channel = ChannelKind::kFullScale;
    send_jobs(bench, set, 1, options);
    options.channel = ChannelKind::kRayleigh;
    options.clip_vectors = true;
    send_jobs(bench, set, 1, options);
  }
  bench.drain();
}

void test_zero_column(Bench& bench, bool) {
  traffic_noise(bench);
  hx::Cfg cfg = make_cfg(8, 8, hx::k16Qam, 10);
  cfg.k_policy = hx::kKChannel;
  setup(bench, 0, cfg);
  setup(bench, 1, make_cfg(4, 4, hx::k64Qam, 8));
  for (uint8_t set : {0, 1, 0, 1}) {
    JobOptions options = vectors(4, 25.0);
    options.channel = ChannelKind::kZeroColumn;
    send_jobs(bench, set, 1, options);
  }
  bench.drain();
}

void test_reset_mid(Bench& bench, bool) {
  for (int round = 0; round < 3; ++round) {
    traffic_noise(bench);
    setup(bench, 0, random_cfg(bench.rng(), 4, 4));
    setup(bench, 1, random_cfg(bench.rng(), 8, 8));
    for (int job = 0; job < 6; ++job) {
      send_jobs(bench, static_cast<uint8_t>(job % 2), 1, vectors(bench.rng().range(1, 10)));
    }
    bench.run(bench.rng().range(20, 600));
    bench.reset(bench.rng().range(1, 5), true, true);
  }
  setup(bench, 0, random_cfg(bench.rng(), 2, 2));
  send_jobs(bench, 0, 3, vectors(4));
  bench.drain();
}

void test_random(Bench& bench, bool full) {
  traffic_noise(bench);
  for (uint8_t set = 0; set < 8; ++set) {
    const int streams = bench.rng().range(1, 8);
    hx::Cfg cfg = random_cfg(bench.rng(), streams, bench.rng().range(streams, 8));
    cfg.k_policy = static_cast<uint8_t>(bench.rng().range(0, 3));
    cfg.sic_en = bench.rng().chance(0.3);
    setup(bench, set, cfg);
  }
  const int jobs = full ? 200 : 40;
  const uint64_t first_job = bench.sent_jobs();
  for (int job = 0; job < jobs; ++job) {
    JobOptions options = vectors(bench.rng().range(1, 20), bench.rng().range(0, 35));
    if (bench.rng().chance(0.1)) {
      options.fault = static_cast<Fault>(bench.rng().range(1, 8));
      options.extra = bench.rng().range(1, 3);
      options.vectors = std::max(options.vectors, 2);
    }
    send_jobs(bench, static_cast<uint8_t>(bench.rng().range(0, 7)), 1, options);
    if (bench.rng().chance(0.05)) {
      bench.stall_output_at(bench.last_sent_job(), bench.rng().range(50, 500));
    }
  }

  // one more burst at a random job, so that every seed has one
  const uint64_t extra_job = first_job + bench.rng().range(0, jobs - 1);
  bench.stall_output_at(extra_job, bench.rng().range(50, 500));
  bench.drain();
  require_held_bursts(bench);
}

// TEST MODE

// Eight sets of mixed shapes and K policies: 8x8 alone, 4x4, 2x2 and 1x2 in bundles, and 3x3
// and 5x5, whose bundles pass through the engines below the last level
void setup_mixed_sets(Bench& bench) {
  struct Shape {
    int streams;
    int antennas;
    uint8_t policy;
    bool sic;
  };
  const Shape shapes[] = {{8, 8, hx::kKFixed, false},  {8, 8, hx::kKGamma, true},
                          {4, 4, hx::kKMin, false},    {4, 4, hx::kKGamma, true},
                          {2, 2, hx::kKChannel, false}, {1, 2, hx::kKGamma, true},
                          {3, 3, hx::kKMin, true},     {5, 5, hx::kKGamma, false}};
  Rng& rng = bench.rng();
  for (uint8_t set = 0; set < 8; ++set) {
    const Shape& shape = shapes[set];
    hx::Cfg cfg = random_cfg(rng, shape.streams, shape.antennas);
    cfg.k_policy = shape.policy;
    cfg.sic_en = shape.sic;
    cfg.k_low = static_cast<uint8_t>(rng.range(1, 8));
    cfg.k_high = static_cast<uint8_t>(rng.range(cfg.k_low, 16));
    cfg.k_gamma_low = static_cast<uint8_t>(rng.range(4, 16));
    cfg.k_gamma_mid = static_cast<uint8_t>(rng.range(2, cfg.k_gamma_low));
    cfg.k_gamma_high = static_cast<uint8_t>(rng.range(1, cfg.k_gamma_mid));
    setup(bench, set, cfg);
  }
}

// Random jobs over the mixed sets, some with a zero column, a truncation or extra beats
void send_mixed_jobs(Bench& bench, int count) {
  Rng& rng = bench.rng();
  for (int job = 0; job < count; ++job) {
    JobOptions options = vectors(rng.range(1, 20), rng.range(0, 35));
    if (rng.chance(0.15)) options.channel = ChannelKind::kZeroColumn;
    if (rng.chance(0.1)) {
      options.fault = rng.chance(0.5) ? Fault::kTruncated : Fault::kOverlong;
      options.extra = rng.range(1, 3);
      options.vectors = std::max(options.vectors, 2);
    }
    send_jobs(bench, static_cast<uint8_t>(rng.range(0, 7)), 1, options);
  }
}

// Runs until the source has sent everything, holding m_axis_tready low in bursts meanwhile
void run_with_bursts(Bench& bench, int longest) {
  for (int step = 0; step < 1000 && !bench.source_idle() && bench.errors() == 0; ++step) {
    bench.run(static_cast<uint64_t>(bench.rng().range(50, 400)));
    if (bench.rng().chance(0.4)) bench.out_stall_burst = bench.rng().range(1, longest);
  }
}

// Every gated clock runs from before a reset to the end of the traffic
void test_test_mode(Bench& bench, bool full) {
  bench.set_test_en(true);
  bench.reset(4, true);
  traffic_noise(bench);
  setup_mixed_sets(bench);
  send_mixed_jobs(bench, full ? 400 : 96);
  run_with_bursts(bench, 400);
  bench.drain();
}

// test_en changed between bursts while the block is idle, and once while rst_ni is low
void test_test_mode_toggle(Bench& bench, bool full) {
  traffic_noise(bench);
  setup_mixed_sets(bench);
  const int bursts = full ? 32 : 12;
  for (int burst = 0; burst < bursts; ++burst) {
    bench.drain();
    const ApbOutcome status = bench.apb_read(HX_STATUS);
    if (status.prdata & HX_STATUS_BUSY) bench.fail("STATUS.BUSY is set with every job drained");
    bench.run(static_cast<uint64_t>(bench.rng().range(0, 40)));
    if (burst == 0 || bench.rng().chance(0.75)) bench.set_test_en(!bench.test_en());
    bench.run(static_cast<uint64_t>(bench.rng().range(0, 40)));
    send_mixed_jobs(bench, bench.rng().range(3, 6));
    run_with_bursts(bench, 300);
  }

  send_mixed_jobs(bench, 6);
  bench.run(static_cast<uint64_t>(bench.rng().range(20, 600)));
  bench.reset(bench.rng().range(2, 5), true, false, !bench.test_en());
  setup_mixed_sets(bench);
  send_mixed_jobs(bench, 8);
  run_with_bursts(bench, 300);
  bench.drain();
}

constexpr int kSyncEdges = 2;  // reset synchronizer

// Wait states of a read of ID and of a write of IRQ_ENABLE made with no reset before them
struct AccessWaits {
  int read = -1;
  int write = -1;
};

AccessWaits reference_waits(Bench& bench) {
  AccessWaits waits;
  bench.run(8);
  bench.apb_read(HX_ID);
  waits.read = bench.last_apb().waits;
  bench.apb_write(HX_IRQ_ENABLE, static_cast<uint32_t>(bench.rng().range(0, 15)));
  waits.write = bench.last_apb().waits;
  if (waits.read != 0 || waits.write != 0) {
    bench.fail("with test_en " + std::to_string(bench.test_en()) + " and no reset before them, " +
               "a read of ID waited " + std::to_string(waits.read) + " cycles and a write of " +
               "IRQ_ENABLE " + std::to_string(waits.write) + ", where registers have none");
  }
  return waits;
}

// A reset of random length, and a read of ID or a write of IRQ_ENABLE that starts `delay`
// cycles after rst_ni rises (0 through the bench's access-after option). With test_en high at
// the release the internal reset is rst_ni itself, so the access waits as the same access with
// no reset before it does. With test_en low the internal reset lasts the synchronizer's two
// edges longer, and an access that starts within them waits for the rest of them.
void reset_and_access(Bench& bench, const AccessWaits reference[2], int delay,
                      std::optional<bool> test_en_in_reset = std::nullopt) {
  if (bench.errors() && !bench.keep_going()) return;
  Rng& rng = bench.rng();
  if (delay == 0) {
    bench.reset(rng.range(1, 5), true, true, test_en_in_reset);
  } else {
    bench.reset(rng.range(1, 5), false, false, test_en_in_reset);
    bench.run(static_cast<uint64_t>(delay));
    if (rng.chance(0.5)) {
      bench.apb_read(HX_ID);
    } else {
      bench.apb_write(HX_IRQ_ENABLE, static_cast<uint32_t>(rng.range(0, 15)));
    }
  }
  const ApbTiming& access = bench.last_apb();
  const bool high = bench.test_en();
  const int base = access.write ? reference[high].write : reference[high].read;
  const int expected = base + (high ? 0 : std::max(0, kSyncEdges - delay));
  bench.cover().hit(std::string("reset_access_test_en_") + (high ? "1" : "0") + "_delay_" +
                    std::to_string(delay));
  if (access.waits != expected) {
    char text[240];
    std::snprintf(text, sizeof(text),
                  "test_en %d: APB %s of 0x%03x starting %d cycles after rst_ni rose waited %d "
                  "cycles with pready low, expected %d (%d with no reset before it)",
                  high, access.write ? "write" : "read", access.addr, delay, access.waits,
                  expected, base);
    bench.fail(text);
  }
}

// APB accesses in the first cycles after resets released with test_en high and low, each against
// the same access with no reset before it, test_en changed while rst_ni is low both ways, then
// resets in mid-traffic with test_en high, each with a job offered and an access made in the
// first cycle after it, and the traffic after each checked against the model
void test_test_mode_reset(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  AccessWaits reference[2];
  reference[0] = reference_waits(bench);
  bench.set_test_en(true);
  reference[1] = reference_waits(bench);

  // idle resets, test_en high first
  for (int delay : {0, 1, 2, 0}) reset_and_access(bench, reference, delay);
  bench.set_test_en(false);
  for (int delay : {0, 1, 2, 0}) reset_and_access(bench, reference, delay);
  reset_and_access(bench, reference, 0, true);
  reset_and_access(bench, reference, 0, false);
  reset_and_access(bench, reference, 2, true);

  // resets in mid-traffic; the last two lower test_en and raise it again while rst_ni is low
  const int rounds = full ? 12 : 5;
  for (int round = 0; round < rounds && (bench.errors() == 0 || bench.keep_going()); ++round) {
    traffic_noise(bench);
    setup_mixed_sets(bench);
    send_mixed_jobs(bench, rng.range(3, 6));
    run_with_bursts(bench, 300);
    bench.drain();

    send_mixed_jobs(bench, rng.range(6, 12));
    if (round % 2 == 1) bench.out_stall_burst = rng.range(50, 300);
    bench.run(static_cast<uint64_t>(rng.range(20, 600)));
    bench.out_stall_burst = 0;
    JobOptions late = vectors(rng.range(1, 4));
    late.set = static_cast<uint8_t>(rng.range(0, 7));
    bench.send_at_release(bench.job(hx::Cfg{}, late));
    std::optional<bool> change;
    if (round == rounds - 2) change = false;
    if (round == rounds - 1) change = true;
    reset_and_access(bench, reference, 0, change);
  }
  traffic_noise(bench);
  setup_mixed_sets(bench);
  send_mixed_jobs(bench, full ? 24 : 10);
  run_with_bursts(bench, 300);
  bench.drain();
  for (const char* point : {"reset_in_flight_test_en", "apb_first_cycle_after_reset_test_en"}) {
    if (bench.errors() == 0 && bench.cover().hits.count(point) == 0) {
      bench.fail(std::string("test error: no ") + point);
    }
  }
}

// IDLE PERIODS

// Jobs at 8x8 and in bundles, separated by idle gaps of many lengths, some with their vectors
// spread out, and the output held in bursts of many lengths while jobs are in the engines. The
// rotation unit and the level engines then read their arrays after idle periods of every length.
void test_idle_gaps(Bench& bench, bool full) {
  Rng& rng = bench.rng();
  bench.out_stall = 0.1;
  setup(bench, 0, make_cfg(8, 8, hx::k64Qam, 10));
  hx::Cfg gamma = random_cfg(rng, 8, 8);
  gamma.k_policy = hx::kKGamma;
  gamma.sic_en = true;
  setup(bench, 1, gamma);
  setup(bench, 2, random_cfg(rng, 4, 4));
  setup(bench, 3, random_cfg(rng, 2, 2));
  setup(bench, 4, random_cfg(rng, 1, 2));
  hx::Cfg smaller = random_cfg(rng, 4, 8);
  smaller.k_policy = hx::kKMin;
  smaller.sic_en = true;
  setup(bench, 5, smaller);

  const int gaps[] = {1, 2, 3, 4, 5, 6, 8, 11, 16, 23, 32, 64, 100, 250, 600, 1500};
  const int stalls[] = {0, 1, 2, 3, 5, 12, 30, 80, 200, 700};
  const int rounds = full ? 400 : 100;
  for (int round = 0; round < rounds && bench.errors() == 0; ++round) {
    JobOptions options = vectors(rng.range(1, 16), rng.range(10, 30));
    options.set = static_cast<uint8_t>(rng.range(0, 5));
    options.group = static_cast<uint16_t>(rng.next());
    JobSpec spec = bench.job(bench.shadow(options.set), options);
    spec.beats[0].gap_before = gaps[rng.range(0, 15)];
    if (rng.chance(0.5)) {
      const size_t first_vector = spec.beats.size() - static_cast<size_t>(spec.sent_vectors);
      for (size_t beat = first_vector; beat < spec.beats.size(); ++beat) {
        spec.beats[beat].gap_before = rng.chance(0.5) ? 0 : gaps[rng.range(0, 11)];
      }
    }
    bench.send(spec);

    bench.run(static_cast<uint64_t>(rng.range(0, 300)));
    bench.out_stall_burst = stalls[rng.range(0, 9)];
    if (rng.chance(0.15)) {
      bench.drain();
      bench.run(static_cast<uint64_t>(gaps[rng.range(0, 15)]));
    }
  }
  bench.drain();
}

// TARGETS

// Target 1: vectors a cycle at the output over a long run of 16-vector jobs
bool target_throughput(Bench& bench, int streams, int mod, int vectors_total,
                       double cycles_per_vector, const char* name) {
  setup(bench, 0, make_cfg(streams, streams, mod, 10));
  for (int job = 0; job < vectors_total / 16; ++job) send_jobs(bench, 0, 1, vectors(16));
  bench.drain(40ull * vectors_total + 20000);
  const auto& timing = bench.vector_timing();
  if (timing.size() < 2) {
    return measure(target_name(bench, name), 0.0, "of target rate", ">=", 0.95);
  }
  const double span = static_cast<double>(timing.back().out_first - timing.front().out_first);
  const double rate = (timing.size() - 1) * cycles_per_vector / span;
  return measure(target_name(bench, name), rate, "of target rate", ">=", 0.95);
}

// Input beats a cycle over the whole run, from the first header to the last vector's last beat.
// The header is recorded in the cycle after s_axis takes it, hence the extra cycle.
void report_input_rate(Bench& bench, int streams, const char* name) {
  const auto& jobs = bench.job_timing();
  const auto& timing = bench.vector_timing();
  if (jobs.empty() || timing.empty()) return;
  const int job_beats = 2 + streams + 16 * (1 + prior_beats(bench.shadow(0)));
  const double span = static_cast<double>(timing.back().in_cycle - jobs.front().header_cycle + 2);
  std::printf("MEASURE %s %.3f input beats a cycle, %d a job (reported)\n",
              target_name(bench, name).c_str(), jobs.size() * job_beats / span, job_beats);
}

void test_perf_t1_8x8(Bench& bench, bool full) {
  if (!target_throughput(bench, 8, hx::k16Qam, full ? 10000 : 1024, 10.0, "target1_8x8")) {
    bench.fail("target 1 at 8x8 missed");
  }
}

void test_perf_t1_4x4(Bench& bench, bool full) {
  if (!target_throughput(bench, 4, hx::k16Qam, full ? 10000 : 1024, 5.0, "target1_4x4")) {
    bench.fail("target 1 at 4x4 missed");
  }
}

// 1024-QAM takes the most prior beats a vector, so the input is nearest its limit
void test_perf_t1_8x8_1024(Bench& bench, bool full) {
  const bool met =
      target_throughput(bench, 8, hx::k1024Qam, full ? 10000 : 1024, 10.0, "target1_8x8_1024");
  report_input_rate(bench, 8, "target1_8x8_1024_input");
  if (!met) bench.fail("target 1 at 8x8 1024-QAM missed");
}

void test_perf_t1_4x4_1024(Bench& bench, bool full) {
  const bool met =
      target_throughput(bench, 4, hx::k1024Qam, full ? 10000 : 1024, 5.0, "target1_4x4_1024");
  report_input_rate(bench, 4, "target1_4x4_1024_input");
  if (!met) bench.fail("target 1 at 4x4 1024-QAM missed");
}

// Target 2: first LLR within 240 cycles of the vector's input beat, or of its last prior beat in
// a prior job, context resident
void target_latency(Bench& bench, bool full, int mod, const std::string& name) {
  setup(bench, 0, make_cfg(8, 8, mod, 10));
  const int jobs = full ? 20 : 4;
  uint64_t first_after_idle = 0;
  uint64_t resident = 0;
  for (int job = 0; job < jobs; ++job) {
    // the whole packet after an idle period, so the first vector waits for preprocessing
    size_t before = bench.vector_timing().size();
    send_jobs(bench, 0, 1, vectors(8));
    bench.drain();
    if (bench.vector_timing().size() <= before) return;
    const VectorTiming& first = bench.vector_timing()[before];
    first_after_idle = std::max(first_after_idle, first.out_first - first.in_cycle);

    // vectors held back until the context is resident, each alone in the pipeline
    JobSpec spec = bench.job(bench.shadow(0), vectors(8));
    spec.beats[spec.vector_beat[0]].gap_before = 2000;
    for (size_t vector = 1; vector < spec.vector_beat.size(); ++vector) {
      spec.beats[spec.vector_beat[vector]].gap_before = 400;
    }
    before = bench.vector_timing().size();
    bench.send(spec);
    bench.drain();
    const auto& timing = bench.vector_timing();
    for (size_t index = before; index < timing.size(); ++index) {
      resident = std::max(resident, timing[index].out_first - timing[index].in_cycle);
    }
  }
  std::printf("MEASURE %s %llu cycles (reported, no target)\n",
              target_name(bench, name + "_first_after_idle").c_str(),
              static_cast<unsigned long long>(first_after_idle));
  if (!measure(target_name(bench, name + "_resident"), static_cast<double>(resident), "cycles",
               "<=", 240.0)) {
    bench.fail("target 2 missed");
  }
}

void test_perf_t2_latency(Bench& bench, bool full) {
  target_latency(bench, full, hx::k16Qam, "target2");
}

void test_perf_t2_8x8_1024(Bench& bench, bool full) {
  target_latency(bench, full, hx::k1024Qam, "target2_8x8_1024");
}

// Target 4: bubble cycles per set switch against runs that stay on one set
uint64_t run_span(Bench& bench, const std::vector<uint8_t>& sets) {
  const size_t before = bench.job_timing().size();
  for (uint8_t set : sets) send_jobs(bench, set, 1, vectors(16));
  bench.drain();
  const auto& jobs = bench.job_timing();
  return jobs.back().status_cycle - jobs[before].header_cycle;
}

void test_perf_t4_switch(Bench& bench, bool full) {
  struct Pair {
    hx::Cfg a;
    hx::Cfg b;
    const char* name;
  };
  const Pair pairs[] = {
      {make_cfg(8, 8, hx::k16Qam, 10), make_cfg(8, 8, hx::k64Qam, 10), "8x8"},
      {make_cfg(4, 4, hx::k16Qam, 10), make_cfg(4, 4, hx::kQpsk, 10), "4x4"},
      {make_cfg(2, 2, hx::k16Qam, 10), make_cfg(2, 2, hx::k64Qam, 10), "2x2"},
      {make_cfg(1, 2, hx::kQpsk, 10), make_cfg(1, 2, hx::k16Qam, 10), "1x2"},
      {make_cfg(8, 8, hx::k1024Qam, 10), make_cfg(1, 2, hx::kQpsk, 10), "8x8_1024_to_1x2_qpsk"},
  };
  const int jobs = full ? 24 : 8;
  double worst = 0.0;
  for (const Pair& pair : pairs) {
    setup(bench, 0, pair.a);
    setup(bench, 1, pair.b);
    const uint64_t same_a = run_span(bench, std::vector<uint8_t>(jobs, 0));
    const uint64_t same_b = run_span(bench, std::vector<uint8_t>(jobs, 1));
    std::vector<uint8_t> alternating;
    for (int job = 0; job < jobs; ++job) alternating.push_back(static_cast<uint8_t>(job % 2));
    const uint64_t mixed = run_span(bench, alternating);
    const double cost = (static_cast<double>(mixed) - 0.5 * (same_a + same_b)) / (jobs - 1);
    std::printf("MEASURE %s %.2f bubble cycles per switch (reported)\n",
                target_name(bench, std::string("target4_") + pair.name).c_str(), cost);
    worst = std::max(worst, cost);
  }
  if (!measure(target_name(bench, "target4_worst"), worst, "bubble cycles per switch", "<=",
               16.0)) {
    bench.fail("target 4 missed");
  }
}

}  // namespace

const std::map<std::string, TestFunction>& tests() {
  static const std::map<std::string, TestFunction> table = {
      {"smoke", test_smoke},
      {"regs", test_regs},
      {"regs_traffic", test_regs_traffic},
      {"in_enable", test_in_enable},
      {"shapes", test_shapes},
      {"kfixed", test_kfixed},
      {"kpolicy", test_kpolicy},
      {"joblen", test_joblen},
      {"noise_free", test_noise_free},
      {"errors", test_errors},
      {"truncated_switch", test_truncated_switch},
      {"malformed_mid", test_malformed_mid},
      {"reconfig", test_reconfig},
      {"commit_race", test_commit_race},
      {"commit_header", test_commit_header},
      {"sigma_zero", test_sigma_zero},
      {"low_snr", test_low_snr},
      {"clip_input", test_clip_input},
      {"zero_column", test_zero_column},
      {"reset_mid", test_reset_mid},
      {"random", test_random},
      {"test_mode", test_test_mode},
      {"test_mode_toggle", test_test_mode_toggle},
      {"test_mode_reset", test_test_mode_reset},
      {"idle_gaps", test_idle_gaps},
      {"case_bias", test_case_bias},
      {"case_pass_through", test_case_pass_through},
      {"case_zero_column", test_case_zero_column},
      {"case_backlog", test_case_backlog},
      {"case_backlog_full", test_case_backlog_full},
      {"slot_switch_dense", test_slot_switch_dense},
      {"slot_reuse", test_slot_reuse},
      {"reset_then_switch", test_reset_then_switch},
      {"qual_shapes", test_qual_shapes},
      {"qual_alternate", test_qual_alternate},
      {"qual_stall", test_qual_stall},
      {"qual_least_z", test_qual_least_z},
      {"qual_busy", test_qual_busy},
      {"qual_reset", test_qual_reset},
      {"qual_idle", test_qual_idle},
      {"prior_shapes", test_prior_shapes},
      {"prior_alternate", test_prior_alternate},
      {"prior_zero", test_prior_zero},
      {"prior_tlast", test_prior_tlast},
      {"prior_full_buffer", test_prior_full_buffer},
      {"prior_reset", test_prior_reset},
      {"prior_report", test_prior_report},
      {"prior_regs", test_prior_regs},
      {"prior_saturate", test_prior_saturate},
      {"prior_test_mode", test_prior_test_mode},
      {"perf_t1_8x8", test_perf_t1_8x8},
      {"perf_t1_4x4", test_perf_t1_4x4},
      {"perf_t2_latency", test_perf_t2_latency},
      {"perf_t4_switch", test_perf_t4_switch},
      {"perf_t1_8x8_1024", test_perf_t1_8x8_1024},
      {"perf_t1_4x4_1024", test_perf_t1_4x4_1024},
      {"perf_t2_8x8_1024", test_perf_t2_8x8_1024},
  };
  return table;
}

}  // namespace tb
