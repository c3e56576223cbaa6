// ============================================================================
// tests_defects_flow.cpp : header wait, input level and output credit
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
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
#include "sir_refmodel.h"
#include "tests.h"

namespace tb {
namespace {

using sir::CarrierParams;
using sir::ChannelParams;
using sir::FrameSpec;

constexpr double kRate = 50e6;
constexpr uint64_t kDrain = 40000 + uint64_t(200 * sir::kSampleRate / kRate);

// ----------------------------------------------------------------------------
// One carrier of frames of length field 0
// ----------------------------------------------------------------------------
CarrierParams carrier_of(const std::vector<int> &modulations, int rolloff, uint64_t seed) {
  CarrierParams c;
  c.symbol_rate = kRate;
  c.frequency = 31.25e6;
  c.rolloff = rolloff;
  c.freq_offset = 0.001 * kRate;
  c.phase = 0.3 + 0.1 * double(seed % 17);
  c.seed = seed;
  for (size_t n = 0; n < modulations.size(); ++n) {
    FrameSpec f;
    f.fields.modulation = modulations[n];
    f.fields.code = int(n & 7);
    f.fields.stream = int(n & 127);
    c.frames.push_back(f);
  }
  c.default_frame = c.frames.back();
  c.number_streams = true;
  c.frames.front().gap_before = kLeadIn;
  return c;
}

uint64_t sample_clocks(const CarrierParams &c) {
  double symbols = 0;
  for (const FrameSpec &f : c.frames) symbols += f.gap_before + sir::frame_symbols(f.fields);
  return uint64_t(symbols * sir::kSampleRate / c.symbol_rate);
}

size_t finished_frames(sir::CarrierSource &source) {
  return finished(source, double(kDrain) / 2 * kRate / sir::kSampleRate).size();
}

// ----------------------------------------------------------------------------
// Header wait against the timing of the samples
// ----------------------------------------------------------------------------
// The same samples are sent twice with a block reset between, once on every
// clock and once with gaps, and the carrier's stream and HDR_FAIL count must
// not change. Steering is off. The gaps follow every other sample on average
// with 1 to 16 clocks, and about one sample in 2,000 with 1 to 6,000 clocks.
constexpr const char *kGapTest = "top_header_wait_sample_gaps";
constexpr int kGapFrames = 5;
constexpr uint64_t kGapSeed = 3801;
constexpr uint64_t kGapPatternSeed = 3802;
// Frame 0 carries the SOF twice more in its data, each copy with a refused
// header, so that two free detections fall in acquire ahead of the
// confirming SOF (symbols 848 and 1318 of the carrier's count)
constexpr int kGapCopies[2] = {458, 928};

struct StreamRun {
  std::vector<Beat> beats;
  uint32_t header_fail = 0;
  uint32_t state = 0;
  int frames = 0;
};

ChannelParams gap_channel(uint64_t seed) {
  ChannelParams params;
  params.carriers.push_back(carrier_of(std::vector<int>(kGapFrames, sir::kQpsk), 1, seed));
  params.carriers[0].frames[0].sof_copies = {kGapCopies[0], kGapCopies[1]};
  params.esn0_db = 22;
  params.seed = seed * 31 + 7;
  return params;
}

StreamRun gap_run(Bench &bench, uint64_t seed, bool gaps) {
  const ChannelParams params = gap_channel(seed);
  sir::Channel channel(params);
  const CarrierParams &c = params.carriers[0];
  StreamRun run;
  auto board = std::make_unique<Scoreboard>(bench);
  bench.sink().on_beat = [&](const Beat &beat) {
    run.beats.push_back(beat);
    board->on_beat(beat);
  };

  // block reset, and no sample before the restart
  bench.set_channel(&channel);
  bench.set_sample_enable(false);
  bring_up(bench, {settings_for(c)}, false);

  std::mt19937_64 rng(kGapPatternSeed);
  std::uniform_int_distribution<int> coin(0, 1), shortgap(1, 16), rare(0, 1999), longgap(1, 6000);
  const uint64_t samples = sample_clocks(c);
  uint64_t idle = 0;
  for (uint64_t n = 0; n < samples; ++n) {
    bench.set_sample_enable(true);
    bench.run(1);
    if (!gaps) continue;
    uint64_t gap = coin(rng) ? uint64_t(shortgap(rng)) : 0;
    if (rare(rng) == 0) gap += uint64_t(longgap(rng));
    bench.set_sample_enable(false);
    bench.run(gap);
    idle += gap;
  }
  bench.set_sample_enable(false);
  bench.run(kDrain);

  CheckOptions o = link_options(params.esn0_db, 2);
  o.required = finished_frames(channel.carrier(0));
  const CarrierResult r = board->check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, gaps ? "run with gaps" : "run on every clock", r);
  run.frames = r.frames_checked;
  run.header_fail = read_counter(bench, 0, Counter::kHeaderFail);
  run.state = state_of(bench, 0);
  std::printf("  %s: %llu samples, %llu idle clocks, %zu beats, %d frames, HDR_FAIL %u, %s\n",
              gaps ? "gaps" : "every clock", (unsigned long long)samples, (unsigned long long)idle, run.beats.size(),
              run.frames, run.header_fail, state_name(run.state));
  bench.sink().on_beat = nullptr;
  bench.set_channel(nullptr);
  return run;
}

Register sample_gaps(kGapTest, [] {
  const uint64_t seed = kGapSeed;
  const uint64_t samples = sample_clocks(gap_channel(seed).carriers[0]);
  Bench bench(kGapTest, kRandSeed, samples * 9 + 4 * kDrain + 100000);
  const StreamRun plain = gap_run(bench, seed, false);
  const StreamRun gapped = gap_run(bench, seed, true);

  if (plain.beats.empty()) bench.error("no beat delivered on every clock, so nothing was compared");
  if (plain.header_fail != gapped.header_fail)
    bench.error(format("HDR_FAIL %ld on every clock, %ld with gaps", long(plain.header_fail), long(gapped.header_fail)));
  long frame = -1;
  const size_t common = std::min(plain.beats.size(), gapped.beats.size());
  for (size_t k = 0; k < common; ++k) {
    const Beat &a = plain.beats[k], &b = gapped.beats[k];
    frame += sir::unpack_tuser(a.user).sof;
    if (a.data != b.data || a.user != b.user || a.last != b.last || a.dest != b.dest) {
      bench.error(format("beat %ld (frame %ld of the stream) differs, every clock/gaps: data %016lx/%016lx tuser "
                         "%08lx/%08lx tlast %ld/%ld",
                         long(k), frame, a.data, b.data, long(a.user), long(b.user), long(a.last), long(b.last)));
      break;
    }
  }
  if (plain.beats.size() != gapped.beats.size())
    bench.error(format("%ld beats on every clock, %ld with gaps", long(plain.beats.size()), long(gapped.beats.size())));
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Header wait beside an unconfigured signal
// ----------------------------------------------------------------------------
// Carrier 0 is the only configured carrier. A second signal of the same power
// (8PSK at 20 Msym/s, 100 MHz below) is on the input and in no slot. Frame 0
// carries two SOF copies with refused headers, which give free detections in
// acquire at symbols 1269 and 1332 of the carrier's count.
constexpr const char *kForeignTest = "top_header_wait_unconfigured_signal";
constexpr int kForeignFrames = 7;
constexpr uint64_t kForeignSeed = 3811;
constexpr int kForeignCopies[2] = {889, 952};

Register unconfigured_signal(kForeignTest, [] {
  const uint64_t seed = kForeignSeed;
  const int frames = kForeignFrames;
  ChannelParams params;
  params.carriers.push_back(carrier_of(std::vector<int>(frames, sir::kQpsk), 3, seed));
  params.carriers[0].frames[0].sof_copies = {kForeignCopies[0], kForeignCopies[1]};
  CarrierParams other = carrier_of(std::vector<int>(4, sir::k8psk), 1, seed + 1);
  other.symbol_rate = 20e6;
  other.frequency = -68.75e6;
  params.carriers.push_back(other);
  params.esn0_db = 22;
  params.seed = seed * 31 + 7;
  sir::Channel channel(params);
  const CarrierParams &c = params.carriers[0];
  const uint64_t clocks = sample_clocks(c) + kDrain;
  Bench bench(kForeignTest, kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, {settings_for(c)}, true);

  uint32_t state = kSearch, previous = kSearch;
  run_polled(bench, clocks - bench.cycle(), [&](uint32_t seen) {
    if (seen != previous) std::printf("  clock %llu: %s\n", (unsigned long long)bench.cycle(), state_name(seen));
    previous = state = seen;
  });

  CheckOptions o = link_options(params.esn0_db, frames - 3);
  o.required = finished_frames(channel.carrier(0));
  const CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, kForeignTest, r);
  if (state != kFrameLock && state != kTrack) bench.error(std::string("carrier in ") + state_name(state) + " at the end");
  for (int k = 1; k < kCarriers; ++k)
    if (!board.frames(k).empty()) bench.error(format("frames on carrier %ld, which is not configured", k));
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Strong carrier at the recommended CIC shift
// ----------------------------------------------------------------------------
// QPSK at 50 Msym/s (R 2, SHIFT 0) at 850 LSB rms of input, below clipping.
constexpr const char *kStrongTest = "top_level_full_scale_shift0";
constexpr int kStrongFrames = 8;

Register strong_carrier(kStrongTest, [] {
  ChannelParams params;
  params.carriers.push_back(carrier_of(std::vector<int>(kStrongFrames, sir::kQpsk), 3, 3821));
  params.esn0_db = 20;
  params.total_rms = 850;
  params.seed = 3822;
  const CarrierParams &c = params.carriers[0];
  const uint64_t clocks = sample_clocks(c) + kDrain;

  // the same samples counted ahead for clipping
  long clipped = 0;
  {
    sir::Channel twin(params);
    for (uint64_t n = 0; n < clocks; ++n) clipped += twin.next().sat;
  }

  sir::Channel channel(params);
  Bench bench(kStrongTest, kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  const CarrierSettings settings = settings_for(c);
  if (settings.ratio != 2 || settings.shift != 0) bench.error("test setup: the carrier is not at R 2 and SHIFT 0");
  bring_up(bench, settings);
  if (clipped) bench.error(format("test setup: %ld samples clipped at 850 LSB rms", clipped));

  bool tracked = false;
  uint32_t state = kSearch;
  run_polled(bench, clocks - bench.cycle(), [&](uint32_t seen) {
    state = seen;
    tracked |= seen == kTrack;
  });

  CheckOptions o = link_options(params.esn0_db, kStrongFrames - 3);
  o.required = finished_frames(channel.carrier(0));
  const CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, kStrongTest, r);
  std::printf("  %ld samples clipped, track %s, %s at the end\n", clipped, tracked ? "reached" : "never reached",
              state_name(state));
  if (!tracked) bench.error(std::string("carrier never read in track, ") + state_name(state) + " at the end");
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Output credit of one page
// ----------------------------------------------------------------------------
// CREDIT 1, TREADY high on every clock, frames alternating QPSK and 8PSK
constexpr const char *kCreditTest = "top_output_credit1_8psk";
constexpr int kCreditFrames = 10;

Register credit_one(kCreditTest, [] {
  std::vector<int> modulations;
  for (int n = 0; n < kCreditFrames; ++n) modulations.push_back(n & 1 ? sir::k8psk : sir::kQpsk);
  ChannelParams params;
  params.carriers.push_back(carrier_of(modulations, 3, 3831));
  params.esn0_db = 18;
  params.seed = 3832;
  sir::Channel channel(params);
  const CarrierParams &c = params.carriers[0];
  const uint64_t clocks = sample_clocks(c) + kDrain;
  Bench bench(kCreditTest, kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  CarrierSettings settings = settings_for(c);
  settings.credit = 1;
  bring_up(bench, settings);
  bench.run(clocks - bench.cycle());

  CheckOptions o = link_options(params.esn0_db, kCreditFrames - 3);
  o.required = finished_frames(channel.carrier(0));
  const CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, kCreditTest, r);
  long truncated = 0, eight = 0;
  for (const OutFrame &f : board.frames(0)) {
    truncated += f.truncated;
    eight += f.closed && !f.truncated && sir::unpack_header(f.first.header).modulation == sir::k8psk;
  }
  const uint32_t counted = read_counter(bench, 0, Counter::kTrunc);
  std::printf("  %ld frames truncated on the stream, TRUNC %u, %ld whole 8PSK frames\n", truncated, counted, eight);
  if (counted) bench.error(format("TRUNC reads %ld with TREADY high on every clock", long(counted)));
  if (eight < 2) bench.error(format("%ld whole 8PSK frames delivered, at least 2 expected", eight));
  bench.expect_no_errors();
});

}  // namespace
}  // namespace tb
