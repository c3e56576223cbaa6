// ============================================================================
// tests_cover2.cpp : long-frame last beat and restart beside traffic
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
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

constexpr uint64_t kDrainClocks = 20000;

// Back-to-back frames of one block, every header numbered
CarrierParams carrier_for(const Lane &lane, int frames, uint64_t seed) {
  CarrierParams c = lane_carrier(lane, seed);
  number_frames(c, frames, lane.modulation);
  return c;
}

uint64_t sent_clocks(const CarrierParams &c, int frames) {
  return symbol_clock(c, double(frame_start(c, frames)));
}

// ----------------------------------------------------------------------------
// Frames of five blocks
// ----------------------------------------------------------------------------
// Five blocks of QPSK carry 10,240 LLRs, so the last beat of such a frame is
// full. Two frames of one block lead in for acquisition, two of five blocks
// follow, then frames of one block again. Every delivered frame is checked
// against the model, beat count, TLAST and last-beat LLR count included.
Register five_blocks("top_link_50m_qpsk_five_blocks", [] {
  constexpr int kLongLength = 4;
  constexpr double kEsN0 = 13;
  CarrierParams c = carrier_for({50e6, 31.25e6, sir::kQpsk, 3}, 5, 451);
  c.frames[2].fields.length = kLongLength;
  c.frames[3].fields.length = kLongLength;

  ChannelParams params;
  params.carriers.push_back(c);
  params.esn0_db = kEsN0;
  params.seed = 452;
  sir::Channel channel(params);

  const uint64_t clocks = sent_clocks(c, 5) + drain_clocks(c.symbol_rate);
  Bench bench("top_link_50m_qpsk_five_blocks", kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));
  bench.run(clocks - bench.cycle());

  CheckOptions o = link_options(kEsN0, 2);
  o.required = finished(channel.carrier(0), latency_symbols(c.symbol_rate)).size();
  CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, "top_link_50m_qpsk_five_blocks", r);

  // the long frames that left whole, and the model's count for their last beat
  int long_frames = 0;
  for (const FrameRecord &sent : channel.carrier(0).frames()) {
    const sir::ExpectedFrame e = sir::predict(sent);
    if (sent.spec.fields.length != kLongLength) continue;
    if (e.last_beat_llrs != sir::kLlrPerBeat)
      bench.error(format("model gives %.0f LLRs in the last beat of a five-block frame, not 10", e.last_beat_llrs));
    for (const OutFrame &out : board.frames(0))
      if (out.closed && !out.truncated && out.first.header == e.header) {
        ++long_frames;
        std::printf("  frame %d: %zu beats, last beat %d LLRs, model %d beats\n", sent.index, out.beats.size(),
                    sir::unpack_tuser(out.beats.back().user).nllr, e.beats);
      }
  }
  if (long_frames == 0) bench.error("no five-block frame was delivered whole");
  for (int k = 1; k < kCarriers; ++k)
    if (!board.frames(k).empty()) bench.error("frames on disabled carrier " + std::to_string(k));
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Restart while other carriers stream
// ----------------------------------------------------------------------------
// Three carriers at 25 Msym/s, steering off. Carrier 0 is restarted once
// carriers 1 and 2 each have a frame open on the stream and carrier 0 has one
// open too, with three reads queued behind the restart, the first starting in
// the clock after its last wait state. Carrier 0's open frame must end with a
// terminator that TRUNC does not count. Carriers 1 and 2 each run again alone
// on the same feed with the same APB traffic (the restart of the then
// disabled carrier 0 included), and each alone stream must equal its stream
// of the shared run beat for beat.
//
// The restart is timed by the stream, not by a clock. Carriers sent on one
// frame grid close their frames together, so a restart at the frame start of
// one carrier can fall into the gap between frames of all the others.
struct RestartRun {
  std::vector<Beat> beats[kCarriers];
  uint64_t requested = 0;  // clock at which the restart was queued
  uint64_t edge = 0;       // clock edge that ended the restart
};

const std::vector<Lane> kRestartLanes = {
    {25e6, -120e6, sir::kQpsk, 3},
    {25e6, -40e6, sir::k8psk, 2},
    {25e6, 60e6, sir::kBpsk, 1},
};

ChannelParams restart_channel() {
  ChannelParams params;
  for (size_t k = 0; k < kRestartLanes.size(); ++k)
    params.carriers.push_back(carrier_for(kRestartLanes[k], 9, 471 + k));
  params.reference = 0;
  params.esn0_db = 18;
  params.seed = 479;
  return params;
}

Register restart_streaming("top_restart_others_streaming", [] {
  const ChannelParams params = restart_channel();
  const std::vector<CarrierSettings> all = settings_for(params);
  const uint64_t latest = sent_clocks(params.carriers[0], 5);  // restart at the latest
  const uint64_t after = sent_clocks(params.carriers[0], 2);   // feed after the restart
  std::vector<std::string> failures;

  // shared run
  RestartRun shared;
  uint64_t samples = 0;
  {
    sir::Channel channel(params);
    Bench bench("top_restart_others_streaming shared", kRandSeed, latest + after + kDrainClocks + 20000);
    Scoreboard board(bench);
    bool open[kCarriers] = {};
    size_t open_beats[kCarriers] = {};
    bool restarted = false, open_at_edge = false, checked = false;
    std::vector<std::string> problems;
    bench.sink().on_beat = [&](const Beat &beat) {
      const int k = beat.dest & 15;
      const sir::Tuser user = sir::unpack_tuser(beat.user);
      shared.beats[k].push_back(beat);
      board.on_beat(beat);
      if (k == 0 && restarted && beat.cycle > shared.edge && !checked) {
        checked = true;
        if (open_at_edge && !(user.trunc && beat.last))
          problems.push_back(format("first beat of carrier 0 after the restart (clock %.0f) is not a terminator "
                                    "although its frame was open (tuser 0x%08.0f)",
                                    double(beat.cycle), double(beat.user)));
        if (!open_at_edge && !user.sof)
          problems.push_back(format("first beat of carrier 0 after the restart (clock %.0f) starts no frame",
                                    double(beat.cycle)));
      }
      if (user.sof) open_beats[k] = 0;
      ++open_beats[k];
      if (user.sof) open[k] = true;
      if (beat.last) open[k] = false;
      if (k == 0 && (!restarted || beat.cycle <= shared.edge)) open_at_edge = open[0];
    };
    bench.set_channel(&channel);
    bring_up(bench, all, false);

    // every carrier at least 20 beats into an open frame
    bench.run_until(
        [&] {
          for (int k = 0; k < 3; ++k)
            if (!open[k] || open_beats[k] < 20) return false;
          return true;
        },
        latest, "a frame of every carrier open on the stream");
    std::printf("  frames open at clock %llu: carrier 0 beat %zu, carrier 1 beat %zu, carrier 2 beat %zu\n",
                (unsigned long long)bench.cycle(), open_beats[0], open_beats[1], open_beats[2]);

    // the restart and three reads queued behind it
    struct Step {
      bool write;
      uint32_t addr;
      uint32_t data;
      ApbResult result;
      uint64_t done_at = 0;
    };
    std::vector<Step> steps = {{true, SIR_RF_RESTART, SIR_RF_RESTART_GO_MASK | 0u, {}},
                               {false, SIR_RF_GEN, 0, {}},
                               {false, SIR_RF_CAR_ADDR(0u, SIR_RF_CSTATUS), 0, {}},
                               {false, SIR_RF_CAR_ADDR(0u, SIR_RF_ACT), 0, {}}};
    size_t finished_steps = 0;
    shared.requested = bench.cycle();
    open_at_edge = open[0];
    for (Step &step : steps) {
      ApbMaster::Request request;
      request.write = step.write;
      request.addr = step.addr;
      request.data = step.data;
      request.done = [&step, &steps, &finished_steps, &bench, &restarted, &shared](const ApbResult &r) {
        step.result = r;
        step.done_at = bench.cycle();
        if (&step == &steps.front()) {
          restarted = true;
          shared.edge = bench.cycle();
        }
        ++finished_steps;
      };
      bench.apb().push(request);
    }
    bench.run_until([&] { return finished_steps == steps.size(); }, 2000, "the restart and the reads behind it");
    std::printf("  restart queued at %llu, ended at edge %llu, frame of carrier 0 open %d\n",
                (unsigned long long)shared.requested, (unsigned long long)shared.edge, int(open_at_edge));

    const uint64_t gap = steps[1].done_at - steps[0].done_at;
    if (steps[0].result.slverr) bench.error("restart of carrier 0 refused");
    if (gap > 2 + kApbWaits + 1) bench.error(format("GEN read ended %.0f clocks after the restart", double(gap)));
    for (size_t n = 1; n < steps.size(); ++n)
      if (steps[n].result.slverr) bench.error(format("PSLVERR on read %.0f after the restart", double(n)));
    if ((steps[1].result.data & 3) != 2) bench.error(format("GEN of carrier 0 reads %.0f, expected 2",
                                                            double(steps[1].result.data & 3)));
    const uint32_t cstatus = steps[2].result.data;
    if (((cstatus & SIR_RF_CSTATUS_GEN_MASK) >> SIR_RF_CSTATUS_GEN_LSB) != 2)
      bench.error("CSTATUS.GEN of carrier 0 is not 2 right after the restart");
    if (!(cstatus & SIR_RF_CSTATUS_GUARD_MASK)) bench.error("CSTATUS.GUARD of carrier 0 clear right after the restart");
    if (steps[3].result.data != all[0].words()[0]) bench.error("ACT0 of carrier 0 changed by the restart");

    bench.run(shared.edge + after - bench.cycle());
    samples = bench.cycle();
    bench.set_sample_enable(false);
    bench.run(kDrainClocks);

    if (!checked) problems.push_back("carrier 0 sent no beat after the restart");
    if (read_counter(bench, 0, Counter::kTrunc)) problems.push_back("TRUNC of carrier 0 counted the restart terminator");
    for (const std::string &p : problems) bench.error(p);

    // frames of every carrier against the model, the restart terminator allowed on carrier 0
    for (int k = 0; k < 3; ++k) {
      CheckOptions o;
      o.esn0_db = params.esn0_db;
      o.min_frames = k == 0 ? 1 : 2;
      o.allow_truncation = k == 0;
      o.required = finished(channel.carrier(k), latency_symbols(params.carriers[k].symbol_rate)).size();
      CarrierResult r = board.check_carrier(k, channel.carrier(k).frames(), o);
      print_carrier_status(bench, k);
      std::printf("  carrier %d: %d frames checked, %ld bit errors in %ld bits\n", k, r.frames_checked, r.bit_errors,
                  r.bits);
      if (read_counter(bench, k, Counter::kOverflow)) bench.error(format("carrier %.0f overflowed", k));
    }
    for (int k = 3; k < kCarriers; ++k)
      if (!shared.beats[k].empty()) bench.error(format("beats on disabled carrier %.0f", k));
    if (bench.errors()) failures.push_back("shared run: " + std::to_string(bench.errors()) + " errors, first: " +
                                           bench.first_error());
  }

  // alone runs of carriers 1 and 2
  for (int k = 1; k < 3; ++k) {
    std::vector<CarrierSettings> alone = all;
    for (size_t j = 0; j < alone.size(); ++j) alone[j].enable = int(j) == k;
    RestartRun own;
    sir::Channel channel(params);
    Bench bench("top_restart_others_streaming alone run of carrier " + std::to_string(k), kRandSeed,
                samples + kDrainClocks + 20000);
    bench.sink().on_beat = [&own](const Beat &beat) { own.beats[beat.dest & 15].push_back(beat); };
    bench.set_channel(&channel);
    bring_up(bench, alone, false);
    bench.run(shared.requested - bench.cycle());
    const uint32_t reads[3] = {SIR_RF_GEN, SIR_RF_CAR_ADDR(0u, SIR_RF_CSTATUS), SIR_RF_CAR_ADDR(0u, SIR_RF_ACT)};
    ApbMaster::Request request;
    request.write = true;
    request.addr = SIR_RF_RESTART;
    request.data = SIR_RF_RESTART_GO_MASK | 0u;
    request.done = [&bench, &own](const ApbResult &r) {
      own.edge = bench.cycle();
      if (r.slverr) bench.error("restart of the disabled carrier 0 refused");
    };
    bench.apb().push(request);
    for (uint32_t addr : reads) {
      ApbMaster::Request read;
      read.addr = addr;
      bench.apb().push(read);
    }
    bench.run(samples - bench.cycle());
    bench.set_sample_enable(false);
    bench.run(kDrainClocks);
    print_carrier_status(bench, k);
    if (own.edge != shared.edge) bench.error(format("restart ended at edge %.0f, shared run %.0f", double(own.edge),
                                                    double(shared.edge)));
    for (int j = 0; j < kCarriers; ++j)
      if (j != k && !own.beats[j].empty()) bench.error(format("beats on disabled carrier %.0f", j));
    const std::string run = "alone run of carrier " + std::to_string(k);
    if (bench.errors()) failures.push_back(run + ": " + std::to_string(bench.errors()) + " errors, first: " +
                                           bench.first_error());

    const std::vector<Beat> &mine = own.beats[k], &theirs = shared.beats[k];
    size_t same = 0;
    while (same < mine.size() && same < theirs.size() && mine[same].data == theirs[same].data &&
           mine[same].user == theirs[same].user && mine[same].last == theirs[same].last)
      ++same;
    size_t past_edge = 0;
    for (const Beat &b : theirs) past_edge += b.cycle > shared.edge;
    std::printf("  carrier %d: %zu beats alone, %zu shared (%zu after the restart), %zu equal\n", k, mine.size(),
                theirs.size(), past_edge, same);
    if (past_edge == 0) failures.push_back(format("carrier %.0f sent nothing after the restart", k));
    if (same != mine.size() || mine.size() != theirs.size())
      failures.push_back(format("carrier %.0f differs from its alone run at beat %.0f (alone %.0f, shared %.0f beats)",
                                k, double(same), double(mine.size()), double(theirs.size())));
  }
  fail_on(failures);
});

}  // namespace
}  // namespace tb
