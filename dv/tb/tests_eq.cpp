// ============================================================================
// tests_eq.cpp : equalizer tap shifts in track
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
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

constexpr int kFrameLength = sir::kSofLen + sir::kHdrLen + sir::kBlockLen;
constexpr double kBoundEsN0 = 9.80;         // QPSK at BER 1e-3
constexpr int kEqLms = 7;                   // LMS step 2^-7
constexpr uint64_t kMainPoll = 64;          // clocks between EQ_MAIN snapshots
constexpr int kCentreTap = 3;
constexpr uint32_t kEqRangeOffset = 0x05C;  // carrier page, RO

// ----------------------------------------------------------------------------
// Moves of the ray
// ----------------------------------------------------------------------------
// The LMS step is raised to 2^-7 so that the equalizer follows a move of the
// ray well ahead of the timing loop and takes up the symbol of delay itself.
struct ShiftPlan {
  int frames = 7;
  RayMove later;    // the ray one symbol later
  RayMove earlier;  // and back
  std::vector<int> header_frames;  // frames whose header sees a shift requested
  uint64_t seed = 1;
};

// ----------------------------------------------------------------------------
// Main tap log
// ----------------------------------------------------------------------------
struct MainRead {
  uint64_t clock = 0;
  uint32_t main = 0;
};

uint32_t read_main(Bench &bench) {
  bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_FREQ_OFFSET));
  return bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_EQ_MAIN)) & ((1u << SIR_RF_EQ_MAIN_W) - 1);
}

// last read at or before a clock
uint32_t main_at(const std::vector<MainRead> &log, uint64_t clock) {
  uint32_t main = kCentreTap;
  for (const MainRead &r : log)
    if (r.clock <= clock) main = r.main;
  return main;
}

// wrong decisions per 64 data symbols of every delivered frame
void print_errors(const Scoreboard &board, const std::vector<FrameRecord> &sent) {
  for (const OutFrame &out : board.frames(0)) {
    for (const FrameRecord &r : sent) {
      if (r.header != out.first.header || r.bits.empty()) continue;
      std::string line;
      const size_t window = 128;
      for (size_t start = 0; start < out.llrs.size() && start < r.bits.size(); start += window) {
        long errors = 0;
        for (size_t i = start; i < start + window && i < out.llrs.size() && i < r.bits.size(); ++i)
          errors += sir::llr_bit(out.llrs[i]) != r.bits[i];
        line += " " + std::to_string(errors);
      }
      std::printf("  frame %d, errors per 64 data symbols:%s\n", r.index, line.c_str());
      break;
    }
  }
}

void print_changes(const std::vector<MainRead> &log, const CarrierParams &c) {
  for (size_t n = 1; n < log.size(); ++n) {
    if (log[n].main == log[n - 1].main) continue;
    const double symbol = double(log[n].clock) / sir::kSampleRate * c.symbol_rate - kLeadIn;
    std::printf("  clock %llu: EQ_MAIN %u -> %u (frame %ld, symbol %ld of the frame on the air)\n",
                (unsigned long long)log[n].clock, log[n - 1].main, log[n].main, long(symbol) / kFrameLength,
                long(symbol) % kFrameLength);
  }
}

// ----------------------------------------------------------------------------
// Run and checks
// ----------------------------------------------------------------------------
void run_shift(const std::string &name, const ShiftPlan &plan) {
  ChannelParams params = ray_channel(plan.frames, plan.later, plan.earlier, 0, plan.seed);
  sir::Channel channel(params);
  const CarrierParams &c = params.carriers[0];
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, plan.frames))) + 20000;
  Bench bench(name, kRandSeed, clocks + clocks / 4 + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  CarrierSettings settings = settings_for(c);
  settings.eq_lms = kEqLms;
  bring_up(bench, settings);

  const long move_symbols = long(kRayPositions - 1) * kRaySources;
  const uint64_t later_start = symbol_clock(c, double(plan.later.start));
  const uint64_t earlier_start = symbol_clock(c, double(plan.earlier.start));
  std::printf("  moves from clock %llu and %llu, %ld symbols each\n", (unsigned long long)later_start,
              (unsigned long long)earlier_start, move_symbols * plan.later.step);

  std::vector<MainRead> log;
  uint32_t range_count = 0;
  uint32_t state = kSearch;
  uint32_t state_at_later = kSearch;
  uint32_t state_at_earlier = kSearch;
  uint64_t next_state = 0;
  while (bench.cycle() < clocks) {
    bench.run(std::min(kMainPoll, clocks - bench.cycle()));
    log.push_back({bench.cycle(), read_main(bench)});
    const ApbResult range_now = bench.access(false, SIR_RF_CAR_ADDR(0u, kEqRangeOffset), 0);
    if (!range_now.slverr && range_now.data != range_count) {
      const double symbol = double(bench.cycle()) / sir::kSampleRate * c.symbol_rate - kLeadIn;
      std::printf("  clock %llu: EQ_RANGE %u -> %u (frame %ld, symbol %ld of the frame on the air)\n",
                  (unsigned long long)bench.cycle(), range_count, range_now.data, long(symbol) / kFrameLength,
                  long(symbol) % kFrameLength);
      range_count = range_now.data;
    }
    if (bench.cycle() >= next_state) {
      const uint32_t now = state_of(bench, 0);
      if (now != state)
        std::printf("  clock %llu: %s\n", (unsigned long long)bench.cycle(), state_name(now));
      state = now;
      next_state = bench.cycle() + kPollClocks;
    }
    if (bench.cycle() < later_start) state_at_later = state;
    if (bench.cycle() < earlier_start) state_at_earlier = state;
  }
  print_changes(log, c);

  // in track at both moves
  if (state_at_later != kTrack)
    bench.error(format("carrier in %s when the ray starts to move later, not in track", state_name(state_at_later)));
  if (state_at_earlier != kTrack)
    bench.error(format("carrier in %s when the ray starts to move back, not in track", state_name(state_at_earlier)));

  // The later ray alone sits two taps past the first one unless the taps
  // shifted one symbol earlier, and the ray back at the first delay sits two
  // taps before it unless they shifted back.
  const uint32_t before = main_at(log, later_start);
  const uint32_t moved = main_at(log, earlier_start);
  const uint32_t back = main_at(log, clocks);
  std::printf("  EQ_MAIN %u before the move, %u with the later ray alone, %u with the ray back\n", before, moved, back);
  if (before != kCentreTap) bench.error(format("EQ_MAIN reads %ld before the ray moves, expected 3", before));
  if (moved != kCentreTap)
    bench.error(format("EQ_MAIN reads %ld with the later ray alone: the taps did not shift one symbol earlier", moved));
  if (back != kCentreTap)
    bench.error(format("EQ_MAIN reads %ld with the ray back: the taps did not shift one symbol later", back));

  // no slip and no shift past the range
  const uint32_t slips = read_counter(bench, 0, Counter::kSlip);
  if (slips != 0) bench.error(format("SLIP counts %ld", slips));
  const ApbResult range = bench.access(false, SIR_RF_CAR_ADDR(0u, kEqRangeOffset), 0);
  if (range.slverr)
    bench.error("EQ_RANGE at carrier offset 0x05C refuses the read (PSLVERR)");
  else if (range.data != 0)
    bench.error(format("EQ_RANGE counts %ld", range.data));

  // every frame from the third on, aligned and within the bound
  std::vector<FrameRecord> sent;
  size_t finished_frames = 0;
  const double margin = latency_symbols(c.symbol_rate);
  for (const FrameRecord &r : channel.carrier(0).frames()) {
    sent.push_back(r);
    if (double(r.first_symbol + sir::frame_symbols(r.spec.fields)) + margin < channel.carrier(0).symbol_time())
      finished_frames = sent.size();
  }
  CheckOptions o = link_options(kBoundEsN0, std::max(1, int(finished_frames) - 3));
  o.required = finished_frames;
  const CarrierResult r = board.check_carrier(0, sent, o);
  std::printf("  %zu frames finished, Es/N0 %.2f dB of the ray on the air, bound at %.2f dB less %.1f dB, %d misaligned\n",
              finished_frames, kRayEsN0, kBoundEsN0, kLinkLoss, r.misaligned);
  for (int n : plan.header_frames) {
    const OutFrame *out = nullptr;
    for (const OutFrame &f : board.frames(0))
      if (n < int(sent.size()) && f.first.header == sent[size_t(n)].header) out = &f;
    if (!out)
      bench.error(format("frame %ld, with a shift requested in its header, was not delivered", n));
    else
      std::printf("  frame %d, with a shift requested in its header, delivered at clock %llu\n", n,
                  (unsigned long long)out->first_cycle);
  }
  print_errors(board, sent);
  report(bench, name, r);
  bench.expect_no_errors();
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
Register drift("top_eq_shift_drift", [] {
  ShiftPlan plan;
  const CarrierParams c = ray_plan(plan.frames);
  plan.later = {data_start(c, 3) + 100, 25};
  plan.earlier = {data_start(c, 5) + 100, 25};
  plan.seed = 2301;
  run_shift("top_eq_shift_drift", plan);
});

// A shift is requested some 400 to 450 symbols after its move starts. On a
// design whose shift repeats or drops a symbol, moves started 430 to 460
// symbols (later) and 410 symbols (back) ahead of symbol 50 of a frame put
// that symbol inside the frame's header, which then failed to decode.
Register in_header("top_eq_shift_in_header", [] {
  ShiftPlan plan;
  const CarrierParams c = ray_plan(plan.frames);
  plan.later = {frame_start(c, 3) + 50 - 445, 25};
  plan.earlier = {frame_start(c, 5) + 50 - 420, 25};
  plan.header_frames = {3, 5};
  plan.seed = 2311;
  run_shift("top_eq_shift_in_header", plan);
});

}  // namespace
}  // namespace tb
