// ============================================================================
// tests_multi.cpp : multi-carrier isolation, restart and stall tests
// ============================================================================
#include <algorithm>
#include <array>
#include <climits>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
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

constexpr uint64_t kDrainClocks = 20000;
constexpr uint64_t kRestartGuard = 1024;  // SIR_RESTART_GUARD
constexpr int kShortFrame = sir::kSofLen + sir::kHdrLen + sir::kBlockLen;
constexpr uint32_t kStickyOvf = SIR_RF_EVT_OVF_MASK;
constexpr uint32_t kStickyTrunc = SIR_RF_EVT_TRUNC_MASK;
constexpr double kPlanRate = 400e6;    // filtered samples per second of every enabled carrier
constexpr double kSymbolLimit = 128e6;  // symbols per second of every enabled carrier

// ----------------------------------------------------------------------------
// Channel plans
// ----------------------------------------------------------------------------
struct Lane {
  double rate;
  double frequency;
  int modulation;
  int rolloff;
};

// One carrier at 50 Msym/s, two at 25, one at 12.5 and twelve at 1.25 Msym/s
// (R = 85) give 127.5 Msym/s against the 128 Msym/s limit, 269.06 MS/s of
// filtered rate.
std::vector<Lane> mixed_plan() {
  std::vector<Lane> lanes = {
      {50e6, -172e6, sir::kQpsk, 3},
      {25e6, -100e6, sir::k8psk, 2},
      {25e6, -45e6, sir::kBpsk, 1},
      {12.5e6, -15e6, sir::k8psk, 3},
  };
  for (int j = 0; j < 12; ++j) lanes.push_back({1.25e6, 10e6 + 15e6 * j, j % 3, j % 4});
  return lanes;
}

// Fourteen carriers at 8 Msym/s (R = 13) and two at 6.5 Msym/s (R = 16),
// 125.0 Msym/s and 239.9 MS/s
std::vector<Lane> even_plan() {
  std::vector<Lane> lanes;
  for (int j = 0; j < 16; ++j) lanes.push_back({j < 14 ? 8e6 : 6.5e6, -190e6 + 25e6 * j, j % 3, j % 4});
  return lanes;
}

uint64_t frame_clocks(double rate, double frames) { return uint64_t(frames * kShortFrame * sir::kSampleRate / rate); }

CarrierParams carrier_for(const Lane &lane, uint64_t clocks, uint64_t seed) {
  CarrierParams c;
  c.symbol_rate = lane.rate;
  c.frequency = lane.frequency;
  c.rolloff = lane.rolloff;
  c.freq_offset = 0.001 * lane.rate;
  c.phase = 0.2 + 0.37 * double(seed % 13);
  c.seed = seed;
  const int frames = int(double(clocks) * lane.rate / sir::kSampleRate / kShortFrame) + 2;
  for (int n = 0; n < frames; ++n) {
    FrameSpec f;
    f.fields.modulation = lane.modulation;
    f.fields.code = n & 7;
    f.fields.stream = n & 127;
    c.frames.push_back(f);
  }
  c.default_frame = c.frames.back();
  c.default_frame.fields.stream = 127;
  return c;
}

// Every carrier at the same power, the first one sets the noise
ChannelParams channel_for(const std::vector<Lane> &lanes, uint64_t clocks, uint64_t seed, double esn0_db) {
  ChannelParams params;
  for (size_t k = 0; k < lanes.size(); ++k) params.carriers.push_back(carrier_for(lanes[k], clocks, seed * 100 + k));
  params.reference = 0;
  params.esn0_db = esn0_db;
  params.seed = seed;
  return params;
}

double carrier_esn0(const ChannelParams &params, int k) {
  const CarrierParams &ref = params.carriers[params.reference];
  return params.esn0_db + 10 * std::log10(ref.symbol_rate / params.carriers[k].symbol_rate) +
         params.carriers[k].level_db - ref.level_db;
}

// Symbol rate of a carrier as the plan check sees it, from RATIO and SPSFRAC
double plan_symbol_rate(int ratio, int spsfrac) { return sir::kSampleRate / (2.0 * ratio * (2 + spsfrac / 256.0)); }
double plan_symbol_rate(const CarrierSettings &s) { return plan_symbol_rate(s.ratio, s.sps_frac); }

// Symbol-rate weight of one carrier as the plan check computes it, from two
// tables rounded up and a product rounded up
long symbol_weight(int ratio, int spsfrac) {
  const uint64_t a = ((uint64_t(1) << 20) + uint64_t(ratio) - 1) / uint64_t(ratio);
  const uint64_t b = ((uint64_t(1) << 28) + uint64_t(512 + spsfrac) - 1) / uint64_t(512 + spsfrac);
  return long((a * b + (uint64_t(1) << 20) - 1) >> 20);
}
long symbol_weight(const CarrierSettings &s) { return symbol_weight(s.ratio, s.sps_frac); }

// Unrounded weight, 2^28 / (R x (512 + F)). A plan whose sum of these exceeds
// SIR_RF_SYM_LIMIT is refused whatever the rounding.
double exact_symbol_weight(int ratio, int spsfrac) { return 268435456.0 / (double(ratio) * (512 + spsfrac)); }

// The plan rules of the register file, so that a refusal is the design's fault
void check_plan(const std::vector<CarrierSettings> &settings) {
  long weight = 0, symbol_weights = 0, credits = 0;
  double rate = 0, symbols = 0;
  for (const CarrierSettings &s : settings)
    if (s.enable) {
      weight += (65536 + s.ratio - 1) / s.ratio;
      symbol_weights += symbol_weight(s);
      credits += s.credit;
      rate += sir::kSampleRate / (2.0 * s.ratio);
      symbols += plan_symbol_rate(s);
    }
  // every test plan keeps its filtered rate at or below 400 MS/s, not only its weight
  if (weight > long(SIR_RF_RATE_LIMIT) || symbol_weights > long(SIR_RF_SYM_LIMIT) || credits > 64 ||
      rate > kPlanRate || symbols > kSymbolLimit * (1 + 1e-12))
    throw TestFailure(format("test plan outside the limits: weight %ld, symbol weight %ld, credits %ld, %ld kS/s "
                             "filtered, %ld ksym/s",
                             weight, symbol_weights, credits, long(rate / 1e3), long(symbols / 1e3)));
  std::printf("  plan: %.4f MS/s filtered, %.4f Msym/s, rate weight %ld of %ld, symbol weight %ld of %ld, %ld "
              "credits\n",
              rate / 1e6, symbols / 1e6, weight, long(SIR_RF_RATE_LIMIT), symbol_weights, long(SIR_RF_SYM_LIMIT),
              credits);
}

// Every frame sent after a symbol. A frame still in flight may be delivered
// and is then checked, but only the finished ones are required.
std::vector<FrameRecord> sent_after(sir::CarrierSource &source, double after_symbol = -1) {
  std::vector<FrameRecord> sent;
  for (const FrameRecord &r : source.frames())
    if (double(r.first_symbol) > after_symbol) sent.push_back(r);
  return sent;
}

int closed_frames(const Scoreboard &board, int k) {
  int count = 0;
  for (const OutFrame &f : board.frames(k)) count += f.closed && !f.truncated;
  return count;
}

void carry_errors(Bench &bench, std::vector<std::string> &failures, const char *run) {
  if (bench.errors()) failures.push_back(std::string(run) + ": " + std::to_string(bench.errors()) +
                                         " errors, first: " + bench.first_error());
}

void fail_on(const std::vector<std::string> &failures) {
  if (failures.empty()) return;
  for (const std::string &f : failures) std::printf("  failure: %s\n", f.c_str());
  throw TestFailure(std::to_string(failures.size()) + " failures, first: " + failures.front());
}

// ----------------------------------------------------------------------------
// Beat streams per TDEST
// ----------------------------------------------------------------------------
struct Streams {
  std::vector<Beat> beats[kCarriers];
};

void attach(Bench &bench, Scoreboard &board, Streams &streams, std::function<void(const Beat &)> extra = nullptr) {
  bench.sink().on_beat = [&board, &streams, extra](const Beat &beat) {
    streams.beats[beat.dest & 15].push_back(beat);
    board.on_beat(beat);
    if (extra) extra(beat);
  };
}

// Empty when the first stream is a prefix of the second (or equal when exact)
std::string compare_beats(const std::vector<Beat> &first, const std::vector<Beat> &second, bool exact,
                          const char *first_name, const char *second_name) {
  const size_t n = std::min(first.size(), second.size());
  long frame = -1, in_frame = 0;
  for (size_t i = 0; i < n; ++i) {
    const Beat &a = first[i], &b = second[i];
    if (sir::unpack_tuser(a.user).sof) {
      ++frame;
      in_frame = 0;
    }
    if (a.data != b.data || a.user != b.user || a.last != b.last) {
      char text[320];
      std::snprintf(text, sizeof text,
                    "beat %zu (frame %ld, beat %ld) differs, %s/%s: data %016llx/%016llx tuser %08x/%08x tlast %d/%d "
                    "at clocks %llu/%llu",
                    i, frame, in_frame, first_name, second_name, (unsigned long long)a.data, (unsigned long long)b.data, a.user, b.user,
                    int(a.last), int(b.last), (unsigned long long)a.cycle, (unsigned long long)b.cycle);
      return text;
    }
    ++in_frame;
  }
  if (second.size() < first.size() || (exact && second.size() != first.size())) {
    const Beat &next = second.size() < first.size() ? first[n] : second[n];
    return std::string(second_name) + " run delivered " + std::to_string(second.size()) + " beats, " + first_name +
           " run " + std::to_string(first.size()) + ", first unmatched beat at clock " + std::to_string(next.cycle) +
           " of the " + (second.size() < first.size() ? first_name : second_name) + " run";
  }
  return "";
}

void expect_no_overflow(Bench &bench, int carrier) {
  uint32_t overflows = read_counter(bench, carrier, Counter::kOverflow);
  uint32_t sticky = bench.read(SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_STICKY));
  if (overflows || (sticky & kStickyOvf))
    bench.error(format("carrier %ld: OVF counter %ld, sticky 0x%02lx under an accepted plan", carrier, overflows, sticky));
}

// ----------------------------------------------------------------------------
// Per-carrier isolation
// ----------------------------------------------------------------------------
// Steering is off, so each subject's beats must not depend on the other 15
// carriers. The feed is the same in every run and only the ENABLE bits of the
// others change. The APB traffic is the same too, so every restart falls on
// the same sample. Each alone run is shorter than the shared run, so its beats
// must be a prefix of the shared run's beats.
Register isolation("top_multi_isolation", [] {
  const auto lanes = mixed_plan();
  const int subjects[3] = {0, 2, 3};
  uint64_t alone_clocks[3];
  uint64_t longest = 0;
  for (int s = 0; s < 3; ++s) {
    alone_clocks[s] = frame_clocks(lanes[subjects[s]].rate, 4.5) + 8000;
    longest = std::max(longest, alone_clocks[s]);
  }
  const uint64_t shared_clocks = longest + kDrainClocks;
  const ChannelParams params = channel_for(lanes, shared_clocks, 701, 18);
  const std::vector<CarrierSettings> all = settings_for(params);
  check_plan(all);
  std::vector<std::string> failures;

  Streams shared;
  {
    sir::Channel channel(params);
    Bench bench("top_multi_isolation shared", kRandSeed, shared_clocks + 30000);
    Scoreboard board(bench);
    attach(bench, board, shared);
    bench.set_channel(&channel);
    bring_up(bench, all, false);
    bench.run(shared_clocks - bench.cycle());
    for (int k = 0; k < kCarriers; ++k) expect_no_overflow(bench, k);

    // the shared frames against the model, the slow carriers as far as they got
    for (int k = 0; k < kCarriers; ++k) {
      CheckOptions o;
      o.esn0_db = carrier_esn0(params, k);
      o.min_frames = std::count(subjects, subjects + 3, k) ? 1 : 0;
      o.required = finished(channel.carrier(k), latency_symbols(params.carriers[k].symbol_rate)).size();
      CarrierResult r = board.check_carrier(k, channel.carrier(k).frames(), o);
      if (o.min_frames) {
        print_carrier_status(bench, k);
        std::printf("  carrier %d: %d frames checked, %ld bit errors in %ld bits (bound %ld)\n", k, r.frames_checked,
                    r.bit_errors, r.bits, r.bound);
      }
    }
    carry_errors(bench, failures, "shared run");
  }

  for (int s = 0; s < 3; ++s) {
    const int k = subjects[s];
    std::vector<CarrierSettings> alone = all;
    for (int j = 0; j < kCarriers; ++j) alone[j].enable = j == k;
    Streams own;
    const std::string run = "alone run of carrier " + std::to_string(k);
    sir::Channel channel(params);
    Bench bench("top_multi_isolation " + run, kRandSeed, alone_clocks[s] + 30000);
    Scoreboard board(bench);
    attach(bench, board, own);
    bench.set_channel(&channel);
    bring_up(bench, alone, false);
    bench.run(alone_clocks[s] - bench.cycle());
    print_carrier_status(bench, k);
    carry_errors(bench, failures, run.c_str());

    for (int j = 0; j < kCarriers; ++j)
      if (j != k && !own.beats[j].empty()) failures.push_back(run + ": beats on disabled carrier " + std::to_string(j));
    if (closed_frames(board, k) == 0) failures.push_back(run + ": no complete frame delivered");
    if (own.beats[k].empty()) {
      failures.push_back(run + ": no beat delivered, so nothing was compared");
      continue;
    }
    std::string diff = compare_beats(own.beats[k], shared.beats[k], false, "alone", "shared");
    std::printf("  carrier %d: %zu beats alone, %zu shared%s\n", k, own.beats[k].size(), shared.beats[k].size(),
                diff.empty() ? ", alone run is a prefix of the shared run" : "");
    if (!diff.empty()) failures.push_back("carrier " + std::to_string(k) + " alone against shared: " + diff);
  }
  fail_on(failures);
});

// ----------------------------------------------------------------------------
// Head-of-line blocking
// ----------------------------------------------------------------------------
// Carrier 0 is given the largest timing step, so it produces symbols faster
// than issue takes them (56 against 53 Msym/s) and its symbol queue stays
// full. Its header wait is at the maximum as well. The 15 others run at
// 162.81 MS/s in total and must lose nothing. The plan check sees carrier 0
// at its SPSFRAC rate of 50 Msym/s, so the plan is accepted.
Register head_of_line("top_multi_hol_full_queue", [] {
  const auto lanes = mixed_plan();
  const uint64_t clocks = frame_clocks(12.5e6, 6.5) + 8000;
  const ChannelParams params = channel_for(lanes, clocks, 711, 18);
  std::vector<CarrierSettings> all = settings_for(params);
  check_plan(all);
  all[0].timing_step = (1u << 26) - 1;
  all[0].header_timeout = 65535;

  sir::Channel channel(params);
  Bench bench("top_multi_hol_full_queue", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, all, true);
  bench.run(clocks - bench.cycle());

  const uint32_t victim = read_counter(bench, 0, Counter::kOverflow);
  std::printf("  carrier 0 overflows: %u\n", victim);
  if (victim == 0) bench.error("carrier 0 never overflowed, so its queue was never full and the case was not reached");
  for (int k = 1; k < kCarriers; ++k) expect_no_overflow(bench, k);

  // the fast carriers must deliver every frame after the first
  const int needed[4] = {0, 8, 8, 2};
  for (int k = 1; k < kCarriers; ++k) {
    const double rate = params.carriers[k].symbol_rate;
    CheckOptions o;
    o.esn0_db = carrier_esn0(params, k);
    o.min_frames = k < 4 ? needed[k] : 0;
    o.required = finished(channel.carrier(k), latency_symbols(rate)).size();
    CarrierResult r = board.check_carrier(k, sent_after(channel.carrier(k)), o);
    if (k < 4) {
      print_carrier_status(bench, k);
      std::printf("  carrier %d: %d frames checked, %ld bit errors in %ld bits\n", k, r.frames_checked, r.bit_errors,
                  r.bits);
    }
  }
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Restart under traffic
// ----------------------------------------------------------------------------
// Carrier 0 is restarted three times at seeded random clocks, twice back to
// back and once while one of its frames is on the stream. The other carriers
// are compared beat for beat with a run without restarts, steering off. Both
// runs stop the feed after the same number of samples and drain.
struct RestartTrace {
  std::vector<uint64_t> edges;  // clock edge of every accepted restart pulse
  bool open = false;            // carrier 0 has a frame open on the stream
  bool check_next = false;
  bool open_at_restart = false;
  std::vector<std::string> problems;
  std::unique_ptr<Scoreboard> after;  // beats of carrier 0 after the last restart
  bool feeding = false;
};

Register restart_traffic("top_multi_restart_under_traffic", [] {
  const auto lanes = mixed_plan();
  const uint64_t planned = 190000;
  const ChannelParams params = channel_for(lanes, planned, 721, 18);
  const std::vector<CarrierSettings> all = settings_for(params);
  check_plan(all);
  std::vector<std::string> failures;
  std::mt19937_64 rng(7211);

  Streams restarted;
  uint64_t samples = 0;
  {
    sir::Channel channel(params);
    Bench bench("top_multi_restart_under_traffic restarted", kRandSeed, planned + 60000);
    Scoreboard board(bench);
    RestartTrace trace;
    trace.after.reset(new Scoreboard(bench));
    attach(bench, board, restarted, [&trace](const Beat &beat) {
      if ((beat.dest & 15) != 0) return;
      const sir::Tuser user = sir::unpack_tuser(beat.user);
      if (!trace.edges.empty() && trace.check_next && beat.cycle > trace.edges.back()) {
        trace.check_next = false;
        if (trace.open_at_restart && !(user.trunc && beat.last))
          trace.problems.push_back(format("first beat after the restart at clock %ld is not a terminator although a "
                                          "frame was open (tuser 0x%08lx)",
                                          long(trace.edges.back()), long(beat.user)));
        if (!trace.open_at_restart && !user.sof)
          trace.problems.push_back(format("first beat after the restart at clock %ld does not start a frame "
                                          "(tuser 0x%08lx)",
                                          long(trace.edges.back()), long(beat.user)));
      }
      if (trace.edges.size() == 4 && beat.cycle > trace.edges.back() && user.sof) trace.feeding = true;
      if (trace.feeding) trace.after->on_beat(beat);
      if (user.sof) trace.open = true;
      if (beat.last) trace.open = false;
    });
    bench.set_channel(&channel);
    bring_up(bench, all, false);

    auto restart = [&](const char *why) {
      const uint64_t requested = bench.cycle();
      ApbResult r = bench.access(true, SIR_RF_RESTART, SIR_RF_RESTART_GO_MASK | 0u);
      const uint64_t edge = bench.cycle() - 1;
      if (r.slverr) trace.problems.push_back(std::string("restart refused: ") + why);
      // the open state is taken again at the edge, beats up to it belong to the old generation
      trace.open_at_restart = trace.open;
      trace.check_next = true;
      if (!trace.edges.empty() && edge - trace.edges.back() < kRestartGuard)
        trace.problems.push_back(format("restart pulses %ld clocks apart, guard is %ld", long(edge - trace.edges.back()),
                                        long(kRestartGuard)));
      trace.edges.push_back(edge);
      std::printf("  restart (%s) requested at %llu, pulse at %llu, frame open %d\n", why, (unsigned long long)requested,
                  (unsigned long long)edge, int(trace.open_at_restart));
    };
    trace.edges.push_back(0);  // the configuration restart, long before

    // two restarts back to back at a random clock
    bench.run(40000 + rng() % 8000 - bench.cycle());
    restart("random clock");
    restart("back to back");

    // a third restart while a frame of carrier 0 is on the stream
    const uint64_t limit = bench.cycle() + frame_clocks(50e6, 5);
    while (!trace.open && bench.cycle() < limit) bench.run(1);
    if (!trace.open) trace.problems.push_back("carrier 0 delivered nothing after the first two restarts");
    bench.run(rng() % 400);
    restart("frame on the stream");
    const uint64_t last_edge = trace.edges.back();

    // the third frame after the restart must be delivered, and the one after it
    bench.run(frame_clocks(50e6, 7) + 8000);
    samples = bench.cycle();
    bench.set_sample_enable(false);
    bench.run(kDrainClocks);

    // carrier 0 after its last restart
    const uint32_t state = bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_CSTATUS));
    const uint32_t generation = (state & SIR_RF_CSTATUS_GEN_MASK) >> SIR_RF_CSTATUS_GEN_LSB;
    if (generation != 0) bench.error(format("carrier 0 generation %ld after four restarts, expected 0", generation));
    const uint32_t truncations = read_counter(bench, 0, Counter::kTrunc);
    if (truncations) bench.error(format("TRUNC counter of carrier 0 is %ld, restart terminators are not counted", truncations));
    const double rate = params.carriers[0].symbol_rate;
    const double restart_symbol = double(last_edge) * rate / sir::kSampleRate;
    CheckOptions o;
    o.esn0_db = carrier_esn0(params, 0);
    o.min_frames = 2;
    o.required = finished(channel.carrier(0), latency_symbols(rate), restart_symbol).size();
    CarrierResult r = trace.after->check_carrier(0, sent_after(channel.carrier(0), restart_symbol), o);
    std::printf("  carrier 0 after the last restart: %d frames checked, %ld bit errors in %ld bits\n",
                r.frames_checked, r.bit_errors, r.bits);
    for (const std::string &p : trace.problems) bench.error(p);
    for (int k = 0; k < kCarriers; ++k) expect_no_overflow(bench, k);
    print_carrier_status(bench, 0);
    carry_errors(bench, failures, "restarted run");
  }

  Streams reference;
  {
    sir::Channel channel(params);
    Bench bench("top_multi_restart_under_traffic reference", kRandSeed, samples + 40000);
    Scoreboard board(bench);
    attach(bench, board, reference);
    bench.set_channel(&channel);
    bring_up(bench, all, false);
    bench.run(samples - bench.cycle());
    bench.set_sample_enable(false);
    bench.run(kDrainClocks);
    for (int k = 0; k < kCarriers; ++k) expect_no_overflow(bench, k);
    carry_errors(bench, failures, "reference run");
  }

  int compared = 0;
  for (int k = 1; k < kCarriers; ++k) {
    std::string diff = compare_beats(reference.beats[k], restarted.beats[k], true, "reference", "restarted");
    if (!diff.empty()) failures.push_back("carrier " + std::to_string(k) + " with restarts of carrier 0: " + diff);
    else if (!reference.beats[k].empty())
      std::printf("  carrier %d: %zu beats identical in both runs\n", k, reference.beats[k].size());
    compared += !reference.beats[k].empty();
  }
  std::printf("  %d other carriers delivered beats and were compared\n", compared);
  if (compared == 0) failures.push_back("no other carrier delivered a beat, so nothing was compared");
  fail_on(failures);
});

// ----------------------------------------------------------------------------
// Output stall with every credit in use
// ----------------------------------------------------------------------------
// Sixteen carriers at four pages each hold the whole buffer. Long stalls cut
// frames, and the short releases between them free only a page or two per
// carrier, often while a terminator is still pending.
struct Phase {
  uint64_t stall;
  uint64_t release;
};

Register stall_credits("top_multi_output_stall", [] {
  const auto lanes = even_plan();
  const uint64_t settle = frame_clocks(8e6, 3.5);
  const Phase phases[] = {{30000, 200}, {20000, 600}, {20000, 40}, {20000, 1500}, {25000, 300}, {15000, 33}};
  uint64_t clocks = settle + 60000 + kDrainClocks;
  for (const Phase &p : phases) clocks += p.stall + p.release;
  const ChannelParams params = channel_for(lanes, clocks, 731, 18);
  const std::vector<CarrierSettings> all = settings_for(params);
  check_plan(all);

  sir::Channel channel(params);
  Bench bench("top_multi_output_stall", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, all, true);
  bench.run(settle - bench.cycle());

  ReadyPattern low;
  low.kind = ReadyPattern::kRandom;
  low.probability = 0;
  for (const Phase &p : phases) {
    bench.sink().set_pattern(low);
    bench.run(p.stall);
    bench.sink().set_pattern(ReadyPattern());
    bench.run(p.release);
  }
  bench.run(60000);
  bench.set_sample_enable(false);
  bench.run(kDrainClocks);

  long seen_total = 0, dropped_total = 0;
  for (int k = 0; k < kCarriers; ++k) {
    const double rate = params.carriers[k].symbol_rate;
    auto sent = finished(channel.carrier(k), latency_symbols(rate));
    CheckOptions o;
    o.esn0_db = carrier_esn0(params, k);
    o.allow_truncation = true;
    o.min_frames = 1;
    o.required = sent.size();
    board.check_carrier(k, sent_after(channel.carrier(k)), o);

    // a frame may be open only while its last symbols are still on the way
    const auto &frames = board.frames(k);
    for (size_t n = 0; n < frames.size(); ++n) {
      if (frames[n].closed) continue;
      if (n + 1 < frames.size()) bench.error(format("carrier %ld: frame %ld left open before the next", k, long(n)));
      for (const FrameRecord &r : sent)
        if (r.header == frames[n].first.header)
          bench.error(format("carrier %ld: frame with stream id %ld finished upstream but is open on the stream", k,
                             long(r.header & 127)));
    }

    // terminators seen, frames missing after the first delivered one
    long seen = 0, closed = 0;
    for (const OutFrame &f : frames) {
      seen += f.truncated;
      closed += f.closed && !f.truncated;
    }
    long missing = 0;
    if (!frames.empty()) {
      size_t first = sent.size();
      for (size_t n = 0; n < sent.size(); ++n)
        if (sent[n].header == frames.front().first.header) first = n;
      for (size_t n = first; n < sent.size(); ++n) {
        bool found = false;
        for (const OutFrame &f : frames) found |= f.first.header == sent[n].header;
        missing += !found;
      }
    }
    const uint32_t counted = read_counter(bench, k, Counter::kTrunc);
    const uint32_t delivered = read_counter(bench, k, Counter::kFrames);
    const uint32_t sticky = bench.read(SIR_RF_CAR_ADDR(uint32_t(k), SIR_RF_STICKY));
    if (long(counted) < seen || long(counted) > seen + missing)
      bench.error(format("carrier %ld: TRUNC counter %ld, %ld terminators seen, %ld frames missing", k, counted, seen,
                         missing));
    if (counted && !(sticky & kStickyTrunc)) bench.error(format("carrier %ld: truncations without the sticky bit", k));
    if (long(delivered) != closed)
      bench.error(format("carrier %ld: FRAMES counter %ld, stream closed %ld whole frames", k, delivered, closed));
    std::printf("  carrier %2d: %3zu frames, %ld truncated on the stream, TRUNC %u, %ld missing\n", k, frames.size(),
                seen, counted, missing);
    seen_total += seen;
    dropped_total += long(counted) - seen;
  }
  std::printf("  %ld terminators, %ld frames dropped whole\n", seen_total, dropped_total);
  if (seen_total == 0) bench.error("the stalls truncated no frame, so the case was not reached");
  for (int k = 0; k < kCarriers; ++k) expect_no_overflow(bench, k);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Full plan with every header wait at once
// ----------------------------------------------------------------------------
// Sixteen carriers from 3 to 35 Msym/s, every one at SPSFRAC 255 (2.996
// samples per symbol), which carries the most filtered rate per symbol. The
// symbol rates sum to 127.78 Msym/s, just within the 128 Msym/s rule, and the
// filtered rate is 382.84 MS/s. No plan within the symbol-rate rule can pass
// 3 x 128 = 384 MS/s, because no carrier reaches 3 samples per symbol, so
// this is as near to the 400 MS/s rule as the two rules allow. Frames are
// placed so that one header of every carrier ends on the sample bus in the
// same clock, the header of the fourth frame of the slowest carriers. That is
// the latest first frame of a carrier whose first header fails, one frame
// later than with an immediate retune because the confirming frame is
// discarded. Steering is off, so each carrier's stream must equal its stream
// in a run where it is the only enabled carrier.
struct PlanLane {
  double rate;
  int modulation;
  int rolloff;
  bool pilots;
  int ratio = 0;  // 0 for the testbench's rule
};

constexpr int kFullLeadIn = 256;           // filler symbols ahead of the first SOF
constexpr int kHeaderEnd = sir::kSofLen + sir::kHdrLen;
constexpr int kPlainFrame = kHeaderEnd + sir::kBlockLen;
constexpr double kFullReady = 0.5;         // TREADY high probability
constexpr int kAlignedFrame = 3;           // frame of the slowest carrier whose header sets the common clock

const int kPlanModulations[kCarriers] = {sir::kQpsk, sir::k8psk, sir::kBpsk, sir::k8psk, sir::kQpsk, sir::kBpsk,
                                         sir::k8psk, sir::kQpsk, sir::kBpsk, sir::k8psk, sir::kQpsk, sir::kBpsk,
                                         sir::k8psk, sir::kQpsk, sir::kBpsk, sir::k8psk};

std::vector<PlanLane> full_plan() {
  const int ratios[kCarriers] = {2, 3, 24, 6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 24, 24, 24};
  std::vector<PlanLane> lanes;
  for (int k = 0; k < kCarriers; ++k)
    lanes.push_back({plan_symbol_rate(ratios[k], 255), kPlanModulations[k], k < 2 ? k : k % 4, (k & 1) != 0, ratios[k]});
  return lanes;
}

// Two carriers at 50 Msym/s (R = 2, SPSFRAC 32) and fourteen at the highest
// equal rate that keeps the sum within 128 Msym/s (R = 53, SPSFRAC 2,
// 1.9969 Msym/s), 127.96 Msym/s in all. The fast pair uses roll-off 0.35 and
// 0.2, because the roll-off 0.05 case has tests of its own.
std::vector<PlanLane> worst_plan(int first = 0, int second = 1) {
  std::vector<PlanLane> lanes;
  for (int k = 0; k < kCarriers; ++k) {
    if (k == first)
      lanes.push_back({plan_symbol_rate(2, 32), sir::kQpsk, 3, (k & 1) != 0, 2});
    else if (k == second)
      lanes.push_back({plan_symbol_rate(2, 32), sir::k8psk, 2, (k & 1) != 0, 2});
    else
      lanes.push_back({plan_symbol_rate(53, 2), kPlanModulations[k], k % 4, (k & 1) != 0, 53});
  }
  return lanes;
}

// Carriers side by side from -200 MHz with equal guards
std::vector<double> place(const std::vector<PlanLane> &lanes) {
  double occupied = 0;
  for (const PlanLane &l : lanes) occupied += l.rate * (1 + sir::rolloff_value(l.rolloff));
  const double guard = (400e6 - occupied) / double(lanes.size());
  std::vector<double> centres;
  double edge = -200e6 + guard / 2;
  for (const PlanLane &l : lanes) {
    const double width = l.rate * (1 + sir::rolloff_value(l.rolloff));
    centres.push_back(edge + width / 2);
    edge += width + guard;
  }
  return centres;
}

struct Aligned {
  ChannelParams params;
  std::vector<int> frame;      // per carrier, the frame whose header ends at the common clock
  uint64_t header_clock = 0;   // that clock
};

// The header of frame slow_frame of the slowest carrier sets the common clock
Aligned aligned_channel(const std::vector<PlanLane> &lanes, double run_seconds, uint64_t seed, int slow_frame) {
  Aligned a;
  double slowest = lanes[0].rate;
  for (const PlanLane &l : lanes) slowest = std::min(slowest, l.rate);
  const double header_end = (kFullLeadIn + slow_frame * kPlainFrame + kHeaderEnd) / slowest;
  a.header_clock = uint64_t(std::llround(header_end * sir::kSampleRate));
  const std::vector<double> centres = place(lanes);
  for (size_t k = 0; k < lanes.size(); ++k) {
    const PlanLane &l = lanes[k];
    CarrierParams c;
    c.symbol_rate = l.rate;
    c.frequency = centres[k];
    c.rolloff = l.rolloff;
    c.freq_offset = 0.001 * l.rate;
    c.phase = 0.2 + 0.37 * double(k);
    c.seed = seed * 100 + k;
    const double target = header_end * l.rate;
    const int before = int((target - kHeaderEnd - kFullLeadIn) / kPlainFrame);
    const int after = std::max(1, int((run_seconds - header_end) * l.rate / kPlainFrame) + 2);
    for (int n = 0; n <= before + after; ++n) {
      FrameSpec f;
      f.fields.modulation = l.modulation;
      f.fields.pilots = l.pilots;
      f.fields.code = n & 7;
      f.fields.stream = n & 127;
      c.frames.push_back(f);
    }
    c.frames.front().gap_before = int(std::lround(target - kHeaderEnd - double(before) * kPlainFrame));
    c.default_frame = c.frames.back();
    c.number_streams = true;
    a.params.carriers.push_back(c);
    a.frame.push_back(before);
  }
  a.params.reference = 0;
  a.params.esn0_db = 18;
  a.params.seed = seed;
  return a;
}

// Settings of every lane, with its own CIC ratio where it names one
std::vector<CarrierSettings> lane_settings(const Aligned &a, const std::vector<PlanLane> &lanes) {
  std::vector<CarrierSettings> all;
  for (size_t k = 0; k < lanes.size(); ++k) {
    CarrierPlan plan = plan_for(a.params.carriers[k], int(lanes.size()));
    plan.ratio = lanes[k].ratio;
    all.push_back(compute_settings(plan));
  }
  return all;
}

ReadyPattern full_plan_ready() {
  ReadyPattern p;
  p.kind = ReadyPattern::kRandom;
  p.probability = kFullReady;
  p.seed = 741;
  return p;
}

// Index of the sent frame that the carrier delivered first, -1 for none
int first_delivered(const Scoreboard &board, int k, sir::CarrierSource &source) {
  for (const OutFrame &f : board.frames(k))
    if (f.closed && !f.truncated)
      for (const FrameRecord &r : source.frames())
        if (r.header == f.first.header) return r.index;
  return -1;
}

void expect_clean_counters(Bench &bench, int carrier) {
  expect_no_overflow(bench, carrier);
  const uint32_t skips = read_counter(bench, carrier, Counter::kSkip);
  const uint32_t truncations = read_counter(bench, carrier, Counter::kTrunc);
  if (skips || truncations)
    bench.error(format("carrier %ld: SKIP counter %ld, TRUNC counter %ld, both must stay zero", carrier, skips,
                       truncations));
}

std::string full_plan_shared(const Aligned &a, const std::vector<CarrierSettings> &all, uint64_t clocks,
                             const std::string &test) {
  sir::Channel channel(a.params);
  Streams streams;
  std::vector<std::string> problems;
  {
    Bench bench(test + " shared", kRandSeed, clocks + 40000);
    Scoreboard board(bench);
    attach(bench, board, streams);
    bench.set_channel(&channel);
    bench.sink().set_pattern(full_plan_ready());
    bring_up(bench, all, false);
    bench.run(clocks - bench.cycle());

    // every carrier against the model
    for (int k = 0; k < kCarriers; ++k) {
      const double rate = a.params.carriers[k].symbol_rate;
      CheckOptions o;
      o.esn0_db = carrier_esn0(a.params, k);
      o.min_frames = 1;
      o.required = finished(channel.carrier(k), latency_symbols(rate)).size();
      CarrierResult r = board.check_carrier(k, channel.carrier(k).frames(), o);
      print_carrier_status(bench, k);
      std::printf("  carrier %2d: %.3f Msym/s, %d frames checked, %ld bit errors in %ld bits (bound %ld)\n", k,
                  rate / 1e6, r.frames_checked, r.bit_errors, r.bits, r.bound);
      expect_clean_counters(bench, k);
      const int first = first_delivered(board, k, channel.carrier(k));
      if (first > kAlignedFrame)
        bench.error(format("carrier %ld: first frame delivered is frame %ld, frame %ld at the latest", k, first,
                           kAlignedFrame));
    }

    // cover: each window runs from the clock in which the aligned header's last
    // sample is on the bus to the clock of its frame's first beat
    uint64_t latest_start = 0, earliest_end = UINT64_MAX;
    int seen = 0, undelivered = 0;
    for (int k = 0; k < kCarriers; ++k) {
      const CarrierParams &c = a.params.carriers[k];
      for (const FrameRecord &r : channel.carrier(k).frames()) {
        if (r.index != a.frame[k]) continue;
        const uint64_t start = uint64_t(double(r.first_symbol + kHeaderEnd) / c.symbol_rate * sir::kSampleRate);
        uint64_t end = UINT64_MAX;
        for (const OutFrame &f : board.frames(k))
          if (f.first.header == r.header && f.first_cycle > start) {
            end = f.first_cycle;
            break;
          }
        std::printf("  carrier %2d: header of frame %d ends at clock %llu, first beat %s%llu\n", k, a.frame[k],
                    (unsigned long long)start, end == UINT64_MAX ? "never, " : "at ",
                    (unsigned long long)(end == UINT64_MAX ? 0 : end));
        latest_start = std::max(latest_start, start);
        earliest_end = std::min(earliest_end, end);
        undelivered += end == UINT64_MAX;
        ++seen;
      }
    }
    if (seen != kCarriers) problems.push_back("test setup: an aligned frame was never sent");
    if (undelivered == 0 && latest_start < earliest_end)
      std::printf("  cover: all 16 headers in flight from clock %llu to %llu\n", (unsigned long long)latest_start,
                  (unsigned long long)earliest_end);
    else
      problems.push_back(format("cover point not reached: %ld aligned frames never started on the stream, windows "
                                "from clock %ld to %ld",
                                undelivered, long(latest_start), long(earliest_end == UINT64_MAX ? 0 : earliest_end)));
    for (const std::string &p : problems) std::printf("  error: %s\n", p.c_str());
    std::vector<int> carriers;
    for (int k = 0; k < kCarriers; ++k) carriers.push_back(k);
    return pack_beats(bench, problems, streams.beats, carriers);
  }
}

std::string full_plan_alone(const Aligned &a, const std::vector<CarrierSettings> &all, int k, uint64_t clocks,
                            const std::string &test) {
  std::vector<CarrierSettings> alone = all;
  for (int j = 0; j < kCarriers; ++j) alone[j].enable = j == k;
  sir::Channel channel(a.params);
  Streams own;
  std::vector<std::string> problems;
  Bench bench(test + " alone run of carrier " + std::to_string(k), kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  attach(bench, board, own);
  bench.set_channel(&channel);
  bench.sink().set_pattern(full_plan_ready());
  bring_up(bench, alone, false);
  bench.run(clocks - bench.cycle());
  print_carrier_status(bench, k);
  for (int j = 0; j < kCarriers; ++j)
    if (j != k && !own.beats[j].empty()) problems.push_back("beats on disabled carrier " + std::to_string(j));

  // The alone run against the model as well, so that a fault of the carrier's
  // own loops is told apart from one of sharing. A slow carrier's run can end
  // before its first frame closes.
  CheckOptions o;
  o.esn0_db = carrier_esn0(a.params, k);
  o.min_frames = 0;
  o.required = finished(channel.carrier(k), latency_symbols(a.params.carriers[k].symbol_rate)).size();
  CarrierResult r = board.check_carrier(k, channel.carrier(k).frames(), o);
  std::printf("  carrier %2d alone: %d frames checked, %ld bit errors in %ld bits (bound %ld), first frame %d\n", k,
              r.frames_checked, r.bit_errors, r.bits, r.bound, first_delivered(board, k, channel.carrier(k)));

  // the comparison must reach past the aligned header
  uint32_t header = 0;
  for (const FrameRecord &r : channel.carrier(k).frames())
    if (r.index == a.frame[k]) header = r.header;
  bool reached = false;
  for (const Beat &b : own.beats[k]) reached |= sir::unpack_tuser(b.user).sof && sir::unpack_tuser(b.user).header == header;
  if (!reached) problems.push_back(format("alone run of carrier %ld ended before its frame %ld started on the stream", k,
                                          a.frame[k]));
  return pack_beats(bench, problems, own.beats, {k});
}

// The alone run of carrier k must be a prefix of its shared stream
void compare_alone(const ChildResult &child, int k, const Streams &shared, std::vector<std::string> &failures) {
  Streams own;
  std::printf("  -- alone run of carrier %d\n%s", k, child.log.c_str());
  const std::string failure = unpack_beats(child, own.beats);
  if (!failure.empty()) failures.push_back("alone run of carrier " + std::to_string(k) + ": " + failure);
  if (own.beats[k].empty()) {
    failures.push_back("alone run of carrier " + std::to_string(k) + ": no beat delivered, so nothing was compared");
    return;
  }
  const std::string diff = compare_beats(own.beats[k], shared.beats[k], false, "alone", "shared");
  std::printf("  carrier %2d: %zu beats alone, %zu shared%s\n", k, own.beats[k].size(), shared.beats[k].size(),
              diff.empty() ? ", alone run is a prefix of the shared run" : "");
  if (!diff.empty()) failures.push_back("carrier " + std::to_string(k) + " alone against shared: " + diff);
}

// Shared run and one alone run per carrier of alone (every carrier when empty),
// each alone run a prefix of the shared stream
void run_aligned(const std::string &test, const std::vector<PlanLane> &lanes, uint64_t seed,
                 std::vector<int> alone = {}) {
  if (alone.empty())
    for (int k = 0; k < kCarriers; ++k) alone.push_back(k);
  double slowest = lanes[0].rate;
  for (const PlanLane &l : lanes) slowest = std::min(slowest, l.rate);

  // the slowest carrier's aligned frame must have left whole
  const double header_end = (kFullLeadIn + kAlignedFrame * kPlainFrame + kHeaderEnd) / slowest;
  const double run_seconds = header_end + (sir::kBlockLen + 60) / slowest + 30000 / sir::kSampleRate;
  const uint64_t shared_clocks = uint64_t(run_seconds * sir::kSampleRate);
  const Aligned a = aligned_channel(lanes, run_seconds, seed, kAlignedFrame);
  const std::vector<CarrierSettings> all = lane_settings(a, lanes);
  check_plan(all);
  for (size_t k = 0; k < lanes.size(); ++k)
    if (std::fabs(plan_symbol_rate(all[k]) - lanes[k].rate) > 1)
      throw TestFailure(format("test setup: carrier %ld runs at %ld sym/s, the plan check sees %ld", long(k),
                               long(lanes[k].rate), long(plan_symbol_rate(all[k]))));
  std::printf("  headers aligned at clock %llu\n", (unsigned long long)a.header_clock);

  std::vector<std::function<std::string()>> jobs;
  jobs.push_back([&a, &all, shared_clocks, test] { return full_plan_shared(a, all, shared_clocks, test); });
  uint64_t total = shared_clocks;
  for (int k : alone) {
    const uint64_t clocks = a.header_clock + 20000 + uint64_t(100 * sir::kSampleRate / lanes[k].rate);
    total += clocks;
    jobs.push_back([&a, &all, k, clocks, test] { return full_plan_alone(a, all, k, clocks, test); });
  }
  std::printf("  %llu clocks in all: shared run %llu, %zu alone runs, %d at a time\n", (unsigned long long)total,
              (unsigned long long)shared_clocks, alone.size(), runner_settings().jobs);
  std::fflush(stdout);
  const std::vector<ChildResult> children = run_children(jobs);

  std::vector<std::string> failures;
  Streams shared;
  std::printf("  -- shared run\n%s", children[0].log.c_str());
  std::string failure = unpack_beats(children[0], shared.beats);
  if (!failure.empty()) failures.push_back("shared run: " + failure);
  for (size_t j = 0; j < alone.size(); ++j) compare_alone(children[j + 1], alone[j], shared, failures);
  fail_on(failures);
}

Register full_plan_test(
    "top_multi_full_plan", [] { run_aligned("top_multi_full_plan", full_plan(), 741); }, true);

// The same shared run with the alone runs of the two fastest carriers and
// of the slowest one with pilots. The comparison of every carrier is the
// long top_multi_full_plan.
Register full_plan_short("top_multi_full_plan_subset",
                         [] { run_aligned("top_multi_full_plan_subset", full_plan(), 741, {0, 1, 15}); });

// ----------------------------------------------------------------------------
// Worst plan of the two rules
// ----------------------------------------------------------------------------
// The plan check's worst accepted plan for the header jobs: two carriers at
// 50 Msym/s and fourteen as fast as both rules allow, with one header of every
// carrier ending in the same clock, as in the full-plan test.
Register worst_plan_test(
    "top_multi_worst_plan_aligned", [] { run_aligned("top_multi_worst_plan_aligned", worst_plan(), 761); }, true);

// ----------------------------------------------------------------------------
// Two fast carriers on one lane
// ----------------------------------------------------------------------------
// The job engine of the frame synchronizer serves the even carriers on one
// lane and the odd ones on the other. Here the two 50 Msym/s carriers of the
// worst plan have one parity and share a lane, and the other fourteen run at
// the worst plan's 1.9969 Msym/s. The pair sends equal plain frames from the
// same symbol, so all its headers end in the same clock, and the first header
// of every slow carrier ends in that clock too.
//
// The pair uses roll-off 0.35 and 0.2, as in the worst plan. Only the pair
// has alone runs, which must be prefixes of the shared run. The slower
// carriers are compared with the model only, because their alone runs would
// take longer than the whole test.
constexpr const char *kFastPairTest = "top_multi_fast_same_lane";
constexpr uint64_t kFastPairTail = 80000;  // clocks after the common header clock

std::vector<PlanLane> fast_pair_plan(int first, int second) { return worst_plan(first, second); }

std::string fast_pair_shared(const Aligned &a, const std::vector<CarrierSettings> &all, int first, int second,
                             uint64_t clocks, const std::string &test) {
  sir::Channel channel(a.params);
  Streams streams;
  std::vector<std::string> problems;
  Bench bench(test + " shared run, pair " + std::to_string(first) + " and " +
                  std::to_string(second),
              kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  attach(bench, board, streams);
  bench.set_channel(&channel);
  bench.sink().set_pattern(full_plan_ready());
  bring_up(bench, all, false);
  bench.run(clocks - bench.cycle());

  // every carrier against the model, those with three finished frames must deliver
  for (int k = 0; k < kCarriers; ++k) {
    const double rate = a.params.carriers[k].symbol_rate;
    CheckOptions o;
    o.esn0_db = carrier_esn0(a.params, k);
    o.required = finished(channel.carrier(k), latency_symbols(rate)).size();
    o.min_frames = o.required >= 3 ? 1 : 0;
    CarrierResult r = board.check_carrier(k, channel.carrier(k).frames(), o);
    const int first_frame = first_delivered(board, k, channel.carrier(k));
    print_carrier_status(bench, k);
    std::printf("  carrier %2d: %.3f Msym/s, %zu frames finished, %d checked, first %d, %ld bit errors in %ld bits "
                "(bound %ld)\n",
                k, rate / 1e6, o.required, r.frames_checked, first_frame, r.bit_errors, r.bits, r.bound);
    expect_clean_counters(bench, k);
    if (o.min_frames && first_frame > 2)
      bench.error(format("carrier %ld: first frame delivered is frame %ld, frame 2 at the latest", k, first_frame));
  }

  // the pair's frames of the common clock on the stream
  for (int k : {first, second})
    for (const FrameRecord &r : channel.carrier(k).frames()) {
      if (r.index != a.frame[k]) continue;
      const double rate = a.params.carriers[k].symbol_rate;
      const uint64_t start = uint64_t(double(r.first_symbol + kHeaderEnd) / rate * sir::kSampleRate);
      uint64_t beat = 0;
      for (const OutFrame &f : board.frames(k))
        if (f.first.header == r.header && f.first_cycle > start && !beat) beat = f.first_cycle;
      std::printf("  carrier %2d: header of frame %d ends at clock %llu, first beat at %llu\n", k, a.frame[k],
                  (unsigned long long)start, (unsigned long long)beat);
      if (!beat) problems.push_back(format("carrier %ld: frame %ld of the common header clock never started", k,
                                           a.frame[k]));
    }
  for (const std::string &p : problems) std::printf("  error: %s\n", p.c_str());
  return pack_beats(bench, problems, streams.beats, {first, second});
}

// Each pair runs its own shared run with alone runs of the pair only
void run_fast_pairs(const std::string &test, const std::vector<std::array<int, 2>> &pairs, uint64_t seed) {
  const size_t count = pairs.size();
  std::vector<Aligned> cases(count);
  std::vector<std::vector<CarrierSettings>> settings(count);
  std::vector<uint64_t> shared_clocks(count);
  std::vector<std::function<std::string()>> jobs;
  for (size_t c = 0; c < count; ++c) {
    const int first = pairs[c][0], second = pairs[c][1];
    const auto lanes = fast_pair_plan(first, second);
    double slowest = lanes[0].rate;
    for (const PlanLane &l : lanes) slowest = std::min(slowest, l.rate);
    const double header_end = (kFullLeadIn + kHeaderEnd) / slowest;
    const double run_seconds = header_end + double(kFastPairTail) / sir::kSampleRate;
    shared_clocks[c] = uint64_t(run_seconds * sir::kSampleRate);
    cases[c] = aligned_channel(lanes, run_seconds, seed + c, 0);
    cases[c].params.reference = first;  // 18 dB at 50 Msym/s, more on the slower carriers
    settings[c] = lane_settings(cases[c], lanes);
    check_plan(settings[c]);
    const CarrierParams &p = cases[c].params.carriers[first], &q = cases[c].params.carriers[second];
    if (p.symbol_rate != q.symbol_rate || p.frames.front().gap_before != q.frames.front().gap_before ||
        cases[c].frame[first] != cases[c].frame[second])
      throw TestFailure("test setup: the frames of the fast pair are not aligned");
    std::printf("  pair %d and %d: headers aligned at clock %llu, shared run %llu clocks\n", first, second,
                (unsigned long long)cases[c].header_clock, (unsigned long long)shared_clocks[c]);
  }
  for (size_t c = 0; c < count; ++c) {
    const Aligned &a = cases[c];
    const std::vector<CarrierSettings> &all = settings[c];
    const int first = pairs[c][0], second = pairs[c][1];
    const uint64_t clocks = shared_clocks[c];
    jobs.push_back([&a, &all, first, second, clocks, test] { return fast_pair_shared(a, all, first, second, clocks, test); });
    for (int k : {first, second}) {
      const uint64_t alone = a.header_clock + 20000 + uint64_t(100 * sir::kSampleRate / a.params.carriers[k].symbol_rate);
      jobs.push_back([&a, &all, k, alone, test] { return full_plan_alone(a, all, k, alone, test); });
    }
  }
  std::fflush(stdout);
  const std::vector<ChildResult> children = run_children(jobs);

  std::vector<std::string> failures;
  for (size_t c = 0; c < count; ++c) {
    const ChildResult *run = &children[3 * c];
    Streams shared;
    std::printf("  -- shared run, pair %d and %d\n%s", pairs[c][0], pairs[c][1], run->log.c_str());
    std::string failure = unpack_beats(*run, shared.beats);
    if (!failure.empty()) failures.push_back(format("shared run of pair %ld and %ld: ", pairs[c][0], pairs[c][1]) + failure);
    for (int j = 0; j < 2; ++j) compare_alone(*++run, pairs[c][j], shared, failures);
  }
  fail_on(failures);
}

Register fast_same_lane(kFastPairTest, [] { run_fast_pairs(kFastPairTest, {{0, 2}, {1, 3}}, 751); });

// The worst plan with its two fast carriers on different lanes, compared
// alone and shared over their frames around the first header of the slow
// carriers. The full comparison of every carrier is the long
// top_multi_worst_plan_aligned.
Register worst_plan_short("top_multi_worst_plan_fast_pair",
                          [] { run_fast_pairs("top_multi_worst_plan_fast_pair", {{0, 1}}, 771); });

// ----------------------------------------------------------------------------
// Plan check at the two limits
// ----------------------------------------------------------------------------
constexpr uint32_t kSymbolReason = SIR_RF_STATUS_REFUSED_SYMRATE_MASK;

uint32_t plan_word(int ratio, int spsfrac, int credit) {
  CarrierSettings s;
  s.enable = true;
  s.rolloff = 3;
  s.ratio = ratio;
  s.sps_frac = spsfrac;
  s.credit = credit;
  return s.words()[0];
}

// Restart of carrier k with a new word 0 that the plan check must refuse for
// the given reasons (STATUS bits), with every other effect of section 5.5.
void expect_refused(Bench &bench, int carrier, uint32_t word, uint32_t reasons, const std::string &what) {
  bench.write(SIR_RF_INT_STATUS, SIR_RF_EVT_REFUSED_MASK);
  bench.write(SIR_RF_INT_ENABLE, SIR_RF_EVT_REFUSED_MASK);
  bench.write(SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_STICKY), SIR_RF_EVT_REFUSED_MASK);
  bench.run(kRestartGuard + 64);
  const uint32_t generations = bench.read(SIR_RF_GEN);
  std::vector<uint32_t> active;
  for (int k = 0; k < kCarriers; ++k)
    for (int w = 0; w < kCfgWords; ++w) active.push_back(bench.read(SIR_RF_CAR_ADDR(uint32_t(k), SIR_RF_ACT + 4u * w)));
  if (bench.irq()) bench.error(what + ": irq high before the restart");

  bench.write(carrier_word_addr(carrier, 0), word);
  ApbResult r = bench.access(true, SIR_RF_RESTART, uint32_t(carrier) | SIR_RF_RESTART_GO_MASK);
  if (!r.slverr) bench.error(what + ": restart ended without PSLVERR");
  bench.run(4);
  const uint32_t status = bench.read(SIR_RF_STATUS);
  const uint32_t refused_car = (status & SIR_RF_STATUS_REFUSED_CAR_MASK) >> SIR_RF_STATUS_REFUSED_CAR_LSB;
  std::printf("  %s: PSLVERR %d, STATUS 0x%08x\n", what.c_str(), int(r.slverr), status);
  if (refused_car != uint32_t(carrier))
    bench.error(what + format(": STATUS 0x%08lx names carrier %ld, refused carrier %ld", long(status), long(refused_car),
                              carrier));
  const uint32_t groups[4] = {kSymbolReason, SIR_RF_STATUS_REFUSED_RATE_MASK, SIR_RF_STATUS_REFUSED_CREDIT_MASK,
                              SIR_RF_STATUS_REFUSED_RANGE_MASK};
  for (uint32_t group : groups) {
    if ((reasons & group) && !(status & group))
      bench.error(what + format(": STATUS 0x%08lx lacks the reason in bits 0x%08lx", long(status), long(group)));
    if (!(reasons & group) && (status & group))
      bench.error(what + format(": STATUS 0x%08lx gives a reason in bits 0x%08lx that does not hold", long(status),
                                long(group)));
  }
  if (!(bench.read(SIR_RF_INT_STATUS) & SIR_RF_EVT_REFUSED_MASK)) bench.error(what + ": INT_STATUS.REFUSED clear");
  if (!(bench.read(SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_STICKY)) & SIR_RF_EVT_REFUSED_MASK))
    bench.error(what + ": STICKY.REFUSED of the refused carrier is clear");
  if (!bench.irq()) bench.error(what + ": irq low after the refusal with REFUSED enabled");
  if (bench.read(SIR_RF_GEN) != generations) bench.error(what + ": GEN changed by the refused restart");
  size_t n = 0;
  for (int k = 0; k < kCarriers; ++k)
    for (int w = 0; w < kCfgWords; ++w, ++n) {
      const uint32_t now = bench.read(SIR_RF_CAR_ADDR(uint32_t(k), SIR_RF_ACT + 4u * w));
      if (now != active[n])
        bench.error(what + format(": ACT%ld of carrier %ld changed from 0x%08lx to 0x%08lx", w, k, long(active[n]),
                                  long(now)));
    }
  bench.write(SIR_RF_INT_STATUS, SIR_RF_EVT_REFUSED_MASK);
  bench.run(4);
  if (bench.irq()) bench.error(what + ": irq still high after INT_STATUS.REFUSED was cleared");
}

// Restarts of the listed carriers with their word 0 alone, each must be accepted
void expect_accepted(Bench &bench, const std::vector<uint32_t> &words, const std::string &what) {
  for (size_t k = 0; k < words.size(); ++k) {
    bench.write(carrier_word_addr(int(k), 0), words[k]);
    if (bench.access(true, SIR_RF_RESTART, uint32_t(k) | SIR_RF_RESTART_GO_MASK).slverr)
      bench.error(what + ": restart of carrier " + std::to_string(k) + " refused");
  }
}

// Reasons that the plan check gives for a plan, from the rate sums of its
// enabled carriers
uint32_t plan_reasons(const std::vector<std::array<int, 2>> &plan) {
  long weight = 0, symbol_weights = 0;
  for (const auto &c : plan) {
    weight += (65536 + c[0] - 1) / c[0];
    symbol_weights += symbol_weight(c[0], c[1]);
  }
  return (weight > long(SIR_RF_RATE_LIMIT) ? SIR_RF_STATUS_REFUSED_RATE_MASK : 0) |
         (symbol_weights > long(SIR_RF_SYM_LIMIT) ? kSymbolReason : 0);
}

double exact_symbol_weight(const std::vector<std::array<int, 2>> &plan) {
  double sum = 0;
  for (const auto &c : plan) sum += exact_symbol_weight(c[0], c[1]);
  return sum;
}

// A refused plan must lie past the rounding tolerance of the symbol-rate rule,
// so that its refusal does not depend on the rounding
void expect_past_tolerance(const std::vector<std::array<int, 2>> &plan, const char *what) {
  const double exact = exact_symbol_weight(plan);
  if (exact <= double(SIR_RF_SYM_LIMIT) || !(plan_reasons(plan) & kSymbolReason))
    throw TestFailure(std::string("test setup: ") + what + format(" weighs %ld exactly, not past %ld", long(exact),
                                                                  long(SIR_RF_SYM_LIMIT)));
}

// Four parts, each from reset. The full plan is accepted, and of the steps of
// one carrier's RATIO down by one or SPSFRAC down by one that take the plan
// past the tolerance of the symbol-rate rule or past the sample-rate rule, the
// one that adds the least symbol rate is refused. Two 50 Msym/s carriers are
// accepted and a third is refused although the three weigh 318.75 MS/s. A plan
// of exactly 128 Msym/s (50, 50, 25, 2 and 1 Msym/s, every one at SPSFRAC 32)
// is accepted, and its slowest carrier at SPSFRAC 29 (128.0055 Msym/s) is
// refused, the least SPSFRAC step past the 128.0047 Msym/s that the rounding
// can accept. The last part is the example of the specification, two carriers
// at R = 2 and fourteen at R = 50 (exactly 128 Msym/s, weight 631628) accepted
// and one of the fourteen at R = 49 (weight 631829) refused.
Register plan_refused("top_multi_plan_refused", [] {
  const std::vector<PlanLane> lanes = full_plan();
  const Aligned a = aligned_channel(lanes, 1e-4, 742, kAlignedFrame);
  const std::vector<CarrierSettings> all = lane_settings(a, lanes);
  check_plan(all);

  // the least step past a limit
  std::vector<std::array<int, 2>> full;
  double symbols = 0;
  for (const CarrierSettings &s : all) {
    full.push_back({s.ratio, s.sps_frac});
    symbols += plan_symbol_rate(s);
  }
  int step_carrier = -1;
  std::vector<std::array<int, 2>> stepped;
  double least = 1e30;
  for (int k = 0; k < kCarriers; ++k) {
    const int ratio = all[k].ratio, spsfrac = all[k].sps_frac;
    const int candidates[2][2] = {{ratio - 1, spsfrac}, {ratio, spsfrac - 1}};
    for (const auto &c : candidates) {
      if (c[0] < 2 || c[1] < 0) continue;
      std::vector<std::array<int, 2>> plan = full;
      plan[k] = {c[0], c[1]};
      const double added = plan_symbol_rate(c[0], c[1]) - plan_symbol_rate(all[k]);
      const bool past = exact_symbol_weight(plan) > double(SIR_RF_SYM_LIMIT) ||
                        (plan_reasons(plan) & SIR_RF_STATUS_REFUSED_RATE_MASK);
      if (past && added < least) {
        least = added;
        step_carrier = k;
        stepped = plan;
      }
    }
  }
  if (step_carrier < 0) throw TestFailure("test setup: no step takes the full plan past a limit");
  expect_past_tolerance(stepped, "the full plan's step");
  std::vector<std::string> failures;
  const uint32_t step_reasons = plan_reasons(stepped);
  std::printf("  full plan %.4f Msym/s, exact weight %.2f; carrier %d to R = %d, SPSFRAC %d gives %.4f Msym/s, exact "
              "weight %.2f, reasons 0x%08x\n",
              symbols / 1e6, exact_symbol_weight(full), step_carrier, stepped[step_carrier][0],
              stepped[step_carrier][1], (symbols + least) / 1e6, exact_symbol_weight(stepped), step_reasons);
  {
    Bench bench("top_multi_plan_refused full plan", kRandSeed, 200000);
    bring_up(bench, all, false);
    CarrierSettings changed = all[step_carrier];
    changed.ratio = stepped[step_carrier][0];
    changed.sps_frac = stepped[step_carrier][1];
    expect_refused(bench, step_carrier, changed.words()[0], step_reasons, "full plan one step past");
    carry_errors(bench, failures, bench.name().c_str());
  }

  // three carriers at 50 Msym/s
  {
    const std::vector<std::array<int, 2>> three = {{2, 32}, {2, 32}, {2, 32}};
    expect_past_tolerance(three, "three carriers at 50 Msym/s");
    Bench bench("top_multi_plan_refused three at 50 Msym/s", kRandSeed, 200000);
    bench.reset(8);
    bench.run(16);
    const uint32_t fast = plan_word(2, 32, 4);
    expect_accepted(bench, {fast, fast}, "two carriers at 50 Msym/s");
    expect_refused(bench, 2, fast, plan_reasons(three), "third carrier at 50 Msym/s, 150 Msym/s and 318.75 MS/s");
    carry_errors(bench, failures, bench.name().c_str());
  }

  // exactly 128 Msym/s, then the slowest carrier past the tolerance
  {
    const int ratios[5] = {2, 2, 4, 50, 100};
    constexpr int kPastSpsfrac = 29;
    double sum = 0;
    std::vector<std::array<int, 2>> plan;
    std::vector<uint32_t> words;
    for (int ratio : ratios) {
      sum += plan_symbol_rate(ratio, 32);
      plan.push_back({ratio, 32});
      words.push_back(plan_word(ratio, 32, 4));
    }
    std::vector<std::array<int, 2>> past = plan;
    past[4][1] = kPastSpsfrac;
    std::vector<std::array<int, 2>> nearer = plan;
    nearer[4][1] = kPastSpsfrac + 1;
    std::printf("  plan at %.6f Msym/s, carrier 4 at SPSFRAC %d gives %.6f Msym/s, exact weight %.2f\n", sum / 1e6,
                kPastSpsfrac, (sum - plan_symbol_rate(100, 32) + plan_symbol_rate(100, kPastSpsfrac)) / 1e6,
                exact_symbol_weight(past));
    if (std::fabs(sum - kSymbolLimit) > 1e-3 || plan_reasons(plan))
      throw TestFailure("test setup: the plan is not at 128 Msym/s within both rules");
    expect_past_tolerance(past, "carrier 4 at SPSFRAC 29");
    if (exact_symbol_weight(nearer) > double(SIR_RF_SYM_LIMIT))
      throw TestFailure("test setup: SPSFRAC 29 is not the least step past the tolerance");
    Bench bench("top_multi_plan_refused exactly 128 Msym/s", kRandSeed, 200000);
    bench.reset(8);
    bench.run(16);
    expect_accepted(bench, words, "plan of exactly 128 Msym/s");
    expect_refused(bench, 4, plan_word(100, kPastSpsfrac, 4), plan_reasons(past),
                   "slowest carrier at SPSFRAC 29, 128.0055 Msym/s");
    carry_errors(bench, failures, bench.name().c_str());
  }

  // the example of the specification
  {
    std::vector<std::array<int, 2>> plan;
    std::vector<uint32_t> words;
    for (int k = 0; k < kCarriers; ++k) {
      const int ratio = k < 2 ? 2 : 50;
      plan.push_back({ratio, 32});
      words.push_back(plan_word(ratio, 32, 4));
    }
    std::vector<std::array<int, 2>> past = plan;
    past[15][0] = 49;
    long weight = 0, past_weight = 0;
    for (int k = 0; k < kCarriers; ++k) {
      weight += symbol_weight(plan[k][0], plan[k][1]);
      past_weight += symbol_weight(past[k][0], past[k][1]);
    }
    std::printf("  sixteen carriers at 128 Msym/s weigh %ld, one at R = 49 %ld\n", weight, past_weight);
    if (weight != 631628 || past_weight != 631829 || plan_reasons(plan))
      throw TestFailure("test setup: the weights differ from the example of the specification");
    expect_past_tolerance(past, "one of the fourteen at R = 49");
    Bench bench("top_multi_plan_refused example", kRandSeed, 200000);
    bench.reset(8);
    bench.run(16);
    expect_accepted(bench, words, "sixteen carriers at exactly 128 Msym/s");
    expect_refused(bench, 15, plan_word(49, 32, 4), plan_reasons(past), "carrier 15 at R = 49, 128.0408 Msym/s");
    carry_errors(bench, failures, bench.name().c_str());
  }
  fail_on(failures);
});

}  // namespace
}  // namespace tb
