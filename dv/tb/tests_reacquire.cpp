// ============================================================================
// tests_reacquire.cpp : frames delivered from reacquire after an outage
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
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

// ----------------------------------------------------------------------------
// Outage case
// ----------------------------------------------------------------------------
// QPSK and 8PSK frames in turn at 50 Msym/s, MISS 0 and HOLD 100. The
// carrier is absent from 100 symbols before the SOF of frame 5 to 150
// symbols after it and returns with a new phase, its timing moved by jump
// symbols. The missed SOF takes it to reacquire, where the next SOF is
// found. Every frame delivered after the outage must be right, its hard
// decisions within the bound at its Es/N0, or not be delivered, and the
// carrier must deliver a right frame again before the run ends.
constexpr double kRate = 50e6;
constexpr double kFrequency = 31.25e6;
constexpr int kFrames = 12;
constexpr int kOutageFrame = 5;
constexpr long kGoneBefore = 100;
constexpr long kGoneSymbols = 250;
constexpr int kMissLimit = 0;
constexpr int kHoldTimer = 100;
constexpr uint64_t kTailClocks = 20000;

struct Outage {
  double jump = 0;  // symbols
  double rms = 500;
  double esn0_db = 20;
  int rolloff = 3;  // code, 0.35
  uint64_t seed = 1;
};

std::string describe(const Outage &o) {
  return format("jump %.2f, rms %.0f, %.0f dB, roll-off %.2f, seed %llu", o.jump, o.rms, o.esn0_db,
                sir::rolloff_value(o.rolloff), (unsigned long long)o.seed);
}

// ----------------------------------------------------------------------------
// Loop status while the frames leave
// ----------------------------------------------------------------------------
struct LoopRead {
  uint64_t clock = 0;
  uint32_t state = 0;
  LoopStatus loop;
  uint32_t eq_main = 0;
};

LoopRead read_loop(Bench &bench) {
  LoopRead r;
  r.state = state_of(bench, 0);
  r.loop = read_loop_status(bench, 0);
  r.eq_main = bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_EQ_MAIN)) & 7;
  r.clock = bench.cycle();
  return r;
}

std::string loop_during(const std::vector<LoopRead> &reads, uint64_t from, uint64_t to) {
  std::string mains;
  int count = 0;
  double rate = 0, noise = 0;
  for (const LoopRead &r : reads) {
    if (r.clock < from || r.clock > to) continue;
    const std::string main = std::to_string(r.eq_main);
    if (mains.find(main) == std::string::npos) mains += (mains.empty() ? "" : "/") + main;
    rate += double(int32_t(r.loop.rate_corr));
    noise += double(r.loop.noise_var & 0xffff);
    ++count;
  }
  if (!count) return "no loop read";
  return format("EQ_MAIN %s, RATE_CORR %.0f, NOISE_VAR %.0f", mains, rate / count, noise / count);
}

// ----------------------------------------------------------------------------
// One run
// ----------------------------------------------------------------------------
// Returns "pass", or one line for each failing frame or rule
std::string outage_run(const std::string &name, const Outage &o) {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kFrames, kRate, kFrequency, 0.001, 0.7 + 0.37 * double(o.seed), 4100 + o.seed));
  CarrierParams &c = params.carriers[0];
  c.rolloff = o.rolloff;
  for (size_t n = 0; n < c.frames.size(); ++n) c.frames[n].fields.modulation = n % 2 ? sir::k8psk : sir::kQpsk;
  c.default_frame = c.frames.back();
  const long gone = frame_start(c, kOutageFrame) - kGoneBefore;
  c.absent.push_back({symbol_seconds(c, double(gone)), symbol_seconds(c, double(kGoneSymbols))});
  c.return_timing = o.jump;
  params.esn0_db = o.esn0_db;
  params.total_rms = o.rms;
  params.seed = 4200 + o.seed;
  sir::Channel channel(params);

  CarrierSettings s = settings_for(c);
  s.miss_limit = kMissLimit;
  s.hold_timer = kHoldTimer;
  const uint64_t outage = symbol_clock(c, double(gone));
  const uint64_t back = symbol_clock(c, double(gone + kGoneSymbols));
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, kFrames))) + kTailClocks;
  Bench bench(name + " " + describe(o), kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);

  // states to the outage, then states and loop reads to the end
  StateLog trail;
  while (bench.cycle() < outage) {
    bench.run(std::min(kPollClocks, outage - bench.cycle()));
    trail.add(bench.cycle(), state_of(bench, 0));
  }
  std::vector<std::string> failures;
  if (trail.last() != kTrack)
    return "FAIL " + format("test setup: carrier in %s at the outage, track expected", state_name(trail.last()));
  const uint32_t missed = read_counter(bench, 0, Counter::kSofMiss);
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
  std::vector<LoopRead> reads;
  while (bench.cycle() < clocks) {
    bench.run(std::min(kPollClocks, clocks - bench.cycle()));
    reads.push_back(read_loop(bench));
    trail.add(reads.back().clock, reads.back().state);
  }
  const uint32_t missed_now = read_counter(bench, 0, Counter::kSofMiss) - missed;
  const uint32_t failed_now = read_counter(bench, 0, Counter::kHeaderFail) - failed;
  const uint64_t reacquire = trail.first(kReacquire, outage);
  const uint64_t relocked = reacquire ? trail.first(kFrameLock, reacquire) : 0;
  std::printf("  %s\n  outage at clock %llu, return at clock %llu, reacquire read at %llu, frame lock at %llu\n",
              describe(o).c_str(), (unsigned long long)outage, (unsigned long long)back,
              (unsigned long long)reacquire, (unsigned long long)relocked);
  std::printf("  states:%s, SOF_MISS +%u, HDR_FAIL +%u\n", trail.describe(outage).c_str(), missed_now, failed_now);
  if (!reacquire || !missed_now)
    return "FAIL test setup: no SOF_MISS and reacquire after the outage, the case was not reached";

  std::printf("  frames on the stream (index@clock(beats)):%s\n", stream_line(board, 0, channel.carrier(0)).c_str());

  // each delivered frame after the outage alone against the model
  int good = 0, found = -1;
  int frame_errors = 0;
  for (const FrameRecord &r : channel.carrier(0).frames()) {
    if (r.index <= kOutageFrame) continue;
    const OutFrame *f = delivered(board, 0, r);
    if (!f) continue;
    if (found < 0) found = r.index;

    const FrameCheck check = check_alone(bench, 0, r, *f, o.esn0_db, false);
    const CarrierResult &result = check.result;
    frame_errors += check.errors;
    const bool right = check.errors == 0 && result.bit_errors <= result.bound;
    good += right;

    int lostlock_beat = -1;
    for (size_t b = 0; b < f->beats.size() && lostlock_beat < 0; ++b)
      if (sir::unpack_tuser(f->beats[b].user).lock_lost) lostlock_beat = int(b);
    double magnitude = 0;
    for (int llr : f->llrs) magnitude += std::abs(llr);
    if (!f->llrs.empty()) magnitude /= double(f->llrs.size());
    const uint64_t sof_end = symbol_clock(c, double(r.first_symbol + sir::kSofLen));
    const std::string seen =
        format("%ld of %ld LLR signs wrong (bound %ld), mean |LLR| %.1f, lostlock %s, slip %d, equalizer range %d, ",
               result.bit_errors, result.bits, result.bound, magnitude,
               lostlock_beat < 0 ? std::string("none") : format("from beat %d", lostlock_beat), int(f->slip),
               int(f->eq_range)) +
        loop_during(reads, f->first_cycle, f->last_cycle);
    std::printf("  frame %d (%s), SOF sent to clock %llu, delivered from clock %llu: %s%s\n", r.index,
                r.spec.fields.modulation == sir::k8psk ? "8PSK" : "QPSK", (unsigned long long)sof_end,
                (unsigned long long)f->first_cycle, seen.c_str(), right ? "" : ", WRONG");
    if (!right)
      failures.push_back(format("frame %d (%s%s) delivered wrong, model %ld bits with at most %ld errors, seen ", r.index,
                                r.spec.fields.modulation == sir::k8psk ? "8PSK" : "QPSK",
                                r.index == found ? ", first after the return" : "", result.bits, result.bound) +
                         seen +
                         format(", return at clock %llu, frame lock read at %llu, SOF sent to clock %llu",
                                (unsigned long long)back, (unsigned long long)relocked, (unsigned long long)sof_end));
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

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// timing moved by a quarter, a half and three quarters of a symbol
Register timing_jump("top_impair_reacquire_timing_jump", [] {
  std::vector<Outage> cases;
  for (double jump : {0.25, 0.5, 0.75})
    for (uint64_t seed : {1, 2}) {
      Outage o;
      o.jump = jump;
      o.seed = seed;
      cases.push_back(o);
    }
  outage_cases("top_impair_reacquire_timing_jump", cases);
});

// no timing jump, at input levels of 150 to 1000 LSB rms
Register levels("top_impair_reacquire_levels", [] {
  std::vector<Outage> cases;
  for (double rms : {150.0, 250.0, 500.0, 1000.0})
    for (uint64_t seed : {11, 12}) {
      Outage o;
      o.rms = rms;
      o.seed = seed;
      cases.push_back(o);
    }
  outage_cases("top_impair_reacquire_levels", cases);
});

// Timing jumps and levels at roll-off 0.35 and 20 and 30 dB, and at
// roll-off 0.05 and 20 dB, 96 runs
struct SweepPoint {
  int rolloff;
  double esn0_db;
};

Register sweep(
    "top_impair_reacquire_sweep",
    [] {
      std::vector<Outage> cases;
      for (const SweepPoint &point : {SweepPoint{3, 20}, SweepPoint{3, 30}, SweepPoint{0, 20}})
        for (double jump : {0.0, 0.25, 0.5, 0.75})
          for (double rms : {150.0, 250.0, 500.0, 1000.0})
            for (uint64_t seed : {21, 22}) {
              Outage o;
              o.jump = jump;
              o.rms = rms;
              o.esn0_db = point.esn0_db;
              o.rolloff = point.rolloff;
              o.seed = seed;
              cases.push_back(o);
            }
      outage_cases("top_impair_reacquire_sweep", cases);
    },
    true);

}  // namespace
}  // namespace tb
