// ============================================================================
// tests_loops.cpp : loop transients, overflow and plan checker cases
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "helpers.h"
#include "link.h"
#include "regmap.h"
#include "scoreboard.h"
#include "settings.h"
#include "sir_channel.h"
#include "sir_demod_regs.h"
#include "sir_refmodel.h"
#include "tests.h"

namespace tb {
namespace {

using sir::CarrierParams;
using sir::ChannelParams;
using sir::FrameRecord;

constexpr double kRate = 50e6;
constexpr double kFrequency = 31.25e6;

// 17 x STEP <= R x 2^27 at R = 2, the fastest STEP inside the plan
constexpr uint32_t kInPlanStep = (2u << 27) / 17;

// ----------------------------------------------------------------------------
// Reacquire after a long outage with a timing move
// ----------------------------------------------------------------------------
// QPSK and 8PSK frames in turn at 50 Msym/s and 20 dB, MISS 0 and HOLD 100,
// in track. The carrier is absent from 100 symbols before the SOF of frame 5
// for 1,000 to 1,060 symbols, so it returns inside frame 5's data with a new
// phase and its timing moved by 0.45 to 0.5 symbol. The missed SOF takes it
// to reacquire. Every frame delivered from frame 6 on must have its hard
// decisions within the bound at 20 dB, and a right frame must follow.
constexpr int kOutageFrames = 12;
constexpr int kOutageFrame = 5;
constexpr long kGoneBefore = 100;

struct Outage {
  long length = 1000;  // symbols
  double jump = 0.5;   // symbols
  uint64_t seed = 1;
};

std::string describe(const Outage &o) {
  return format("outage %ld symbols, timing move %.3f, seed %llu", o.length, o.jump, (unsigned long long)o.seed);
}

std::string outage_run(const std::string &name, const Outage &o) {
  ChannelParams params;
  params.carriers.push_back(
      qpsk_stream(kOutageFrames, kRate, kFrequency, 0.001, 0.3 + 0.1 * double(o.seed % 17), o.seed));
  CarrierParams &c = params.carriers[0];
  for (size_t n = 0; n < c.frames.size(); ++n) c.frames[n].fields.modulation = n % 2 ? sir::k8psk : sir::kQpsk;
  c.default_frame = c.frames.back();
  const long gone = frame_start(c, kOutageFrame) - kGoneBefore;
  c.absent.push_back({symbol_seconds(c, double(gone)), symbol_seconds(c, double(o.length))});
  c.return_timing = o.jump;
  params.esn0_db = 20;
  params.seed = o.seed * 31 + 7;
  sir::Channel channel(params);

  CarrierSettings s = settings_for(c);
  s.miss_limit = 0;
  s.hold_timer = 100;
  const uint64_t outage = symbol_clock(c, double(gone));
  const uint64_t back = symbol_clock(c, double(gone + o.length));
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, kOutageFrames))) + 20000;
  Bench bench(name + " " + describe(o), kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);

  StateLog trail;
  while (bench.cycle() < outage) {
    bench.run(std::min(kPollClocks, outage - bench.cycle()));
    trail.add(bench.cycle(), state_of(bench, 0));
  }
  if (trail.last() != kTrack)
    return "FAIL " + format("test setup: carrier in %s at the outage, track expected", state_name(trail.last()));
  const uint32_t missed = read_counter(bench, 0, Counter::kSofMiss);
  while (bench.cycle() < clocks) {
    bench.run(std::min(kPollClocks, clocks - bench.cycle()));
    trail.add(bench.cycle(), state_of(bench, 0));
  }
  const uint32_t missed_now = read_counter(bench, 0, Counter::kSofMiss) - missed;
  const uint64_t reacquire = trail.first(kReacquire, outage);
  const uint64_t relocked = reacquire ? trail.first(kFrameLock, reacquire) : 0;
  std::printf("  %s\n  outage at clock %llu, return at clock %llu, reacquire read at %llu, frame lock at %llu\n",
              describe(o).c_str(), (unsigned long long)outage, (unsigned long long)back,
              (unsigned long long)reacquire, (unsigned long long)relocked);
  std::printf("  states:%s, SOF_MISS +%u\n", trail.describe(outage).c_str(), missed_now);
  std::printf("  frames on the stream (index@clock(beats)):%s\n", stream_line(board, 0, channel.carrier(0)).c_str());
  if (!reacquire || !missed_now)
    return "FAIL test setup: no SOF_MISS and reacquire after the outage, the case was not reached";

  std::vector<std::string> failures;
  int good = 0, found = -1, frame_errors = 0;
  for (const FrameRecord &r : channel.carrier(0).frames()) {
    if (r.index <= kOutageFrame) continue;
    const OutFrame *f = delivered(board, 0, r);
    if (!f) continue;
    if (found < 0) found = r.index;
    const int before = bench.errors();
    const FrameCheck check = check_alone(bench, 0, r, *f, params.esn0_db, false);
    frame_errors += bench.errors() - before;
    const bool right = check.errors == 0 && check.result.bit_errors <= check.result.bound;
    good += right;
    const std::string seen =
        format("%ld of %ld LLR signs wrong (bound %ld)", check.result.bit_errors, check.result.bits, check.result.bound) +
        (check.first_wrong >= 0 ? format(" in data symbols %ld to %ld", check.first_wrong, check.last_wrong)
                                : std::string()) +
        format(", slip %d, lostlock %d", int(f->slip), int(f->lock_lost));
    std::printf("  frame %d (%s), delivered from clock %llu: %s%s\n", r.index,
                r.spec.fields.modulation == sir::k8psk ? "8PSK" : "QPSK", (unsigned long long)f->first_cycle,
                seen.c_str(), right ? "" : ", WRONG");
    if (!right)
      failures.push_back(format("frame %d (%s%s) delivered wrong, ", r.index,
                                      r.spec.fields.modulation == sir::k8psk ? "8PSK" : "QPSK",
                                      r.index == found ? ", first after the return" : "") +
                         seen);
  }
  if (!good) failures.push_back("no frame after the outage was delivered right");
  if (bench.errors() > frame_errors) failures.push_back("stream: " + bench.first_error());
  print_carrier_status(bench, 0);
  return case_result(failures);
}

void outage_cases(const std::string &name, const std::vector<Outage> &cases) {
  std::vector<std::string> names;
  std::vector<std::function<std::string()>> jobs;
  for (const Outage &o : cases) {
    names.push_back(describe(o));
    jobs.push_back([name, o] { return outage_run(name, o); });
  }
  run_cases(names, jobs);
}

std::vector<Outage> outage_sweep(const std::vector<uint64_t> &seeds) {
  std::vector<Outage> cases;
  for (uint64_t seed : seeds) {
    Outage o;
    o.seed = seed;
    o.length = 1000 + long(seed * 7 % 61);
    o.jump = 0.45 + 0.05 * double(seed * 13 % 11) / 10;
    cases.push_back(o);
  }
  return cases;
}

Register reacquire_timing_move("top_loops_reacquire_timing_move", [] {
  outage_cases("top_loops_reacquire_timing_move", outage_sweep({3829, 3807, 3823, 3836, 3848, 3810}));
});

Register reacquire_timing_move_sweep(
    "top_loops_reacquire_timing_move_sweep",
    [] {
      std::vector<uint64_t> seeds;
      for (uint64_t seed = 3801; seed <= 3860; ++seed) seeds.push_back(seed);
      outage_cases("top_loops_reacquire_timing_move_sweep", outage_sweep(seeds));
    },
    true);

// five seeds of the sweep
Register reacquire_timing_move_seeds("top_loops_reacquire_timing_move_seeds", [] {
  outage_cases("top_loops_reacquire_timing_move_seeds", outage_sweep({3802, 3815, 3825, 3845, 3849}));
});

// ----------------------------------------------------------------------------
// No overflow inside the plan at THRESH 0
// ----------------------------------------------------------------------------
// One QPSK carrier at 50 Msym/s, R 2, SPSFRAC 32 and STEP 15790320, the
// largest STEP inside the plan, with frames of 32 blocks at 13 dB and
// THRESH 0. The run ends 3,000 symbols past the SOF of frame 1. Past the
// 1024 clocks after the restart OVF must not count and the OVF event must
// stay clear.
constexpr int kLongLength = 31;
constexpr long kPastSof = 3000;
constexpr uint64_t kRestartExempt = 1100;

std::string overflow_run(const std::string &name, uint64_t seed) {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(3, kRate, kFrequency, 0.001, 0.3 + 0.1 * double(seed % 17), seed, kLongLength));
  params.esn0_db = 13;
  params.seed = seed * 31 + 7;
  sir::Channel channel(params);
  CarrierParams &c = params.carriers[0];
  CarrierSettings s;
  {
    ThresholdScope scope(0);
    s = settings_for(c);
  }
  s.timing_step = kInPlanStep;
  if (s.ratio != 2 || s.sps_frac != 32 || s.sof_threshold != 0)
    return format("FAIL test setup: R %d, SPSFRAC %d, THRESH %d, 2, 32 and 0 expected", s.ratio, s.sps_frac,
                  s.sof_threshold);
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, 1) + kPastSof));
  Bench bench(name + format(" seed %llu", (unsigned long long)seed), kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);

  // the 1024 clocks after the restart are exempt
  bench.run(kRestartExempt);
  const uint32_t exempt = read_counter(bench, 0, Counter::kOverflow);
  bench.write(SIR_RF_INT_STATUS, SIR_RF_EVT_OVF_MASK);
  bench.write(SIR_RF_CAR_ADDR(0u, SIR_RF_STICKY), SIR_RF_EVT_OVF_MASK);

  StateTrace trace{bench};
  uint64_t first_overflow = 0;
  while (bench.cycle() < clocks) {
    bench.run(std::min(kPollClocks, clocks - bench.cycle()));
    trace(state_of(bench, 0));
    if (!first_overflow && read_counter(bench, 0, Counter::kOverflow) != exempt) first_overflow = bench.cycle();
  }
  const uint32_t overflows = read_counter(bench, 0, Counter::kOverflow) - exempt;
  const uint32_t event = bench.read(SIR_RF_INT_STATUS) & SIR_RF_EVT_OVF_MASK;
  const uint32_t sticky = bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_STICKY)) & SIR_RF_EVT_OVF_MASK;
  std::printf("  STEP %u, THRESH %d, OVF %u in the exempt clocks after the restart, %u after", s.timing_step,
              s.sof_threshold, exempt, overflows);
  std::printf(" (first read at clock %llu), OVF event %u, STICKY.OVF %u, HDR_FAIL %u\n",
              (unsigned long long)first_overflow, event ? 1u : 0u,
              sticky ? 1u : 0u, read_counter(bench, 0, Counter::kHeaderFail));
  print_carrier_status(bench, 0);
  std::vector<std::string> failures;
  if (overflows || event || sticky)
    failures.push_back(format("carrier within the plan overflowed, OVF %u, first read at clock %llu, OVF event %u",
                              overflows, (unsigned long long)first_overflow, event ? 1u : 0u));
  if (bench.errors()) failures.push_back("stream: " + bench.first_error());
  return case_result(failures);
}

void overflow_cases(const std::string &name, const std::vector<uint64_t> &seeds) {
  std::vector<std::string> names;
  std::vector<std::function<std::string()>> jobs;
  for (uint64_t seed : seeds) {
    names.push_back(format("seed %llu", (unsigned long long)seed));
    jobs.push_back([name, seed] { return overflow_run(name, seed); });
  }
  run_cases(names, jobs);
}

Register in_plan_thresh0("top_loops_in_plan_thresh0_no_overflow", [] {
  overflow_cases("top_loops_in_plan_thresh0_no_overflow", {2801, 2811, 2821, 2831});
});

Register in_plan_thresh0_sweep(
    "top_loops_in_plan_thresh0_no_overflow_sweep",
    [] {
      std::vector<uint64_t> seeds;
      for (uint64_t seed = 2801; seed < 2801 + 24 * 10; seed += 10) seeds.push_back(seed);
      overflow_cases("top_loops_in_plan_thresh0_no_overflow_sweep", seeds);
    },
    true);

// ----------------------------------------------------------------------------
// Out-of-plan carrier beside an in-plan one
// ----------------------------------------------------------------------------
// Carrier B at R 2, SPSFRAC 0 and STEP 1.001 to 1.003 x 2^24 passes the
// plan check outside the plan, with a signal at the rate that its STEP
// gives (53.2 Msym/s), beside carrier A at 40 Msym/s, both at 22 dB. The run
// must end without an assertion, and A must deliver its frames.
constexpr int kPlanFrames = 9;
constexpr double kRateA = 40e6;

std::string plan_run(const std::string &name, double step_ratio, uint64_t seed) {
  const uint32_t step = uint32_t(std::lround(step_ratio * double(1u << 24)));
  const double rate_b = sir::kSampleRate / 4 * double(step) / double(1u << 25);
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kPlanFrames, kRateA, 70e6, 0.001, 0.3 + 0.1 * double(seed % 17), seed));
  params.carriers.push_back(qpsk_stream(kPlanFrames + 2, rate_b, -80e6, 0.001, 1.1, seed + 1));
  params.esn0_db = 22;
  params.seed = seed * 31 + 7;
  sir::Channel channel(params);
  const CarrierParams &a = params.carriers[0];
  std::vector<CarrierSettings> s = settings_for(params);
  s[1].ratio = 2;
  s[1].sps_frac = 0;
  s[1].shift = 0;
  s[1].timing_step = step;
  const uint64_t samples = symbol_clock(a, double(frame_start(a, kPlanFrames)));
  const uint64_t drain = drain_clocks(kRateA);
  Bench bench(name + format(" STEP %u seed %llu", step, (unsigned long long)seed), kRandSeed, samples + drain + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s, true);
  std::printf("  carrier A: R %d, SPSFRAC %d, STEP %u; carrier B: R %d, SPSFRAC %d, STEP %u (%.4f x 2^24), %.3f Msym/s\n",
              s[0].ratio, s[0].sps_frac, s[0].timing_step, s[1].ratio, s[1].sps_frac, s[1].timing_step,
              double(step) / double(1u << 24), rate_b / 1e6);
  StateTrace trace{bench};
  while (bench.cycle() < samples) {
    bench.run(std::min(kPollClocks, samples - bench.cycle()));
    trace(state_of(bench, 0));
  }
  bench.set_sample_enable(false);
  bench.run(drain);

  CheckOptions o = link_options(params.esn0_db, 2);
  o.required = finished(channel.carrier(0), double(drain) / 2 * kRateA / sir::kSampleRate).size();
  const CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  std::printf("  carrier A frames (index@clock(beats)):%s\n", stream_line(board, 0, channel.carrier(0)).c_str());
  std::printf("  carrier A: %d frames checked, %ld bit errors in %ld bits (bound %ld)\n", r.frames_checked, r.bit_errors,
              r.bits, r.bound);
  print_carrier_status(bench, 0);
  print_carrier_status(bench, 1);
  std::vector<std::string> failures;
  const uint32_t overflow = read_counter(bench, 0, Counter::kOverflow);
  if (overflow) failures.push_back(format("carrier A: OVF %u", overflow));
  if (bench.errors()) failures.push_back(bench.first_error());
  return case_result(failures);
}

Register out_of_plan_budget("top_loops_out_of_plan_beside_in_plan", [] {
  std::vector<std::string> names;
  std::vector<std::function<std::string()>> jobs;
  for (double ratio : {1.001, 1.002, 1.003}) {
    const uint64_t seed = 5101;
    names.push_back(format("STEP %.3f x 2^24, seed %llu", ratio, (unsigned long long)seed));
    jobs.push_back([ratio, seed] { return plan_run("top_loops_out_of_plan_beside_in_plan", ratio, seed); });
  }
  run_cases(names, jobs);
});

// ----------------------------------------------------------------------------
// Frequency offload with the offset in the loop
// ----------------------------------------------------------------------------
// QPSK and 8PSK frames in turn at 50 Msym/s and 20 dB, offset 2.4% of the
// symbol rate. CTRL.STEER_EN is cleared for 100 to 3,000 samples at a time,
// with 100 to 3,000 samples set between, until the carrier is read in frame
// lock, and set from then on. A run in which FREQ_OFFSET then holds less
// than half of the offset has dropped the confirming retune, so carrier
// recovery carries the offset and the offloads that follow are large. No
// LLR sign of a delivered frame may be wrong.
constexpr int kOffloadFrames = 10;
constexpr double kOffset = 0.024;

std::string offload_run(const std::string &name, int offload, uint64_t seed) {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kOffloadFrames, kRate, kFrequency, kOffset, 0.3 + 0.1 * double(seed % 17), seed));
  CarrierParams &c = params.carriers[0];
  for (size_t n = 0; n < c.frames.size(); ++n) c.frames[n].fields.modulation = n % 2 ? sir::k8psk : sir::kQpsk;
  c.default_frame = c.frames.back();
  params.esn0_db = 20;
  params.seed = seed * 31 + 7;
  sir::Channel channel(params);
  CarrierSettings s = settings_for(c);
  s.offload = offload;
  const uint64_t samples = symbol_clock(c, double(frame_start(c, kOffloadFrames)));
  const uint64_t drain = drain_clocks(kRate);
  Bench bench(name + format(" FOFF %d seed %llu", offload, (unsigned long long)seed), kRandSeed,
              samples + drain + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);

  // steering windows until frame lock
  std::mt19937_64 rng(seed);
  std::uniform_int_distribution<uint64_t> span(100, 3000);
  StateTrace trace{bench};
  std::string windows;
  bool steering = true;
  uint64_t next = bench.cycle() + span(rng), poll = bench.cycle() + kPollClocks;
  while (bench.cycle() < samples && (!steering || !trace.locked)) {
    const uint64_t to = std::min(next, poll);
    if (to > bench.cycle()) bench.run(to - bench.cycle());
    if (bench.cycle() >= poll) {
      trace(state_of(bench, 0));
      poll = bench.cycle() + kPollClocks;
    }
    if (bench.cycle() >= next) {
      if (!steering || !trace.locked) {
        steering = !steering;
        set_steering(bench, steering);
        windows += format(steering ? "-%llu" : " %llu", (unsigned long long)bench.cycle());
      }
      next = bench.cycle() + span(rng);
    }
  }
  if (!steering) set_steering(bench, true);
  const int32_t steered = int32_t(read_loop_status(bench, 0).freq_offset);
  const double steered_hz = double(steered) * sir::kSampleRate / 4294967296.0;
  std::printf("  FOFF %d, steering cleared over clocks%s, frame lock read at %llu, FREQ_OFFSET %d (%.0f Hz of %.0f Hz)"
              " at clock %llu\n",
              offload, windows.c_str(), (unsigned long long)trace.locked, steered, steered_hz, c.freq_offset,
              (unsigned long long)bench.cycle());
  if (!trace.locked) return "FAIL test setup: never read in frame lock while steering was toggled";
  if (std::fabs(steered_hz) >= c.freq_offset / 2)
    return "FAIL " + format("test setup: FREQ_OFFSET holds %.0f Hz of the %.0f Hz offset at frame lock, the "
                                  "confirming retune was taken and the case was not reached",
                                  steered_hz, c.freq_offset);

  // offloads seen as changes of FREQ_OFFSET
  std::string moves;
  int32_t last = steered;
  int offloads = 0;
  while (bench.cycle() < samples) {
    bench.run(std::min(kPollClocks, samples - bench.cycle()));
    const int32_t now = int32_t(read_loop_status(bench, 0).freq_offset);
    if (now != last) {
      moves += format(" %+d@%llu", now - last, (unsigned long long)bench.cycle());
      ++offloads;
    }
    last = now;
  }
  bench.set_sample_enable(false);
  bench.run(drain);
  std::printf("  FREQ_OFFSET moves (NCO units@clock):%s\n", moves.empty() ? " none" : moves.c_str());
  std::printf("  frames on the stream (index@clock(beats)):%s\n", stream_line(board, 0, channel.carrier(0)).c_str());
  if (!offloads) return "FAIL test setup: no offload after frame lock, the case was not reached";

  std::vector<std::string> failures;
  int checked = 0, frame_errors = 0;
  for (const FrameRecord &r : channel.carrier(0).frames()) {
    const OutFrame *f = delivered(board, 0, r);
    if (!f) continue;
    const int before = bench.errors();
    const FrameCheck check = check_alone(bench, 0, r, *f, params.esn0_db, true);
    frame_errors += bench.errors() - before;
    ++checked;
    const char *mod = r.spec.fields.modulation == sir::k8psk ? "8PSK" : "QPSK";
    std::printf("  frame %d (%s) from clock %llu: %ld of %ld LLR signs wrong", r.index, mod,
                (unsigned long long)f->first_cycle, check.result.bit_errors, check.result.bits);
    if (check.first_wrong >= 0) std::printf(", data symbols %ld to %ld", check.first_wrong, check.last_wrong);
    std::printf("\n");
    if (check.result.bit_errors || check.errors)
      failures.push_back(format("frame %d (%s) delivered with %ld of %ld LLR signs wrong", r.index, mod,
                                      check.result.bit_errors, check.result.bits) +
                         (check.first_wrong >= 0 ? format(" in data symbols %ld to %ld", check.first_wrong,
                                                          check.last_wrong)
                                                 : std::string()) +
                         (check.errors ? ", " + bench.first_error() : std::string()));
  }
  if (checked < 3) failures.push_back(format("%d frames delivered, at least 3 expected", checked));
  if (bench.errors() > frame_errors) failures.push_back("stream: " + bench.first_error());
  print_carrier_status(bench, 0);
  return case_result(failures);
}

void offload_cases(const std::string &name, int offload, const std::vector<uint64_t> &seeds) {
  std::vector<std::string> names;
  std::vector<std::function<std::string()>> jobs;
  for (uint64_t seed : seeds) {
    names.push_back(format("FOFF %d, seed %llu", offload, (unsigned long long)seed));
    jobs.push_back([name, offload, seed] { return offload_run(name, offload, seed); });
  }
  run_cases(names, jobs);
}

Register offload_transient("top_loops_offload_transient", [] {
  offload_cases("top_loops_offload_transient", 4, {6121, 6122, 6123, 6112});
});

Register offload_transient_foff9("top_loops_offload_transient_foff9", [] {
  offload_cases("top_loops_offload_transient_foff9", 9, {6121, 6122, 6123, 6112});
});

}  // namespace
}  // namespace tb
