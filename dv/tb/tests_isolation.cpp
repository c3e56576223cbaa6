// ============================================================================
// tests_isolation.cpp : carrier isolation at header waits, clipped reacquire
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include <unistd.h>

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
using sir::FrameSpec;

constexpr double kRate = 50e6;
constexpr uint64_t kDrain = 40000 + uint64_t(200 * sir::kSampleRate / kRate);

// ----------------------------------------------------------------------------
// Carrier A and its neighbour
// ----------------------------------------------------------------------------
// Carrier A is the carrier of top_header_wait_sample_gaps: 50 Msym/s, QPSK,
// roll-off 0.10, 22 dB, frames of length field 0. Frame 0 carries two SOF
// copies with refused headers, which give free detections in acquire ahead
// of the confirming SOF. The neighbour slot is tuned 131 MHz below A. In the
// first feed A is alone on the input, with the samples of that test, and the
// neighbour slot sees noise. In the second a QPSK signal at 50 Msym/s and
// roll-off 0.35 lies there, so the neighbour detects and decodes headers.
// The feed is the same in the runs that are compared.
struct Feed {
  const char *name;
  uint64_t seed;
  int frames;
  bool neighbour_signal;
};

constexpr Feed kFeeds[2] = {{"feed 1", 3801, 5, false}, {"feed 2", 4101, 6, true}};
constexpr int kCopies[2] = {458, 928};
constexpr double kNeighbourFrequency = -100e6;
constexpr int kNeighbourLead = kLeadIn + 40;
constexpr int kSubject = 0;
constexpr int kNeighbour = 1;
constexpr int kCredit = 32;
// Samples start at this clock in every run, after the bring-up of both slots
constexpr uint64_t kFeedStart = 400;
constexpr uint64_t kGuardSpacing = 1100;  // above the 1029 clocks between held restart pulses

CarrierParams carrier_of(int frames, int rolloff, double frequency, uint64_t seed) {
  CarrierParams c;
  c.symbol_rate = kRate;
  c.frequency = frequency;
  c.rolloff = rolloff;
  c.freq_offset = 0.001 * kRate;
  c.phase = 0.3 + 0.1 * double(seed % 17);
  c.seed = seed;
  number_frames(c, frames, sir::kQpsk);
  return c;
}

ChannelParams isolation_channel(const Feed &feed) {
  ChannelParams params;
  params.carriers.push_back(carrier_of(feed.frames, 1, 31.25e6, feed.seed));
  params.carriers[0].frames[0].sof_copies = {kCopies[0], kCopies[1]};
  if (feed.neighbour_signal) {
    params.carriers.push_back(carrier_of(feed.frames + 1, 3, kNeighbourFrequency, feed.seed + 1));
    params.carriers[1].frames.front().gap_before = kNeighbourLead;
  }
  params.esn0_db = 22;
  params.seed = feed.seed * 31 + 7;
  return params;
}

uint64_t sample_clocks(const CarrierParams &c) {
  double symbols = 0;
  for (const FrameSpec &f : c.frames) symbols += f.gap_before + sir::frame_symbols(f.fields);
  return uint64_t(symbols * sir::kSampleRate / c.symbol_rate);
}

// Input clocks of the last symbol of every SOF that A sends, the two copies
// in frame 0 included, the confirming SOF of frame 1 first
std::vector<uint64_t> sof_end_clocks(const CarrierParams &c) {
  std::vector<long> ends;
  for (int n = 1; n < int(c.frames.size()); ++n) ends.push_back(frame_start(c, n) + sir::kSofLen);
  const long data = frame_start(c, 0) + sir::kSofLen + sir::kHdrLen;
  for (int k = int(c.frames[0].sof_copies.size()) - 1; k >= 0; --k)
    ends.push_back(data + c.frames[0].sof_copies[size_t(k)] + sir::kSofLen);
  ends.push_back(frame_start(c, 0) + sir::kSofLen);
  std::vector<uint64_t> clocks;
  for (long end : ends) clocks.push_back(kFeedStart + symbol_clock(c, double(end)));
  return clocks;
}

CarrierSettings neighbour_plan() {
  CarrierParams c = carrier_of(1, 3, kNeighbourFrequency, 1);
  CarrierSettings s = settings_for(c);
  s.credit = kCredit;
  return s;
}

CarrierSettings subject_plan(const ChannelParams &params) {
  CarrierSettings s = settings_for(params.carriers[0]);
  s.credit = kCredit;
  return s;
}

// ----------------------------------------------------------------------------
// One run of A, with or without its neighbour slot
// ----------------------------------------------------------------------------
struct Neighbour {
  std::string name;
  int feed = 0;
  bool enabled = false;
  CarrierSettings settings;
  bool restarts = false;  // restarted near A's SOFs
  long offset = 0;        // clocks from the end of each SOF on the input
};

// The confirming SOF of frame 1 comes first, then the later frames and the
// free detections of frame 0. A restart within the guard of one already
// planned is left out, so that no restart is held.
std::vector<uint64_t> plan_restarts(const CarrierParams &c, long offset) {
  std::vector<uint64_t> planned;
  for (uint64_t clock : sof_end_clocks(c)) {
    const uint64_t at = uint64_t(long(clock) + offset);
    bool clear = at > 2 * kGuardSpacing;
    for (uint64_t other : planned) clear &= at >= other + kGuardSpacing || other >= at + kGuardSpacing;
    if (clear) planned.push_back(at);
  }
  std::sort(planned.begin(), planned.end());
  if (planned.size() < 4) throw TestFailure(format("test setup: %zu restarts planned at offset %ld", planned.size(), offset));
  return planned;
}

struct IsolationRun {
  std::vector<Beat> beats;  // carrier A's
  long header_fail = 0;
  long overflow = 0;
  long neighbour_overflow = 0;
  long state = 0;
  long frames = 0;
  std::vector<uint64_t> pulses;
};

std::string pack_run(const Bench &bench, const IsolationRun &run) {
  const std::string counters =
      format("C %ld %ld %ld %ld %ld", run.header_fail, run.overflow, run.neighbour_overflow, run.state, run.frames);
  return result_text(bench, {}, {counters}, run.beats);
}

// returns the child's failure, empty when it passed
std::string unpack_run(const ChildResult &child, IsolationRun *run) {
  bool counters = false;
  auto record = [&](const std::string &line) -> std::string {
    counters = line.rfind("C ", 0) == 0 &&
               std::sscanf(line.c_str(), "C %ld %ld %ld %ld %ld", &run->header_fail, &run->overflow,
                           &run->neighbour_overflow, &run->state, &run->frames) == 5;
    return counters ? "" : "unparsed counter line from a child run";
  };
  std::string failure;
  const std::string unread = read_result(child, record, &run->beats, &failure);
  if (!unread.empty()) return unread;
  if (!counters) return "child run returned no counters";
  return failure;
}

std::string run_isolation(const std::string &test, const Neighbour &neighbour, bool expect_overflow) {
  const ChannelParams params = isolation_channel(kFeeds[neighbour.feed]);
  sir::Channel channel(params);
  const CarrierParams &c = params.carriers[0];
  const uint64_t samples = sample_clocks(c);
  const std::string name = test + " " + neighbour.name;
  Bench bench(name, kRandSeed, kFeedStart + samples + kDrain + 60000);
  IsolationRun run;
  Scoreboard board(bench);
  bench.sink().on_beat = [&](const Beat &beat) {
    board.on_beat(beat);
    if ((beat.dest & 15) == kSubject) run.beats.push_back(beat);
  };

  // bring-up with no sample, steering off
  bench.set_channel(&channel);
  bench.set_sample_enable(false);
  bench.reset(8);
  bench.run(16);
  set_steering(bench, false);
  if (!configure_carrier(bench, kSubject, subject_plan(params))) bench.error("restart of carrier A refused");
  if (neighbour.enabled && !configure_carrier(bench, kNeighbour, neighbour.settings))
    bench.error("restart of the neighbour slot refused");
  if (bench.cycle() >= kFeedStart) throw TestFailure("test setup: bring-up ends after the feed start");
  bench.run(kFeedStart - bench.cycle());
  bench.set_sample_enable(true);

  // restarts of the neighbour at their planned clocks
  const std::vector<uint64_t> planned = neighbour.restarts ? plan_restarts(c, neighbour.offset) : std::vector<uint64_t>();
  for (uint64_t at : planned) {
    if (at > bench.cycle()) bench.run(at - bench.cycle());
    const ApbResult r =
        bench.access(true, SIR_RF_RESTART, (uint32_t(kNeighbour) << SIR_RF_RESTART_CAR_LSB) | SIR_RF_RESTART_GO_MASK);
    if (r.slverr) bench.error(format("restart of the neighbour slot at clock %llu refused", (unsigned long long)at));
    run.pulses.push_back(bench.cycle() - 1);
  }
  const uint64_t stop = kFeedStart + samples;
  if (bench.cycle() >= stop) throw TestFailure("test setup: restarts run past the end of the feed");
  bench.run(stop - bench.cycle());
  bench.set_sample_enable(false);
  bench.run(kDrain);

  // A against the model
  CheckOptions o = link_options(params.esn0_db, 2);
  o.required = finished(channel.carrier(0), double(kDrain) / 2 * kRate / sir::kSampleRate).size();
  const CarrierResult r = board.check_carrier(kSubject, channel.carrier(0).frames(), o);
  print_carrier_status(bench, kSubject);
  if (neighbour.enabled) print_carrier_status(bench, kNeighbour);
  run.frames = r.frames_checked;
  run.header_fail = read_counter(bench, kSubject, Counter::kHeaderFail);
  run.overflow = read_counter(bench, kSubject, Counter::kOverflow);
  run.neighbour_overflow = read_counter(bench, kNeighbour, Counter::kOverflow);
  run.state = state_of(bench, kSubject);
  if (run.overflow) bench.error(format("carrier A: OVF counter %ld", run.overflow));
  if (expect_overflow && !run.neighbour_overflow)
    bench.error("test setup: the out-of-plan slot never overflowed, so the case was not reached");

  std::string pulses;
  for (uint64_t p : run.pulses) pulses += format(" %llu", (unsigned long long)p);
  std::printf("  %s: %zu beats of A, %ld frames checked (%ld bit errors in %ld bits, bound %ld), HDR_FAIL %ld, "
              "A in %s, neighbour OVF %ld, restart pulses:%s\n",
              neighbour.name.c_str(), run.beats.size(), run.frames, r.bit_errors, r.bits, r.bound, run.header_fail,
              state_name(uint32_t(run.state)), run.neighbour_overflow, pulses.empty() ? " none" : pulses.c_str());
  bench.sink().on_beat = nullptr;
  return pack_run(bench, run);
}

std::string compare_streams(const IsolationRun &alone, const IsolationRun &beside) {
  const size_t n = std::min(alone.beats.size(), beside.beats.size());
  long frame = -1, in_frame = 0;
  for (size_t i = 0; i < n; ++i) {
    const Beat &a = alone.beats[i], &b = beside.beats[i];
    if (sir::unpack_tuser(a.user).sof) {
      ++frame;
      in_frame = 0;
    }
    if (a.data != b.data || a.user != b.user || a.last != b.last || a.dest != b.dest)
      return format("beat %zu (frame %ld of the stream, beat %ld) differs, alone/beside: data %016llx/%016llx "
                    "tuser %08x/%08x tlast %d/%d tdest %d/%d",
                    i, frame, in_frame, (unsigned long long)a.data, (unsigned long long)b.data, a.user, b.user,
                    int(a.last), int(b.last), a.dest, b.dest);
    ++in_frame;
  }
  if (alone.header_fail != beside.header_fail)
    return format("HDR_FAIL %ld alone, %ld beside", alone.header_fail, beside.header_fail);
  if (alone.beats.size() != beside.beats.size())
    return format("%zu beats alone, %zu beside", alone.beats.size(), beside.beats.size());
  return "";
}

// Runs A alone and beside every neighbour of each feed in child runs, then
// compares A's beats and HDR_FAIL of each beside run with the alone run of
// its feed
void run_comparison(const std::string &test, const std::vector<Neighbour> &neighbours, bool expect_overflow) {
  std::vector<Neighbour> runs_planned;
  for (int f = 0; f < 2; ++f) {
    Neighbour alone;
    alone.name = std::string(kFeeds[f].name) + " alone";
    alone.feed = f;
    runs_planned.push_back(alone);
    for (Neighbour n : neighbours) {
      n.feed = f;
      n.name = std::string(kFeeds[f].name) + " " + n.name;
      runs_planned.push_back(n);
    }
  }
  std::vector<std::function<std::string()>> jobs;
  for (const Neighbour &n : runs_planned)
    jobs.push_back([test, n, expect_overflow] { return run_isolation(test, n, n.enabled && expect_overflow); });
  const std::vector<ChildResult> children = run_children(jobs);

  std::vector<IsolationRun> runs(children.size());
  std::vector<std::string> failures;
  for (size_t k = 0; k < children.size(); ++k) {
    std::printf("%s", children[k].log.c_str());
    const std::string failure = unpack_run(children[k], &runs[k]);
    if (!failure.empty()) failures.push_back(runs_planned[k].name + " run: " + failure);
  }
  size_t alone = 0;
  for (size_t k = 0; k < runs.size(); ++k) {
    const Neighbour &n = runs_planned[k];
    if (!n.enabled) {
      alone = k;
      if (runs[k].beats.empty()) failures.push_back(n.name + ": no beat of A delivered, so nothing was compared");
      continue;
    }
    const std::string diff = compare_streams(runs[alone], runs[k]);
    std::printf("  %s: %s\n", n.name.c_str(), diff.empty() ? "A's beats and HDR_FAIL as alone" : diff.c_str());
    if (!diff.empty()) failures.push_back("carrier A, " + n.name + ": " + diff);
  }
  if (!failures.empty()) {
    for (const std::string &f : failures) std::printf("  failure: %s\n", f.c_str());
    throw TestFailure(std::to_string(failures.size()) + " errors, first: " + failures.front());
  }
}

// ----------------------------------------------------------------------------
// Neighbour restarted near A's header waits
// ----------------------------------------------------------------------------
// The neighbour slot is restarted at a fixed offset from the input clock of
// each of A's SOFs, as far as the guard allows. The variant without further
// restarts shows the neighbour's traffic alone.
constexpr const char *kRestartTest = "top_isolation_restart_near_headers";
constexpr long kRestartOffsets[] = {-200, 0, 200, 400, 600, 800};

Register restart_near_headers(kRestartTest, [] {
  for (const Feed &feed : kFeeds) {
    std::string listed;
    for (uint64_t clock : sof_end_clocks(isolation_channel(feed).carriers[0]))
      listed += format(" %llu", (unsigned long long)clock);
    std::printf("  %s: A's SOFs end at input clocks%s\n", feed.name, listed.c_str());
  }
  std::vector<Neighbour> neighbours;
  Neighbour quiet;
  quiet.name = "beside B, no further restart";
  quiet.enabled = true;
  quiet.settings = neighbour_plan();
  neighbours.push_back(quiet);
  for (long offset : kRestartOffsets) {
    Neighbour n = quiet;
    n.name = format("beside B, restarts %+ld clocks from A's SOFs", offset);
    n.restarts = true;
    n.offset = offset;
    neighbours.push_back(n);
  }
  run_comparison(kRestartTest, neighbours, false);
});

// ----------------------------------------------------------------------------
// Neighbour outside the plan, overflowing
// ----------------------------------------------------------------------------
// The slot passes the plan check at R 2 and SPSFRAC 32 but has a STEP past
// 2^24, so the timing unit gives it symbols faster than issue takes them and
// its symbol queue overflows. The first variant has the largest STEP and the
// longest header timeout, the second 1.5 x 2^24.
constexpr const char *kOverflowTest = "top_isolation_out_of_plan_overflow";

Register out_of_plan_overflow(kOverflowTest, [] {
  std::vector<Neighbour> neighbours;
  Neighbour fastest;
  fastest.name = "beside C, STEP 0x3ffffff";
  fastest.enabled = true;
  fastest.settings = neighbour_plan();
  fastest.settings.timing_step = (1u << 26) - 1;
  fastest.settings.header_timeout = 65535;
  neighbours.push_back(fastest);
  Neighbour fast = fastest;
  fast.name = "beside C, STEP 0x1800000";
  fast.settings = neighbour_plan();
  fast.settings.timing_step = 3u << 23;
  neighbours.push_back(fast);
  run_comparison(kOverflowTest, neighbours, true);
});

// ----------------------------------------------------------------------------
// Clipping burst over a header found in reacquire
// ----------------------------------------------------------------------------
// One QPSK carrier at 50 Msym/s and 20 dB, MISS 0 and HOLD 100, in track by
// frame 4. Frame 4's SOF is lost, either to an outage from 100 symbols before
// it to 150 after it (the carrier returns with a new phase) or to a fade of
// 25 dB, so the carrier goes to reacquire and finds frame 5's SOF there. A
// 5 us full-scale burst with the saturation flag on every sample starts at a
// swept symbol of frame 5's header. No frame with a header that was never
// sent may be delivered. Every other delivered frame must match the model,
// and frame 5, if delivered, must be whole and carry the saturation flag.
constexpr int kClipFrames = 8;
constexpr int kMissFrame = 4;
constexpr int kHitFrame = 5;
constexpr double kBurstSeconds = 5e-6;
constexpr double kClipEsN0 = 20;
constexpr uint64_t kClipSeed = 4301;
constexpr uint64_t kClipDrain = 20000;

struct ClipTrial {
  int index = 0;
  uint64_t seed = 0;
  int offset = 0;  // header symbol at which the burst starts
  bool outage = false;
  bool gate = false;  // off from 10 symbols before the lost SOF to 40 after it
};

std::string trial_name(const ClipTrial &t) {
  return format("trial %d (seed %llu, %s, burst from header symbol %d)", t.index, (unsigned long long)t.seed,
                t.gate ? "gate" : t.outage ? "outage" : "faded SOF", t.offset);
}

// one delivered frame against the model on a scoreboard of its own
bool frame_right(Bench &bench, const OutFrame &out, const FrameRecord &sent) {
  const FrameCheck check = check_alone(bench, 0, sent, out, kClipEsN0, false);
  const CarrierResult &r = check.result;
  if (out.sat) bench.error(format("frame %d: saturation flag set, no burst in the frame", sent.index));
  std::printf("    frame %d: %ld of %ld LLR signs wrong, bound %ld%s%s\n", sent.index, r.bit_errors, r.bits, r.bound,
              out.slip ? ", slip" : "", out.lock_lost ? ", lostlock" : "");
  return check.errors == 0 && !out.sat;
}

// Returns "<pass|fail> <outcome>\t<detail>", the outcome one of: failed (the
// hit header raised HDR_FAIL and no frame 5 left), decoded (frame 5 left with
// its own header), false (a header never sent left), unreached
std::string clip_trial(const std::string &test, const ClipTrial &t) {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kClipFrames, kRate, 31.25e6, 0.001, 0.5 + 0.37 * double(t.index % 11), t.seed));
  CarrierParams &c = params.carriers[0];
  const long miss = frame_start(c, kMissFrame);
  if (t.gate) c.absent.push_back({symbol_seconds(c, double(miss - 10)), symbol_seconds(c, 50)});
  else if (t.outage) c.absent.push_back({symbol_seconds(c, double(miss - 100)), symbol_seconds(c, 250)});
  else c.fades.push_back({symbol_seconds(c, double(miss)), symbol_seconds(c, sir::kSofLen), -25});
  const long burst_symbol = frame_start(c, kHitFrame) + sir::kSofLen + t.offset;
  params.clips.push_back({symbol_seconds(c, double(burst_symbol)), kBurstSeconds});
  params.clip_flag_all = true;
  params.esn0_db = kClipEsN0;
  params.seed = t.seed * 31 + 3;
  sir::Channel channel(params);

  CarrierSettings s = settings_for(c);
  s.miss_limit = 0;
  s.hold_timer = 100;
  const uint64_t miss_clock = symbol_clock(c, double(miss));
  const uint64_t burst = symbol_clock(c, double(burst_symbol));
  const uint64_t header_done = symbol_clock(c, double(frame_start(c, kHitFrame) + sir::kSofLen + sir::kHdrLen)) + 3000;
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, kHitFrame + 2))) + kClipDrain;
  Bench bench(test + " " + trial_name(t), kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);

  StateLog trail;
  auto poll = [&](uint64_t until) {
    while (bench.cycle() < until) {
      bench.run(std::min(kPollClocks, until - bench.cycle()));
      trail.add(bench.cycle(), state_of(bench, 0));
    }
  };
  poll(miss_clock);
  const uint32_t at_miss = trail.last();
  poll(burst);
  const uint32_t at_burst = trail.last();
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
  poll(header_done);
  const uint32_t hit_failed = read_counter(bench, 0, Counter::kHeaderFail) - failed;
  poll(clocks);
  std::printf("  %s: states:%s, HDR_FAIL +%u over frame %d's header\n", trial_name(t).c_str(),
              trail.describe(miss_clock - 2 * kPollClocks).c_str(), hit_failed, kHitFrame);

  bool reached = true;
  if (at_miss != kTrack) {
    bench.error(format("test setup: carrier in %s at frame %d's SOF, track expected", state_name(at_miss), kMissFrame));
    reached = false;
  }
  if (at_burst != kReacquire) {
    bench.error(format("test setup: carrier in %s at the burst, reacquire expected", state_name(at_burst)));
    reached = false;
  }

  // headers never sent
  bool false_frame = false;
  for (const OutFrame &f : board.frames(0))
    if (frame_of(channel.carrier(0).frames(), f.first.header) < 0) {
      false_frame = true;
      bench.error(format("frame with header 0x%05x, never sent, delivered at clock %llu (%zu beats, sat %d, %s)",
                         f.first.header, (unsigned long long)f.first_cycle, f.beats.size(), int(f.sat),
                         f.closed ? "closed" : "open"));
    }

  // every delivered frame of a header that was sent
  bool hit_delivered = false;
  int good_after = 0;
  for (const FrameRecord &r : channel.carrier(0).frames()) {
    if (r.index > kHitFrame + 1) break;
    const OutFrame *f = delivered(board, 0, r);
    if (!f) continue;
    if (r.index == kHitFrame) {
      hit_delivered = true;
      const sir::ExpectedFrame e = sir::predict(r);
      std::printf("    frame %d under the burst: %zu beats (model %d), sat %d, truncated %d\n", r.index, f->beats.size(),
                  e.beats, int(f->sat), int(f->truncated));
      if (f->truncated || long(f->beats.size()) != e.beats || !f->sat)
        bench.error(format("frame %d under the burst delivered with %zu beats (model %d), truncated %d, sat %d", r.index,
                           f->beats.size(), e.beats, int(f->truncated), int(f->sat)));
      continue;
    }
    // the outage cuts the tail of the frame ahead of the lost SOF
    if ((t.outage || t.gate) && r.index == kMissFrame - 1) continue;
    if (frame_right(bench, *f, r) && r.index > kHitFrame) ++good_after;
  }
  if (!good_after) bench.error(format("no frame after frame %d delivered right", kHitFrame));

  const char *outcome = !reached ? "unreached" : false_frame ? "false" : hit_delivered ? "decoded" : "failed";
  const std::string verdict = bench.errors() ? "fail" : "pass";
  std::string detail = trial_name(t) + format(", HDR_FAIL +%u, frame %d %s", hit_failed, kHitFrame,
                                              hit_delivered ? "delivered" : "not delivered");
  if (bench.errors()) detail += ": " + bench.first_error();
  return verdict + " " + outcome + "\t" + detail;
}

void run_clip_sweep(const std::string &test, const std::vector<ClipTrial> &trials) {
  // Each child writes its verdict line to the test log as it ends, through a
  // copy of the log descriptor taken before the children redirect stdout.
  std::printf("  %zu trials, %d at a time\n", trials.size(), runner_settings().jobs);
  std::fflush(stdout);
  const int progress = dup(fileno(stdout));
  std::vector<std::function<std::string()>> jobs;
  for (const ClipTrial &t : trials)
    jobs.push_back([test, t, progress] {
      const std::string result = clip_trial(test, t);
      const std::string line = "  ended: " + result + "\n";
      if (progress >= 0 && write(progress, line.data(), line.size()) < 0) std::perror("trial progress line");
      return result;
    });
  const std::vector<ChildResult> children = run_children(jobs);
  if (progress >= 0) close(progress);

  size_t failed = 0;
  long outcomes[4] = {0, 0, 0, 0};
  const char *names[4] = {"failed", "decoded", "false", "unreached"};
  std::string first, seeds;
  for (size_t n = 0; n < children.size(); ++n) {
    const std::string &result = children[n].result;
    char verdict[8] = "", outcome[16] = "";
    const size_t tab = result.find('\t');
    const bool parsed = tab != std::string::npos && std::sscanf(result.c_str(), "%7s %15s", verdict, outcome) == 2;
    const std::string detail = parsed ? result.substr(tab + 1) : trial_name(trials[n]) + ": " + result;
    for (int k = 0; k < 4; ++k) outcomes[k] += parsed && std::string(outcome) == names[k];
    std::printf("  %s: %s\n", parsed ? verdict : "fail", detail.c_str());
    if (parsed && std::string(verdict) == "pass") continue;
    ++failed;
    seeds += format(" %d", trials[n].index);
    if (first.empty()) first = detail;
    std::printf("%s", children[n].log.c_str());
  }
  std::printf("  result: %s: %zu of %zu trials passed; hit header failed in %ld, decoded to its own word in %ld, "
              "to a word never sent in %ld, case not reached in %ld\n",
              test.c_str(), trials.size() - failed, trials.size(), outcomes[0], outcomes[1], outcomes[2], outcomes[3]);
  std::printf("  result: failing trials:%s\n", seeds.empty() ? " none" : seeds.c_str());
  if (failed) throw TestFailure(format("%zu of %zu trials failed, first: ", failed, trials.size()) + first);
}

std::vector<ClipTrial> clip_trials(const std::vector<int> &offsets, int seeds) {
  std::vector<ClipTrial> trials;
  for (int k = 0; k < seeds; ++k)
    for (int offset : offsets) {
      ClipTrial t;
      t.index = int(trials.size());
      t.seed = kClipSeed + 10 * uint64_t(t.index);
      t.offset = offset;
      t.outage = (t.index & 1) != 0;
      trials.push_back(t);
    }
  return trials;
}

Register clip_in_header_reacquire("top_impair_clip_in_header_reacquire", [] {
  run_clip_sweep("top_impair_clip_in_header_reacquire", clip_trials({0, 6, 12, 18, 24, 30, 35}, 1));
});

// Every start symbol of the header with four seeds, 144 trials of about
// 87,000 clocks each
Register clip_in_header_reacquire_sweep(
    "top_impair_clip_in_header_reacquire_sweep",
    [] {
      std::vector<int> offsets;
      for (int n = 0; n < sir::kHdrLen; ++n) offsets.push_back(n);
      run_clip_sweep("top_impair_clip_in_header_reacquire_sweep", clip_trials(offsets, 4));
    },
    true);

// Trials 25, 27, 94, 99 and 133 of the sweep, whose clipped headers decoded
// to words never sent
Register clip_in_header_reacquire_words("top_impair_clip_in_header_reacquire_words", [] {
  std::vector<int> offsets;
  for (int n = 0; n < sir::kHdrLen; ++n) offsets.push_back(n);
  const std::vector<ClipTrial> sweep = clip_trials(offsets, 4);
  std::vector<ClipTrial> trials;
  for (int index : {25, 27, 94, 99, 133}) trials.push_back(sweep[size_t(index)]);
  run_clip_sweep("top_impair_clip_in_header_reacquire_words", trials);
});

// The SOF of frame 4 lost to a gate from 10 symbols before it to 40 after
// it, trials 25 and 60 of 72 (every header symbol, two seeds), whose
// clipped headers decoded to words never sent
Register clip_in_header_reacquire_gate("top_impair_clip_in_header_reacquire_gate", [] {
  std::vector<int> offsets;
  for (int n = 0; n < sir::kHdrLen; ++n) offsets.push_back(n);
  const std::vector<ClipTrial> sweep = clip_trials(offsets, 2);
  std::vector<ClipTrial> trials;
  for (int index : {25, 60}) {
    trials.push_back(sweep[size_t(index)]);
    trials.back().gate = true;
  }
  run_clip_sweep("top_impair_clip_in_header_reacquire_gate", trials);
});

}  // namespace
}  // namespace tb
