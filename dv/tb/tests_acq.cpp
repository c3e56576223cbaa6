// ============================================================================
// tests_acq.cpp : acquisition, retune and noise-only search tests
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <sstream>
#include <string>
#include <vector>

#include <unistd.h>

#include "bench.h"
#include "header_status.h"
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

constexpr int kHeaderEnd = sir::kSofLen + sir::kHdrLen;
constexpr int kPlainFrame = kHeaderEnd + sir::kBlockLen;
constexpr double kAcqEsn0 = 4;

// ----------------------------------------------------------------------------
// Carrier and bring-up
// ----------------------------------------------------------------------------
struct Source {
  double rate = 50e6;
  double frequency = 31.25e6;
  double offset = 0.001;  // share of the symbol rate
  int modulation = sir::kQpsk;
  int rolloff = 3;
  int frames = 6;
  int gap = kLeadIn;
  int first_stream = 0;
  double phase = 0.3;
  double timing = 0;
  double clock_ppm = 0;
  uint64_t seed = 1;
};

CarrierParams carrier_for(const Source &s) {
  CarrierParams c;
  c.symbol_rate = s.rate;
  c.frequency = s.frequency;
  c.rolloff = s.rolloff;
  c.freq_offset = s.offset * s.rate;
  c.phase = s.phase;
  c.timing_offset = s.timing;
  c.clock_ppm = s.clock_ppm;
  c.seed = s.seed;
  for (int n = 0; n < s.frames; ++n) {
    FrameSpec f;
    f.fields.modulation = s.modulation;
    f.fields.code = (n >> 7) & 7;
    f.fields.stream = (s.first_stream + n) & 127;
    c.frames.push_back(f);
  }
  c.frames.front().gap_before = s.gap;
  c.default_frame = c.frames.back();
  c.default_frame.fields.stream = 127;
  return c;
}

// The slot is tuned to the placement, so the offset under test is left to acquisition
CarrierSettings slot_for(const Source &s, int carriers) {
  CarrierPlan plan;
  plan.symbol_rate = s.rate;
  plan.frequency = s.frequency;
  plan.rolloff = s.rolloff;
  plan.carriers = carriers;
  plan.frame_symbols = kPlainFrame;
  return compute_settings(plan);
}

// Steering offset read through the loop status snapshot, as a share of the symbol rate
double steering_share(Bench &bench, int carrier, double rate) {
  const int32_t value = int32_t(bench.read(SIR_RF_LOOP_ADDR(uint32_t(carrier), SIR_RF_FREQ_OFFSET)));
  return double(value) * sir::kSampleRate / 4294967296.0 / rate;
}

void expect_steering(Bench &bench, int carrier, double rate, double expected, const char *when) {
  constexpr double kTolerance = 0.005;
  const double seen = steering_share(bench, carrier, rate);
  std::printf("  carrier %d %s: FREQ_OFFSET is %+.4f of the symbol rate, expected %+.4f\n", carrier, when, seen,
              expected);
  if (std::fabs(seen - expected) > kTolerance)
    bench.error(format("carrier %.0f: FREQ_OFFSET %+.4f of the symbol rate, expected %+.4f", carrier, seen, expected) +
                " " + when);
}

CarrierResult check(Bench &bench, Scoreboard &board, int carrier, sir::CarrierSource &source, double rate,
                    double esn0_db, int min_frames) {
  CheckOptions o;
  o.esn0_db = esn0_db;
  o.min_frames = min_frames;
  o.required = finished(source, latency_symbols(rate)).size();
  CarrierResult r = board.check_carrier(carrier, source.frames(), o);
  print_carrier_status(bench, carrier);
  std::printf("  carrier %d: %d frames checked, %ld bit errors in %ld bits (bound %ld)\n", carrier, r.frames_checked,
              r.bit_errors, r.bits, r.bound);
  return r;
}

std::string case_path(const char *name) {
  const char *root = std::getenv("SIR_ROOT");
  return std::string(root ? root : ".") + "/dv/tests/cases/" + name;
}

// ----------------------------------------------------------------------------
// Noise alone in search
// ----------------------------------------------------------------------------
// The slot's carrier is 300 dB below the noise, so the feed is noise at the
// usual input level. No frame may reach the stream.
void run_noise_search(const std::string &name, double symbol_periods) {
  Source s;
  s.frames = 1;
  ChannelParams params;
  params.carriers.push_back(carrier_for(s));
  params.carriers[0].level_db = -300;
  params.esn0_db = 10;
  params.seed = 901;
  sir::Channel channel(params);
  const uint64_t clocks = symbol_clock(s.rate, symbol_periods);
  Bench bench(name, kRandSeed, clocks + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, {slot_for(s, 1)}, true);

  // A decoded header retunes the slot from a cleared steering offset, which
  // then stays until its confirming SOF is missed, at least a frame later,
  // so a poll every 2000 clocks sees every such retune. Offloads in lock
  // change a nonzero offset and are not counted.
  const uint64_t start = bench.cycle();
  long locks = 0, retunes = 0;
  uint32_t previous = kSearch;
  double steering = 0;
  while (bench.cycle() < start + clocks) {
    bench.run(std::min<uint64_t>(2000, start + clocks - bench.cycle()));
    const uint32_t state = state_of(bench, 0);
    if ((state == kFrameLock || state == kTrack) && previous != kFrameLock && previous != kTrack) ++locks;
    previous = state;
    const double now = steering_share(bench, 0, s.rate);
    retunes += now != 0 && steering == 0;
    steering = now;
  }
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
  const uint32_t corrected = read_counter(bench, 0, Counter::kHeaderCorr);
  const uint32_t missed = read_counter(bench, 0, Counter::kSofMiss);
  const uint32_t frames = read_counter(bench, 0, Counter::kFrames);
  const uint32_t overflows = read_counter(bench, 0, Counter::kOverflow);
  print_carrier_status(bench, 0);
  std::printf("  result: %.0f symbol periods of noise, %llu clocks\n", symbol_periods, (unsigned long long)clocks);
  std::printf("  result: HDR_FAIL %u, HDR_CORR %u, SOF_MISS %u, FRAMES %u, decoded false headers (retunes) %ld, "
              "entries to frame lock %ld\n",
              failed, corrected, missed, frames, retunes, locks);
  std::printf("  result: SOF detections between %ld and %ld (failed plus decoded headers, less coasted frames)\n",
              std::max(0L, long(failed) + retunes - long(missed)), long(failed) + retunes);
  if (board.beats()) bench.error("a frame reached the stream from noise alone: " + std::to_string(board.beats()) + " beats");
  if (frames) bench.error("FRAMES counted " + std::to_string(frames) + " frames from noise alone");
  if (overflows) bench.error("OVF counted " + std::to_string(overflows));
  bench.expect_no_errors();
}

Register noise_search("top_noise_only_search", [] { run_noise_search("top_noise_only_search", 1e5); });
Register noise_search_long("top_noise_only_search_long",
                           [] { run_noise_search("top_noise_only_search_long", 1e6); }, true);

// ----------------------------------------------------------------------------
// Two carriers that retune together
// ----------------------------------------------------------------------------
// Same rate and the same frame timing, so their headers and retunes fall as
// close together as the frame synchronizer issues them. Each must acquire at
// its own offset, +7% and -9% of the symbol rate.
Register retune_pair("top_retune_two_carriers_same_clock", [] {
  Source a, b;
  a.rate = b.rate = 25e6;
  a.frequency = -60e6;
  b.frequency = 70e6;
  a.offset = 0.07;
  b.offset = -0.09;
  a.seed = 1101;
  b.seed = 1102;
  b.first_stream = 64;
  b.phase = 2.1;
  ChannelParams params;
  params.carriers = {carrier_for(a), carrier_for(b)};
  params.esn0_db = 13;
  params.seed = 1103;
  sir::Channel channel(params);
  const uint64_t clocks = symbol_clock(a.rate, kLeadIn + a.frames * kPlainFrame) + 40000;
  Bench bench("top_retune_two_carriers_same_clock", kRandSeed, clocks + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, {slot_for(a, 2), slot_for(b, 2)}, true);
  bench.run(clocks - bench.cycle());
  for (int k = 0; k < 2; ++k) check(bench, board, k, channel.carrier(k), 25e6, 13, 3);
  expect_steering(bench, 0, a.rate, a.offset, "after acquisition");
  expect_steering(bench, 1, b.rate, b.offset, "after acquisition");
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Entry to search clears the steering offset
// ----------------------------------------------------------------------------
// Signal A at +9% is acquired, then vanishes. The slot loses lock, runs out
// its reacquire timer and returns to search, which must clear the steering.
// Signal B then appears on the same slot at -9%. With the old steering left
// in place B would sit 18% away, outside the acquisition range.
Register retune_clear("top_retune_clears_steering", [] {
  Source a, b;
  a.offset = 0.09;
  a.frames = 5;
  a.seed = 1201;
  b.offset = -0.09;
  b.seed = 1202;
  b.first_stream = 64;
  b.phase = 1.7;
  const CarrierSettings slot = slot_for(a, 1);
  const double a_end = kLeadIn + a.frames * kPlainFrame;
  // loss of lock and reacquire timers, then a frame of margin
  const double b_start = a_end + slot.lock_loss_timer + slot.reacquire_timer + 2 * kPlainFrame;
  b.gap = int(b_start);
  b.frames = 5;

  ChannelParams params;
  params.carriers = {carrier_for(a), carrier_for(b)};
  params.carriers[0].absent.push_back({a_end / a.rate, 1.0});
  params.carriers[1].absent.push_back({0, (b_start - kLeadIn) / b.rate});
  params.esn0_db = 13;
  params.seed = 1203;
  sir::Channel channel(params);

  const uint64_t switch_clock = symbol_clock(a.rate, b_start - kLeadIn);
  const uint64_t clocks = symbol_clock(b.rate, b_start + b.frames * kPlainFrame) + 40000;
  Bench bench("top_retune_clears_steering", kRandSeed, clocks + 20000);
  Scoreboard first(bench), second(bench);
  bench.sink().on_beat = [&](const Beat &beat) {
    if (beat.cycle < switch_clock) first.on_beat(beat);
    else second.on_beat(beat);
  };
  bench.set_channel(&channel);
  bring_up(bench, {slot}, true);

  // timing integrator in ppm of the planned symbol rate
  auto print_rate = [&](const char *when) {
    const LoopStatus loop = read_loop_status(bench, 0);
    std::printf("  %s, clock %llu: RATE_CORR %+.1f ppm\n", when, (unsigned long long)bench.cycle(),
                1e6 * double(int32_t(loop.rate_corr)) / double(slot.timing_step));
  };

  bool searched = false, read_a = false, b_started = false;
  uint32_t before_b = kSearch, previous = kSearch;
  std::string trace;
  while (bench.cycle() < clocks) {
    bench.run(std::min<uint64_t>(2000, clocks - bench.cycle()));
    if (!b_started && bench.cycle() >= switch_clock) print_rate("signal B starts");
    b_started = bench.cycle() >= switch_clock;
    const uint32_t state = state_of(bench, 0);
    if (state != previous) trace += format(" %.0f@%.0f", state, double(bench.cycle()));
    previous = state;
    if (state == kTrack && !read_a && bench.cycle() < symbol_clock(a.rate, a_end)) {
      expect_steering(bench, 0, a.rate, a.offset, "in track on signal A");
      read_a = true;
    }
    if (bench.cycle() > symbol_clock(a.rate, a_end) && bench.cycle() < switch_clock) {
      if (state == kSearch && !searched) expect_steering(bench, 0, a.rate, 0, "at its first reading in search");
      searched |= state == kSearch;
      before_b = state;
    }
  }
  print_rate("end of the run");
  if (!read_a) bench.error("the slot was never read in track on signal A");
  expect_steering(bench, 0, b.rate, b.offset, "at the end on signal B");
  if (!searched) bench.error("the slot never returned to search between the two signals");
  std::printf("  state just before signal B: %u, signal A lost at clock %llu, signal B from clock %llu\n", before_b,
              (unsigned long long)symbol_clock(a.rate, a_end), (unsigned long long)switch_clock);

  CheckOptions o;
  o.esn0_db = 13;
  o.min_frames = 3;
  std::vector<FrameRecord> sent_a;
  for (const FrameRecord &r : finished(channel.carrier(0), latency_symbols(a.rate)))
    if (double(r.first_symbol + kPlainFrame) <= a_end) sent_a.push_back(r);
  CarrierResult ra = first.check_carrier(0, sent_a, o);
  std::vector<FrameRecord> sent_b;
  for (const FrameRecord &r : channel.carrier(1).frames())
    if (double(r.first_symbol) >= b.gap) sent_b.push_back(r);
  o.required = 0;
  for (const FrameRecord &r : finished(channel.carrier(1), latency_symbols(b.rate)))
    o.required += double(r.first_symbol) >= b.gap;
  // The first SOF of B is compared with the phase of A, which the loop still
  // holds, so its block estimate can count a slip (carrier recovery
  // specification, section 5). The slip flag is allowed on B's first frame.
  o.clean_flags = false;
  CarrierResult rb = second.check_carrier(0, sent_b, o);
  bool first_b = true;
  for (const OutFrame &f : second.frames(0)) {
    if (!f.closed) continue;
    if (f.sat || f.lock_lost || (f.slip && !first_b))
      bench.error(format("signal B frame with header 0x%05x carries sat %.0f slip %.0f lost-lock %.0f", f.first.header,
                         f.sat, f.slip, f.lock_lost));
    first_b = false;
  }
  std::printf("  states (state@clock):%s\n", trace.c_str());
  print_carrier_status(bench, 0);
  std::printf("  signal A: %d frames checked, signal B: %d frames checked\n", ra.frames_checked, rb.frames_checked);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Settle timeout
// ----------------------------------------------------------------------------
// SETTLE is set below the 64 symbols that follow the retune marker, so every
// retune of the search state times out and must send the carrier back to
// search.
Register retune_settle("top_retune_settle_timeout", [] {
  Source s;
  s.offset = 0.05;
  s.frames = 6;
  s.seed = 1301;
  ChannelParams params;
  params.carriers.push_back(carrier_for(s));
  params.esn0_db = 13;
  params.seed = 1302;
  sir::Channel channel(params);
  CarrierSettings slot = slot_for(s, 1);
  slot.settle_timeout = 32;
  const uint64_t clocks = symbol_clock(s.rate, kLeadIn + s.frames * kPlainFrame) + 20000;
  Bench bench("top_retune_settle_timeout", kRandSeed, clocks + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, {slot}, true);

  int left = 0, returned = 0;
  uint32_t previous = kSearch;
  std::string trace;
  while (bench.cycle() < clocks) {
    bench.run(std::min<uint64_t>(kPollClocks / 2, clocks - bench.cycle()));
    const uint32_t state = state_of(bench, 0);
    if (state != previous) {
      trace += format(" %.0f@%.0f", state, double(bench.cycle()));
      left += previous == kSearch;
      returned += state == kSearch;
    }
    previous = state;
  }
  print_carrier_status(bench, 0);
  std::printf("  states (state@clock):%s\n", trace.c_str());
  std::printf("  left search %d times, returned %d times, %llu beats\n", left, returned,
              (unsigned long long)board.beats());
  if (left == 0) bench.error("the carrier never left search, so no retune was made");
  if (returned == 0) bench.error("the settle timeout did not return the carrier to search");
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Confirming SOF one symbol early or late
// ----------------------------------------------------------------------------
// The flywheel predicts the next SOF from the decoded length, and the symbol
// count can be off by one at the end of the clock tolerance. Here the frames
// themselves are one symbol short (the last data symbol left off) or followed
// by one filler symbol. In the first run the SOF that confirms the header of
// frame 0 comes one symbol early and the SOF of frame 5 one symbol late, in
// lock. The second run swaps the two. Each SOF must be accepted: no SOF_MISS
// and no LOL event, frame lock entered on frame 1 and kept, and every frame
// from frame 2 on delivered and matching the model.
struct Shift {
  const char *name;
  int short_frame;  // frame sent one symbol short, -1 for none
  int late_frame;   // frame sent one symbol late, -1 for none
};

Register confirm_early_late("top_acq_confirm_early_late", [] {
  const Shift shifts[2] = {{"early confirmation, late SOF in lock", 0, 5},
                           {"late confirmation, early SOF in lock", 4, 1}};
  std::vector<std::string> failures;
  for (int run = 0; run < 2; ++run) {
    const Shift &shift = shifts[run];
    Source s;
    s.frames = 9;
    s.seed = 1501 + uint64_t(run);
    s.phase = 0.7 + run;
    ChannelParams params;
    params.carriers.push_back(carrier_for(s));
    CarrierParams &c = params.carriers[0];
    if (shift.short_frame >= 0) c.frames[size_t(shift.short_frame)].trim = 1;
    if (shift.late_frame >= 0) c.frames[size_t(shift.late_frame)].gap_before = 1;
    params.esn0_db = 13;
    params.seed = 1503 + uint64_t(run);
    sir::Channel channel(params);
    const uint64_t clocks = symbol_clock(s.rate, kLeadIn + s.frames * kPlainFrame) + 40000;
    Bench bench(std::string("top_acq_confirm_early_late ") + shift.name, kRandSeed, clocks + 20000);
    Scoreboard board(bench);
    bench.set_channel(&channel);
    bring_up(bench, {slot_for(s, 1)}, true);
    std::printf("  -- %s\n", shift.name);

    uint64_t locked = 0;
    uint32_t previous = 8;
    long left = 0;
    while (bench.cycle() < clocks) {
      bench.run(std::min<uint64_t>(kPollClocks, clocks - bench.cycle()));
      const uint32_t state = state_of(bench, 0);
      if (state != previous) std::printf("  clock %llu: %s\n", (unsigned long long)bench.cycle(), state_name(state));
      previous = state;
      if (!locked && (state == kFrameLock || state == kTrack)) locked = bench.cycle();
      if (locked && state != kFrameLock && state != kTrack) ++left;
    }
    CarrierResult r = check(bench, board, 0, channel.carrier(0), s.rate, params.esn0_db, 4);
    (void)r;
    const std::vector<uint64_t> sofs = [&] {
      std::vector<uint64_t> clocks_at;
      for (const FrameRecord &f : channel.carrier(0).frames()) clocks_at.push_back(symbol_clock(s.rate, double(f.first_symbol)));
      return clocks_at;
    }();
    const int lock_frame = int(std::upper_bound(sofs.begin(), sofs.end(), locked) - sofs.begin()) - 1;
    int first = -1;
    for (const OutFrame &f : board.frames(0))
      for (const FrameRecord &sent : channel.carrier(0).frames())
        if (first < 0 && f.closed && f.first.header == sent.header) first = sent.index;
    const uint32_t missed = read_counter(bench, 0, Counter::kSofMiss);
    const uint32_t sticky = bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_STICKY));
    std::printf("  frame lock read at clock %llu after the SOF of frame %d, first frame delivered %d, SOF_MISS %u\n",
                (unsigned long long)locked, lock_frame, first, missed);
    if (!locked) bench.error("never read in frame lock or track");
    else if (lock_frame != 1) bench.error(format("frame lock entered after the SOF of frame %.0f, not frame 1", lock_frame));
    if (left) bench.error(format("left frame lock or track at %.0f polls", double(left)));
    if (first < 0 || first > 2) bench.error(format("first frame delivered is %.0f, frame 2 expected", first));
    if (missed) bench.error(format("SOF_MISS counted %.0f", missed));
    if (sticky & SIR_RF_EVT_LOL_MASK) bench.error("LOL sticky bit set, STICKY reads " + std::to_string(sticky));
    for (const FrameRecord &f : channel.carrier(0).frames())
      if ((f.index == shift.short_frame && f.spec.trim != 1) || (f.index == shift.late_frame && f.spec.gap_before != 1))
        bench.error("test setup: the shifted frame was not sent as planned");
    if (bench.errors())
      failures.push_back(std::string(shift.name) + ": " + std::to_string(bench.errors()) + " errors, first: " +
                         bench.first_error());
  }
  if (!failures.empty()) {
    for (const std::string &f : failures) std::printf("  failure: %s\n", f.c_str());
    throw TestFailure(std::to_string(failures.size()) + " runs failed, first: " + failures.front());
  }
});

// ----------------------------------------------------------------------------
// Retune of one carrier, the others bit-exact
// ----------------------------------------------------------------------------
// Carrier 0 is moved by software from signal X to signal Y (a new FREQ and a
// restart) while three others run. Steering is off, so each of the three must
// deliver the same beats as when it is the only enabled carrier.
struct RetuneRun {
  std::vector<Beat> beats[kCarriers];
  std::string problems;
};

Register retune_others("top_retune_others_bit_exact", [] {
  std::vector<Source> sources(5);
  const double rates[5] = {25e6, 12.5e6, 6.25e6, 4.4e6, 25e6};
  const double places[5] = {-150e6, -60e6, 10e6, 60e6, 140e6};
  for (int k = 0; k < 5; ++k) {
    sources[k].rate = rates[k];
    sources[k].frequency = places[k];
    sources[k].modulation = k % 3;
    sources[k].rolloff = (k + 1) % 4;
    sources[k].frames = 12;
    sources[k].seed = 1400 + uint64_t(k);
    sources[k].phase = 0.5 + 0.6 * k;
    sources[k].first_stream = 16 * k;
  }
  ChannelParams params;
  for (const Source &s : sources) params.carriers.push_back(carrier_for(s));
  params.esn0_db = 16;
  params.seed = 1405;
  std::vector<CarrierSettings> slots;
  for (int k = 0; k < 4; ++k) slots.push_back(slot_for(sources[k], 4));
  const CarrierSettings moved = slot_for(sources[4], 4);

  const uint64_t retune_clock = symbol_clock(25e6, kLeadIn + 4 * kPlainFrame) + 3000;
  // one frame of the slowest carrier more for its discarded confirming frame
  const uint64_t clocks = retune_clock + symbol_clock(25e6, 5 * kPlainFrame) + 40000 + symbol_clock(rates[3], kPlainFrame);

  auto run = [&](int alone) {
    std::vector<CarrierSettings> enabled = slots;
    if (alone >= 0)
      for (int k = 0; k < 4; ++k) enabled[k].enable = k == alone;
    CarrierSettings target = moved;
    target.enable = enabled[0].enable;
    sir::Channel channel(params);
    RetuneRun out;
    Bench bench(alone < 0 ? "top_retune_others_bit_exact shared" :
                            "top_retune_others_bit_exact alone run of carrier " + std::to_string(alone),
                kRandSeed, clocks + 40000);
    Scoreboard board(bench), after(bench);
    bool feeding = false;
    bench.sink().on_beat = [&](const Beat &beat) {
      if (beat.cycle < clocks) out.beats[beat.dest & 15].push_back(beat);
      board.on_beat(beat);
      // carrier 0 is checked from its first frame start after the restart
      if ((beat.dest & 15) != 0 || beat.cycle <= retune_clock) return;
      feeding |= sir::unpack_tuser(beat.user).sof;
      if (feeding) after.on_beat(beat);
    };
    bench.set_channel(&channel);
    bring_up(bench, enabled, false);
    bench.run(retune_clock - bench.cycle());
    if (!configure_carrier(bench, 0, target)) bench.error("retune restart of carrier 0 refused");
    bench.run(clocks - bench.cycle());
    std::string problem;
    if (alone < 0) {
      // carrier 0 must acquire Y after its restart
      std::vector<FrameRecord> sent_y;
      const double restart_symbol = double(retune_clock) * sources[4].rate / sir::kSampleRate;
      for (const FrameRecord &r : channel.carrier(4).frames())
        if (double(r.first_symbol) > restart_symbol) sent_y.push_back(r);
      CheckOptions o;
      o.required = 0;
      for (const FrameRecord &r : finished(channel.carrier(4), latency_symbols(sources[4].rate)))
        o.required += double(r.first_symbol) > restart_symbol;
      o.esn0_db = 16;
      o.min_frames = 2;
      CarrierResult r = after.check_carrier(0, sent_y, o);
      std::printf("  carrier 0 on signal Y: %d frames checked\n", r.frames_checked);
    }
    for (int k = 0; k < 4; ++k) {
      if (alone >= 0 && k != alone) continue;
      print_carrier_status(bench, k);
      if (read_counter(bench, k, Counter::kOverflow)) problem = "overflow of carrier " + std::to_string(k);
    }
    return pack_beats(bench, problem.empty() ? std::vector<std::string>() : std::vector<std::string>{problem}, out.beats,
                      {0, 1, 2, 3});
  };

  std::vector<std::function<std::string()>> jobs = {[&] { return run(-1); }};
  for (int k = 1; k < 4; ++k) jobs.push_back([&, k] { return run(k); });
  std::printf("  %llu clocks per run, four runs, %d at a time\n", (unsigned long long)clocks, runner_settings().jobs);
  std::fflush(stdout);
  const std::vector<ChildResult> children = run_children(jobs);

  std::vector<std::string> failures;
  RetuneRun shared;
  std::printf("  -- shared run\n%s", children[0].log.c_str());
  std::string failure = unpack_beats(children[0], shared.beats);
  if (!failure.empty()) failures.push_back("shared run: " + failure);
  for (int k = 1; k < 4; ++k) {
    RetuneRun own;
    std::printf("  -- alone run of carrier %d\n%s", k, children[k].log.c_str());
    failure = unpack_beats(children[k], own.beats);
    if (!failure.empty()) failures.push_back("alone run of carrier " + std::to_string(k) + ": " + failure);
    const std::vector<Beat> &mine = own.beats[k], &theirs = shared.beats[k];
    bool after_retune = false;
    for (const Beat &b : mine) after_retune |= b.cycle > retune_clock;
    if (!after_retune) failures.push_back(format("carrier %.0f delivered nothing after the retune alone", k));
    size_t same = 0;
    while (same < mine.size() && same < theirs.size() && mine[same].data == theirs[same].data &&
           mine[same].user == theirs[same].user && mine[same].last == theirs[same].last)
      ++same;
    std::printf("  carrier %d: %zu beats alone, %zu shared, %zu equal\n", k, mine.size(), theirs.size(), same);
    // Both runs stop at the same clock, and the queue and bus latency of the
    // shared run depends on the other carriers, so the last beat of one run
    // can fall past the end of the other. Every beat that both runs hold must
    // be equal, and their counts may differ by that one beat only.
    const size_t shorter = std::min(mine.size(), theirs.size());
    const size_t longer = std::max(mine.size(), theirs.size());
    if (same != shorter || longer > shorter + 1)
      failures.push_back(format("carrier %.0f differs from its alone run at beat %.0f (alone %.0f, shared %.0f beats)", k,
                                double(same), double(mine.size()), double(theirs.size())));
  }
  if (!failures.empty()) {
    for (const std::string &f : failures) std::printf("  failure: %s\n", f.c_str());
    throw TestFailure(std::to_string(failures.size()) + " failures, first: " + failures.front());
  }
});

// ----------------------------------------------------------------------------
// Acquisition trials
// ----------------------------------------------------------------------------
// QPSK at Es/N0 = 4 dB, offsets to +-10% of the symbol rate. A trial passes
// when the header of frame 0 or frame 1 decodes to the sent word, seen at the
// ports, and no wrong header is shown or delivered. The ports show a header
// through HDR_STATUS and through TUSER of a frame's first beat. A header found
// in search is confirmed by the next SOF and the confirming frame is
// discarded, so TUSER shows frame 0 or 1 only when one of them is delivered,
// and a block without HDR_STATUS passes no trial on that path. The
// confirmation by frame 1 and the first delivered frame are reported beside
// the verdict.
//
// HDR_STATUS and the state are read every 64 clocks. Two header results
// that the status shows lie at least an SOF apart (32 symbols, 272 clocks at
// 50 Msym/s), so none is overwritten between two reads. A poll of 500 clocks
// could miss a pending header followed by a failed false detection.
constexpr uint64_t kStatusPollClocks = 64;

struct Trial {
  int index = 0;
  uint64_t seed = 0;
  double rate = 0;
  double offset = 0;
  double phase = 0;
  double timing = 0;
  int rolloff = 0;
};

std::vector<Trial> read_trials() {
  const std::string path = case_path("acq_trials.txt");
  std::ifstream file(path);
  if (!file) throw TestFailure("trial list " + path + " cannot be read");
  std::vector<Trial> trials;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    Trial t;
    unsigned long long seed = 0;
    if (std::sscanf(line.c_str(), "%d %llu %lf %lf %lf %lf %d", &t.index, &seed, &t.rate, &t.offset, &t.phase,
                    &t.timing, &t.rolloff) != 7)
      throw TestFailure("unparsed line in " + path + ": " + line);
    t.seed = seed;
    t.rate *= 1e6;
    trials.push_back(t);
  }
  return trials;
}

const char *rolloff_name(int code) {
  static const char *names[4] = {"0.05", "0.10", "0.20", "0.35"};
  return names[code & 3];
}

// What the ports showed of one trial
struct TrialSeen {
  bool status = false;      // HDR_STATUS is mapped
  int shown_frame = -1;     // frame 0 or 1 whose header HDR_STATUS showed decoded
  uint64_t shown_clock = 0;
  int tuser_frame = -1;     // frame 0 or 1 delivered with its header
  bool wrong_shown = false;
  uint32_t wrong_header = 0;
  bool wrong_delivered = false;
  std::string port_error;   // a check of the bench or scoreboard failed
  bool detected = false;
  bool locked = false;
  int lock_frame = -1;
  bool lost = false;
  bool delivered = false;
  int sent_index = -1;      // frame of the first delivered one
  uint32_t failed = 0;
  uint32_t missed = 0;
};

// Course of acquisition, from CSTATUS.ACQ, the counters and the stream
const char *trial_course(const TrialSeen &t) {
  if (t.locked && t.lock_frame == 1 && t.sent_index == 2 && !t.lost) return "confirmed by frame 1, frame 2 delivered";
  if (t.delivered && t.sent_index < 2) return "frame delivered before frame 2";
  if (t.lock_frame > 1) return "confirmed from frame 2 on";
  if (t.locked && t.lock_frame < 1) return "frame lock before the second SOF";
  if (t.lost || (t.delivered && !t.locked)) return "lost after lock";
  if (t.sent_index > 2) return "confirmed by frame 1, frame 2 not delivered";
  if (t.locked) return "frame lock without a delivered frame";
  if (t.missed) return "header decoded, confirming SOF missed";
  if (t.failed) return "detected but header failed";
  if (t.detected) return "header decoded, still unconfirmed at the end";
  return "never detected";
}

const char *trial_class(const TrialSeen &t) {
  if (!t.port_error.empty()) return "port check failed";
  if (t.wrong_delivered) return "wrong header delivered";
  if (t.wrong_shown) return "wrong header shown in HDR_STATUS";
  if (t.shown_frame >= 0 || t.tuser_frame >= 0) return "header of frame 0 or 1 seen";
  if (!t.status) return "header of frames 0 and 1 not seen, no HDR_STATUS";
  if (t.failed) return "header of frames 0 and 1 not seen, headers failed";
  return "header of frames 0 and 1 not seen";
}

int sent_frame_of(sir::CarrierSource &source, uint32_t header) {
  for (const FrameRecord &r : source.frames())
    if (r.header == header) return r.index;
  return -1;
}

// Returns "<pass|fail> <confirmed by frame 1> <first delivered frame>\t<class and details>"
std::string run_trial(const Trial &t) {
  Source s;
  s.rate = t.rate;
  s.offset = t.offset;
  s.phase = t.phase;
  s.timing = t.timing;
  s.rolloff = t.rolloff;
  s.frames = 3;
  s.seed = t.seed;
  ChannelParams params;
  params.carriers.push_back(carrier_for(s));
  params.esn0_db = kAcqEsn0;
  params.seed = t.seed ^ 0x5A5A;
  sir::Channel channel(params);
  sir::CarrierSource &source = channel.carrier(0);

  const uint64_t deadline = symbol_clock(s.rate, kLeadIn + 3 * kPlainFrame + 200) + 40000;
  Bench bench("trial " + std::to_string(t.index), kRandSeed, deadline + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, {slot_for(s, 1)}, true);

  // A detection whose header fails can pass between two reads, so HDR_FAIL counts too
  TrialSeen seen;
  seen.status = header_status_mapped(bench);
  uint64_t locked = 0;
  uint32_t fails_at_lock = 0;
  uint32_t previous = kSearch;
  std::string trace;
  while (bench.cycle() < deadline) {
    bench.run(kStatusPollClocks);
    const uint32_t state = state_of(bench, 0);
    seen.detected |= state != kSearch;
    if (locked && (state == kSearch || state == kReacquire)) seen.lost = true;
    if (!locked && (state == kFrameLock || state == kTrack)) {
      locked = bench.cycle();
      fails_at_lock = read_counter(bench, 0, Counter::kHeaderFail);
    }
    if (state != previous) trace += format(" %.0f@%.0f", state, double(bench.cycle()));
    previous = state;
    if (seen.status) {
      const HeaderStatus h = read_header_status(bench, 0);
      if (h.result == kResultDecoded) {
        const int frame = sent_frame_of(source, h.header);
        if (frame < 0 && !seen.wrong_shown) {
          seen.wrong_shown = true;
          seen.wrong_header = h.header;
        }
        if (frame >= 0 && frame < 2 && seen.shown_frame < 0) {
          seen.shown_frame = frame;
          seen.shown_clock = bench.cycle();
        }
      }
    }
    bool closed = false;
    for (const OutFrame &f : board.frames(0)) closed |= f.closed;
    if (closed && locked) break;
  }

  uint32_t first_header = 0;
  uint64_t first_clock = 0;
  size_t open_beats = 0;
  // the first beat shows the header in TUSER, closed or not
  for (const OutFrame &f : board.frames(0)) {
    const int frame = sent_frame_of(source, f.first.header);
    if (frame < 0) seen.wrong_delivered = true;
    if (frame >= 0 && frame < 2 && seen.tuser_frame < 0) seen.tuser_frame = frame;
    if (!f.closed) {
      open_beats += f.beats.size();
      continue;
    }
    if (!seen.delivered) {
      first_header = f.first.header;
      first_clock = f.first_cycle;
      seen.delivered = true;
      seen.sent_index = frame;
    }
  }
  // the confirming SOF is the last one on the sample bus before frame lock
  std::vector<uint64_t> sofs;
  for (int k = 0; k < 8; ++k) sofs.push_back(symbol_clock(s.rate, kLeadIn + k * kPlainFrame));
  seen.locked = locked != 0;
  if (locked) seen.lock_frame = int(std::upper_bound(sofs.begin(), sofs.end(), locked) - sofs.begin()) - 1;
  seen.failed = read_counter(bench, 0, Counter::kHeaderFail);
  seen.missed = read_counter(bench, 0, Counter::kSofMiss);
  const uint32_t corrected = read_counter(bench, 0, Counter::kHeaderCorr);
  const uint32_t sticky = bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_STICKY));
  const double steering = steering_share(bench, 0, s.rate);
  seen.lost |= (sticky & SIR_RF_EVT_LOL_MASK) != 0;
  seen.detected |= seen.failed > 0;
  if (bench.errors()) seen.port_error = bench.first_error();
  const bool passed = (seen.shown_frame >= 0 || seen.tuser_frame >= 0) && !seen.wrong_shown &&
                      !seen.wrong_delivered && seen.port_error.empty();
  const bool confirmed = seen.locked && seen.lock_frame == 1;
  // frames from 3 on carry the default header, so "3" stands for 3 or later
  const std::string first_frame = !seen.delivered ? std::string("none") : std::to_string(seen.sent_index);

  char text[1024];
  std::snprintf(text, sizeof text,
                "%s %d %d\t%s (course: %s; trial %d seed %llu, %.3f Msym/s, offset %+.4f, roll-off %s, "
                "HDR_STATUS %s, frame %d shown at clock %llu, frame %d delivered first of frames 0 and 1, "
                "wrong header 0x%05x shown %d delivered %d, SOFs at clocks %llu %llu %llu, "
                "frame lock at clock %llu after SOF %d, first frame %s (header 0x%05x) at clock %llu, "
                "%zu beats in open frames, HDR_FAIL %u (%u before lock), HDR_CORR %u, SOF_MISS %u, STICKY 0x%02x, "
                "FREQ_OFFSET %+.4f, states",
                passed ? "pass" : "fail", confirmed ? 1 : 0, seen.delivered ? seen.sent_index : -2, trial_class(seen),
                trial_course(seen), t.index, (unsigned long long)t.seed, t.rate / 1e6, t.offset,
                rolloff_name(t.rolloff), seen.status ? "polled" : "not mapped", seen.shown_frame,
                (unsigned long long)seen.shown_clock, seen.tuser_frame, seen.wrong_header, int(seen.wrong_shown),
                int(seen.wrong_delivered), (unsigned long long)sofs[0], (unsigned long long)sofs[1],
                (unsigned long long)sofs[2], (unsigned long long)locked, seen.lock_frame, first_frame.c_str(),
                first_header, (unsigned long long)first_clock, open_beats, seen.failed,
                locked ? fails_at_lock : seen.failed, corrected, seen.missed, sticky, steering);
  const std::string error = seen.port_error.empty() ? "" : " first port check error: " + seen.port_error;
  return text + trace + ")" + error;
}

// SIR_ACQ_TRIALS (trial indices, separated by commas) reruns a selection of
// top_acq_trials, every one of which must pass
void run_trials(const std::string &name, size_t count, size_t needed) {
  std::vector<Trial> trials = read_trials();
  if (trials.size() < count) throw TestFailure("the trial list holds fewer than " + std::to_string(count) + " trials");
  trials.resize(count);
  const char *chosen = name == "top_acq_trials" ? std::getenv("SIR_ACQ_TRIALS") : nullptr;
  if (chosen) {
    std::vector<Trial> selection;
    std::stringstream list(chosen);
    std::string item;
    while (std::getline(list, item, ',')) {
      const size_t index = size_t(std::atoi(item.c_str()));
      if (item.empty() || index >= trials.size()) throw TestFailure("SIR_ACQ_TRIALS names no trial: " + item);
      selection.push_back(trials[index]);
    }
    trials = selection;
    count = needed = trials.size();
  }
  // Each child writes its verdict line to the test log as it ends, through a
  // copy of the log descriptor taken before the children redirect stdout.
  std::printf("  %zu trials, %d at a time\n", count, runner_settings().jobs);
  std::fflush(stdout);
  const int progress = dup(fileno(stdout));
  std::vector<std::function<std::string()>> jobs;
  for (const Trial &t : trials)
    jobs.push_back([t, progress] {
      const std::string result = run_trial(t);
      const std::string line = "  ended: " + result.substr(0, 4) + " trial " + std::to_string(t.index) + ": " +
                               result.substr(result.find('\t') + 1) + "\n";
      if (progress >= 0 && write(progress, line.data(), line.size()) < 0) std::perror("trial progress line");
      return result;
    });
  const std::vector<ChildResult> children = run_children(jobs);
  if (progress >= 0) close(progress);

  size_t passed = 0, confirmed = 0, confirmed_first = 0;
  std::string failing, verdicts;
  std::vector<std::pair<std::string, size_t>> classes, firsts;
  auto tally = [](std::vector<std::pair<std::string, size_t>> &list, const std::string &key) {
    auto known = std::find_if(list.begin(), list.end(), [&](const auto &c) { return c.first == key; });
    if (known == list.end()) list.emplace_back(key, 1);
    else ++known->second;
  };
  for (size_t n = 0; n < children.size(); ++n) {
    const std::string &result = children[n].result;
    char verdict[8] = "";
    int by_frame_1 = 0, first = -2;
    const size_t tab = result.find('\t');
    const bool parsed = tab != std::string::npos && std::sscanf(result.c_str(), "%7s %d %d", verdict, &by_frame_1, &first) == 3;
    const std::string detail = parsed ? result.substr(tab + 1) : result;
    std::printf("  %s: %s\n", parsed ? verdict : "fail", detail.c_str());
    confirmed += parsed && by_frame_1;
    confirmed_first += parsed && by_frame_1 && first == 2;
    tally(firsts, !parsed ? "no result" : first == -2 ? "none" : first < 0 ? "wrong header" : first >= 3 ? "3 or later"
                                                                                            : std::to_string(first));
    if (parsed && std::string(verdict) == "pass") {
      ++passed;
      continue;
    }
    failing += " " + std::to_string(trials[n].seed);
    // a trial that ended without its verdict line names how it ended
    verdicts += ", trial " + std::to_string(trials[n].index) + ": " +
                (parsed ? detail.substr(0, detail.find(" (")) : result.substr(0, result.find('\n')));
    std::printf("%s", children[n].log.c_str());
    tally(classes, parsed ? detail.substr(0, detail.find(" (")) : std::string("trial run failed"));
  }
  std::printf("  result: %s: %zu of %zu trials show the sent header of frame 0 or 1 at the ports with no wrong "
              "header (pass at %zu)\n",
              name.c_str(), passed, count, needed);
  std::printf("  result: %zu of %zu trials confirmed by the second frame (frame lock after the SOF of frame 1)\n",
              confirmed, count);
  std::printf("  result: %zu of %zu trials confirmed by the second frame with frame 2 delivered first\n",
              confirmed_first, count);
  for (const auto &f : firsts) std::printf("  result: first delivered frame %s in %zu trials\n", f.first.c_str(), f.second);
  std::printf("  result: failing seeds:%s\n", failing.empty() ? " none" : failing.c_str());
  for (const auto &c : classes) std::printf("  result: %zu failed, %s\n", c.second, c.first.c_str());
  if (passed < needed)
    throw TestFailure(std::to_string(passed) + " of " + std::to_string(count) + " trials passed, " +
                      std::to_string(needed) + " needed" + verdicts);
}

// the extremes of offset and rate: +10% and -10% at 50 Msym/s, -10% at 1 Msym/s
Register trials_subset("top_acq_trials_subset", [] { run_trials("top_acq_trials_subset", 3, 3); });
Register trials_full("top_acq_trials", [] { run_trials("top_acq_trials", 200, 190); }, true);

// ----------------------------------------------------------------------------
// Header error rate in track
// ----------------------------------------------------------------------------
// QPSK at Es/N0 = 4 dB, 1% offset and +100 ppm at 50 Msym/s. Headers are
// counted from the first frame whose SOF starts after the carrier was seen in
// track. A header fails when its frame does not leave with that header.
struct HerRun {
  int index = 0;
  uint64_t seed = 0;
  int frames = 0;
};

double binomial_cdf(long k, long n, double p) {
  if (p <= 0) return 1;
  if (p >= 1) return k >= n ? 1 : 0;
  double sum = 0;
  for (long i = 0; i <= k; ++i)
    sum += std::exp(std::lgamma(n + 1.0) - std::lgamma(i + 1.0) - std::lgamma(n - i + 1.0) + i * std::log(p) +
                    (n - i) * std::log1p(-p));
  return std::min(1.0, sum);
}

// one-sided 95% Clopper-Pearson upper bound
double upper_bound(long failures, long headers) {
  double low = double(failures) / double(headers), high = 1;
  for (int n = 0; n < 60; ++n) {
    const double mid = (low + high) / 2;
    if (binomial_cdf(failures, headers, mid) > 0.05) low = mid;
    else high = mid;
  }
  return high;
}

std::string run_her(const HerRun &h) {
  Source s;
  s.offset = 0.01;
  s.clock_ppm = 100;
  s.frames = h.frames;
  s.seed = h.seed;
  s.phase = 0.1 * double(h.index);
  ChannelParams params;
  params.carriers.push_back(carrier_for(s));
  params.esn0_db = kAcqEsn0;
  params.seed = h.seed * 7 + 1;
  sir::Channel channel(params);
  channel.carrier(0).keep_symbols(false);
  const uint64_t clocks = symbol_clock(s.rate, kLeadIn + h.frames * kPlainFrame) + 40000;
  Bench bench("header error rate run " + std::to_string(h.index), kRandSeed, clocks + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, {slot_for(s, 1)}, true);

  uint64_t in_track = 0;
  while (bench.cycle() < clocks) {
    bench.run(std::min<uint64_t>(4 * kPollClocks, clocks - bench.cycle()));
    if (!in_track && state_of(bench, 0) == kTrack) in_track = bench.cycle();
  }
  print_carrier_status(bench, 0);
  if (!in_track) return "0 0 never in track";

  // every sent frame is matched in order, the ones sent after track entry are counted
  const std::vector<FrameRecord> sent = finished(channel.carrier(0), latency_symbols(s.rate));
  std::vector<bool> delivered(sent.size(), false);
  long wrong = 0;
  size_t next = 0;
  for (const OutFrame &f : board.frames(0)) {
    if (!f.closed) continue;
    size_t match = next;
    while (match < sent.size() && sent[match].header != f.first.header) ++match;
    if (match == sent.size()) {
      wrong += f.first_cycle > in_track;
      continue;
    }
    delivered[match] = true;
    next = match + 1;
  }
  long measured = 0, failures = wrong;
  for (size_t n = 0; n < sent.size(); ++n)
    if (symbol_clock(s.rate, double(sent[n].first_symbol)) > in_track) {
      ++measured;
      failures += !delivered[n];
    }
  char text[160];
  std::snprintf(text, sizeof text, "%ld %ld track at clock %llu, %ld wrong headers, HDR_FAIL %u", measured, failures,
                (unsigned long long)in_track, wrong, read_counter(bench, 0, Counter::kHeaderFail));
  return text;
}

Register header_error_rate("top_header_error_rate", [] {
  const std::string path = case_path("header_error_rate.txt");
  std::ifstream file(path);
  if (!file) throw TestFailure("run list " + path + " cannot be read");
  std::vector<HerRun> runs;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    HerRun h;
    unsigned long long seed = 0;
    if (std::sscanf(line.c_str(), "%d %llu %d", &h.index, &seed, &h.frames) != 3)
      throw TestFailure("unparsed line in " + path + ": " + line);
    h.seed = seed;
    runs.push_back(h);
  }
  std::vector<std::function<std::string()>> jobs;
  for (const HerRun &h : runs) jobs.push_back([h] { return run_her(h); });
  std::printf("  %zu runs, %d at a time\n", runs.size(), runner_settings().jobs);
  std::fflush(stdout);
  const std::vector<ChildResult> children = run_children(jobs);
  long headers = 0, failures = 0;
  std::vector<std::string> problems;
  for (size_t n = 0; n < children.size(); ++n) {
    std::printf("%s  run %zu: %s\n", children[n].log.c_str(), n, children[n].result.c_str());
    long h = 0, f = 0;
    if (!children[n].ok || std::sscanf(children[n].result.c_str(), "%ld %ld", &h, &f) != 2 || h == 0)
      problems.push_back("run " + std::to_string(n) + ": " + children[n].result);
    headers += h;
    failures += f;
  }
  const double rate = headers ? double(failures) / double(headers) : 1;
  std::printf("  result: %ld header failures in %ld headers, rate %.4f%%, 95%% upper bound %.4f%%\n", failures, headers,
              100 * rate, headers ? 100 * upper_bound(failures, headers) : 100.0);
  if (!problems.empty()) throw TestFailure(problems.front());
  if (headers < 3000) throw TestFailure("only " + std::to_string(headers) + " headers measured, 3000 needed");
  if (rate > 0.01) throw TestFailure("header error rate " + std::to_string(100 * rate) + "% above 1%");
}, true);

}  // namespace
}  // namespace tb
