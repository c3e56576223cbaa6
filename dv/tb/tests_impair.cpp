// ============================================================================
// tests_impair.cpp : channel impairments and corner cases in track
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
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
#include "sir_loops.h"
#include "sir_refmodel.h"
#include "tests.h"

namespace tb {
namespace {

using sir::CarrierParams;
using sir::ChannelParams;
using sir::FrameRecord;

constexpr double kQpskAt1e3 = 9.80;  // Es/N0 of BER 1e-3
constexpr double k8pskAt1e3 = 14.78;

// ----------------------------------------------------------------------------
// One carrier
// ----------------------------------------------------------------------------
struct Link {
  double rate = 50e6;
  double frequency = 31.25e6;
  int modulation = sir::kQpsk;
  bool pilots = false;
  int length = 0;
  int rolloff = 3;
  double offset = 0.001;  // share of the symbol rate
  double clock_ppm = 0;
  int frames = 10;
  uint64_t seed = 1;
};

CarrierParams carrier_for(const Link &link) {
  CarrierParams c;
  c.symbol_rate = link.rate;
  c.frequency = link.frequency;
  c.rolloff = link.rolloff;
  c.freq_offset = link.offset * link.rate;
  c.clock_ppm = link.clock_ppm;
  c.phase = 0.2 + 0.31 * double(link.seed % 13);
  c.seed = link.seed;
  number_frames(c, link.frames, link.modulation, link.length, link.pilots);
  return c;
}

// frames whose first symbol lies in [from_symbol, to_symbol)
SentFrames frames_in(sir::CarrierSource &source, double rate, double from_symbol, double to_symbol) {
  SentFrames out;
  const double margin = latency_symbols(rate);
  for (const FrameRecord &r : source.frames()) {
    if (double(r.first_symbol) < from_symbol || double(r.first_symbol) >= to_symbol) continue;
    out.frames.push_back(r);
    const double end = double(r.first_symbol + sir::frame_symbols(r.spec.fields));
    if (end + margin < source.symbol_time()) out.finished = out.frames.size();
  }
  return out;
}

// Checks one part of the stream on a scoreboard of its own, which is fed
// the delivered frames whose header belongs to that part.
CarrierResult check_part(Bench &bench, const Scoreboard &all, const SentFrames &part, CheckOptions o) {
  auto saved = bench.sink().on_beat;
  Scoreboard board(bench);
  bench.sink().on_beat = saved;
  for (const OutFrame &f : all.frames(0))
    for (const FrameRecord &r : part.frames)
      if (r.header == f.first.header) {
        for (const Beat &beat : f.beats) board.on_beat(beat);
        break;
      }
  o.required = part.finished;
  return board.check_carrier(0, part.frames, o);
}

// Runs one configured carrier over its frames and checks every finished one.
// Frames before the third are acquisition, as in section 4 of the test plan.
void run_and_check(const std::string &name, ChannelParams &params, double bound_esn0_db) {
  sir::Channel channel(params);
  const CarrierParams &c = params.carriers[0];
  const int frames = int(c.frames.size());
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, frames))) + 40000;
  Bench bench(name, kRandSeed, clocks + clocks / 4 + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));
  bench.run(clocks - bench.cycle());

  const SentFrames sent = frames_in(channel.carrier(0), c.symbol_rate, 0, 1e12);
  CheckOptions o = link_options(bound_esn0_db, std::max(1, int(sent.finished) - 2));
  o.required = sent.finished;
  CarrierResult r = board.check_carrier(0, sent.frames, o);
  std::printf("  %zu frames finished, Es/N0 %.2f dB on the air, bound at %.2f dB less %.1f dB\n", sent.finished,
              params.esn0_db, bound_esn0_db, kLinkLoss);
  report(bench, name, r);
  bench.expect_no_errors();
}

// ----------------------------------------------------------------------------
// Two-ray multipath
// ----------------------------------------------------------------------------
// The Es/N0 of the main ray is set so that the best 8-tap T/2 equalizer
// reaches an output SINR of 9.80 dB (QPSK at BER 1e-3), from
// dv/scripts/eq_mmse_loss.py. The block is held to the link allowance
// against that SINR.
struct Echo {
  const char *name;
  double delay;     // symbols
  double level_db;  // below the main ray
  double esn0_db;   // main ray
};

constexpr double kEchoPhase = 0.7;
const Echo kEchoes[] = {{"top_impair_multipath_0p5_6db", 0.5, 6, 7.76},
                        {"top_impair_multipath_0p5_10db", 0.5, 10, 8.53},
                        {"top_impair_multipath_1p5_6db", 1.5, 6, 12.29},
                        {"top_impair_multipath_1p5_10db", 1.5, 10, 10.60}};

void run_multipath(const Echo &echo, uint64_t seed) {
  Link link;
  link.frames = 12;
  link.seed = seed;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  params.carriers[0].echo_delay = echo.delay;
  params.carriers[0].echo_gain = std::polar(std::pow(10.0, -echo.level_db / 20), kEchoPhase);
  params.esn0_db = echo.esn0_db;
  params.seed = seed + 1;
  run_and_check(echo.name, params, kQpskAt1e3);
}

struct MultipathRegistrar {
  MultipathRegistrar() {
    uint64_t seed = 901;
    for (const Echo &echo : kEchoes) {
      Register(echo.name, [&echo, seed] { run_multipath(echo, seed); });
      seed += 2;
    }
  }
} multipath_registrar;

// ----------------------------------------------------------------------------
// Low-orbit pass
// ----------------------------------------------------------------------------
// A 20.2 GHz downlink from 550 km sees at most 7.1 kHz/s of Doppler rate and
// 0.35 ppm/s of symbol-clock drift, at zenith. Both ramps run from the
// static offsets of the implementation-loss target.
constexpr double kLeoFreqDrift = 7100;   // Hz per second
constexpr double kLeoClockDrift = 0.35;  // ppm per second

void run_leo_drift(const std::string &name, int length) {
  Link link;
  link.rate = 10e6;
  link.pilots = true;
  link.length = length;
  link.offset = 0.01;
  link.clock_ppm = 100;
  link.frames = 6;
  link.seed = 911;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  params.carriers[0].freq_drift = kLeoFreqDrift;
  params.carriers[0].clock_drift = kLeoClockDrift;
  params.esn0_db = kQpskAt1e3;
  params.seed = 912;
  run_and_check(name, params, kQpskAt1e3);
}

// Frames of 8 blocks, and of 4 blocks in make test. The ramps are the same,
// so the short run checks the same tracking on half the bits.
Register leo_drift("top_impair_leo_drift", [] { run_leo_drift("top_impair_leo_drift", 7); }, true);
Register leo_drift_short("top_impair_leo_drift_short", [] { run_leo_drift("top_impair_leo_drift_short", 3); });

// ----------------------------------------------------------------------------
// Symbol-rate ratio that wraps the interpolator every few symbols
// ----------------------------------------------------------------------------
// At 45 Msym/s the engine delivers 2.36 samples per symbol, so the timing
// NCO drops a strobe every 6.5 inputs (2.75 symbols). The 100 ppm clock error
// keeps the interval from repeating.
Register strobe_wrap("top_impair_strobe_wrap", [] {
  Link link;
  link.rate = 45e6;
  link.modulation = sir::k8psk;
  link.pilots = true;
  link.length = 1;
  link.clock_ppm = 100;
  link.frames = 10;
  link.seed = 921;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  params.esn0_db = k8pskAt1e3;
  params.seed = 922;
  const CarrierSettings s = settings_for(params.carriers[0]);
  const double skip_every = 1 / (1 - double(s.timing_step) / (1 << 24));
  std::printf("  R %d, %.4f samples per symbol, a strobe dropped every %.2f inputs\n", s.ratio, s.sps, skip_every);
  if (s.ratio != 2 || skip_every > 8) throw TestFailure("test setup: the rate does not wrap every few symbols");
  run_and_check("top_impair_strobe_wrap", params, k8pskAt1e3);
});

// ----------------------------------------------------------------------------
// Weak carrier at the band edge of a strong one
// ----------------------------------------------------------------------------
// Both carriers have roll-off 0.05, and the neighbour's band starts where
// the weak carrier's band ends. Only the weak carrier is configured.
Register weak_band_edge("top_impair_weak_band_edge", [] {
  Link weak;
  weak.frequency = -40e6;
  weak.rolloff = 0;
  weak.offset = 0.01;
  weak.frames = 12;
  weak.seed = 931;
  Link strong = weak;
  strong.frequency = weak.frequency + (1 + sir::rolloff_value(weak.rolloff)) * weak.rate;
  strong.offset = 0;
  strong.modulation = sir::k8psk;
  strong.seed = 932;
  ChannelParams params;
  params.carriers.push_back(carrier_for(weak));
  params.carriers.push_back(carrier_for(strong));
  params.carriers[1].level_db = 20;
  params.reference = 0;
  params.esn0_db = kQpskAt1e3;
  params.seed = 933;
  std::printf("  neighbour at %+.3f MHz, 20 dB stronger\n", strong.frequency / 1e6);
  run_and_check("top_impair_weak_band_edge", params, kQpskAt1e3);
});

// ----------------------------------------------------------------------------
// Clipping burst over a pilot block in track
// ----------------------------------------------------------------------------
// A 5 us burst starts 40 symbols ahead of the pilot block of frame 5 and
// covers it. The carrier must go to hold and back to track, never to a
// search state, with no loss of lock and no slip. The frame under the burst
// is delivered whole with the saturation flag, and every other frame is
// clean.
Register clip_in_track("top_impair_clip_in_track", [] {
  Link link;
  link.pilots = true;
  link.length = 1;
  link.frames = 9;
  link.seed = 941;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  CarrierParams &c = params.carriers[0];
  const int hit = 5;
  const long burst_symbol = data_start(c, hit) + sir::kBlockLen - 40;
  const double burst_seconds = 5e-6;
  params.esn0_db = 13;
  params.seed = 942;
  params.clips.push_back({symbol_seconds(c, double(burst_symbol)), burst_seconds});
  sir::Channel channel(params);

  const uint64_t burst = symbol_clock(c, double(burst_symbol));
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, link.frames))) + 40000;
  Bench bench("top_impair_clip_in_track", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));

  uint32_t before = kSearch;
  run_polled(bench, burst - bench.cycle(), [&](uint32_t state) { before = state; });
  if (before != kTrack) bench.error(format("carrier in state %.0f at the burst, track not reached", before));
  const uint32_t slips_before = read_counter(bench, 0, Counter::kSlip);
  const uint32_t skips_before = read_counter(bench, 0, Counter::kSkip);
  long holds = 0, searches = 0;
  uint32_t first_lost = 0;
  run_polled(bench, clocks - bench.cycle(), [&](uint32_t state) {
    holds += state == kHold;
    if (state == kSearch || state == kAcquire || state == kReacquire) {
      if (!searches) first_lost = state;
      ++searches;
    }
  });
  if (searches) bench.error(format("carrier left lock after the burst, first seen in state %.0f", first_lost));
  const uint32_t sticky = bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_STICKY));
  if (sticky & SIR_RF_EVT_LOL_MASK) bench.error(format("LOL sticky bit set (STICKY 0x%02.0f)", sticky));
  const uint32_t slips = read_counter(bench, 0, Counter::kSlip) - slips_before;
  const uint32_t skips = read_counter(bench, 0, Counter::kSkip) - skips_before;
  if (slips) bench.error(format("%.0f slips counted across the burst", slips));
  if (!skips) bench.error("no data-aided update skipped under the burst");
  std::printf("  burst at clock %llu over %.0f symbols, %ld polls in hold, %u skips\n", (unsigned long long)burst,
              burst_seconds * link.rate, holds, skips);

  // the frame under the burst is whole and flagged, the others are clean
  const SentFrames sent = frames_in(channel.carrier(0), link.rate, 0, 1e12);
  SentFrames clean;
  bool hit_seen = false;
  for (size_t n = 0; n < sent.frames.size(); ++n) {
    const FrameRecord &r = sent.frames[n];
    if (r.index != hit) {
      clean.frames.push_back(r);
      if (n < sent.finished) clean.finished = clean.frames.size();
      continue;
    }
    hit_seen = n < sent.finished;
    const OutFrame *f = delivered(board, 0, r);
    const sir::ExpectedFrame e = sir::predict(r);
    if (!f) {
      bench.error("frame under the burst not delivered");
    } else {
      if (f->truncated || long(f->beats.size()) != e.beats)
        bench.error(format("frame under the burst has %.0f beats, model %.0f", double(f->beats.size()), e.beats));
      if (!f->sat) bench.error("frame under the burst without the saturation flag");
      if (f->lock_lost) bench.error("frame under the burst flagged with lost lock");
      const long burst_llr = (burst_symbol - data_start(c, hit)) * 2;
      const size_t clean_beats = size_t(std::max(0L, burst_llr / sir::kLlrPerBeat - 20));
      for (size_t b = 0; b < clean_beats && b < f->beats.size(); ++b)
        if (sir::unpack_tuser(f->beats[b].user).sat) {
          bench.error(format("saturation flag on beat %.0f, the burst starts at beat %.0f", double(b),
                             double(burst_llr / sir::kLlrPerBeat)));
          break;
        }
    }
  }
  if (!hit_seen) bench.error("test setup: the frame under the burst has not finished");
  expect_frame_at(channel.carrier(0), hit, frame_start(c, hit));
  CheckOptions o = link_options(params.esn0_db, int(clean.finished) - 2);
  CarrierResult r = check_part(bench, board, clean, o);
  report(bench, "top_impair_clip_in_track", r);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Carrier gone in mid-frame
// ----------------------------------------------------------------------------
// The carrier vanishes at data symbol 300 of frame 4 and returns with a new
// phase 1200 symbols later, still within that frame. Frame 4 must end at its
// decoded length with TLAST and the lost-lock flag, and the frames that start
// after the return must be delivered, from the second one at the latest.
Register vanish_mid_frame("top_impair_vanish_mid_frame", [] {
  Link link;
  link.length = 1;
  link.frames = 10;
  link.seed = 951;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  CarrierParams &c = params.carriers[0];
  const int hit = 4;
  const long gone_symbol = data_start(c, hit) + 300;
  const double away = 1200;
  const double back_symbol = double(gone_symbol) + away;
  c.absent.push_back({symbol_seconds(c, double(gone_symbol)), symbol_seconds(c, away)});
  params.esn0_db = 13;
  params.seed = 952;
  sir::Channel channel(params);

  const uint64_t clocks = symbol_clock(c, double(frame_start(c, link.frames))) + 40000;
  Bench bench("top_impair_vanish_mid_frame", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));
  uint32_t at_gone = kSearch;
  run_polled(bench, symbol_clock(c, double(gone_symbol)) - bench.cycle(), [&](uint32_t state) { at_gone = state; });
  if (at_gone != kTrack) bench.error(format("carrier in state %.0f when it vanished, not track", at_gone));
  std::vector<uint32_t> states;
  run_polled(bench, clocks - bench.cycle(), [&](uint32_t state) {
    if (states.empty() || states.back() != state) states.push_back(state);
  });
  std::printf("  states after the carrier vanished:");
  for (uint32_t s : states) std::printf(" %u", s);
  std::printf("\n");

  const SentFrames early = frames_in(channel.carrier(0), link.rate, 0, double(frame_start(c, hit)));
  const SentFrames late = frames_in(channel.carrier(0), link.rate, back_symbol, 1e12);
  const SentFrames open = frames_in(channel.carrier(0), link.rate, double(frame_start(c, hit)), back_symbol);
  if (open.frames.size() != 1 || open.finished != 1) throw TestFailure("test setup: the open frame has not finished");
  const FrameRecord &gone = open.frames[0];
  const OutFrame *f = delivered(board, 0, gone);
  const sir::ExpectedFrame e = sir::predict(gone);
  if (!f) {
    bench.error("the frame open when the carrier vanished was not delivered");
  } else {
    if (f->truncated || long(f->beats.size()) != e.beats)
      bench.error(format("the open frame ended after %.0f beats (truncated %.0f), model %.0f", double(f->beats.size()),
                         f->truncated, e.beats));
    if (!f->lock_lost) bench.error("the open frame does not carry the lost-lock flag");
    std::printf("  open frame: %zu beats, sat %d slip %d lost-lock %d\n", f->beats.size(), f->sat, f->slip,
                f->lock_lost);
  }
  expect_frame_at(channel.carrier(0), hit, frame_start(c, hit));

  CheckOptions o = link_options(params.esn0_db, int(early.finished) - 2);
  CarrierResult r = check_part(bench, board, early, o);
  report(bench, "before", r);
  if (late.finished < 3) bench.error("test setup: fewer than three frames finished after the return");
  // The SOF after the return sees the new phase, so its block estimate can
  // repair a slip, which is flagged on that frame. No other flag is allowed.
  o.min_frames = int(late.finished) - 1;
  o.clean_flags = false;
  r = check_part(bench, board, late, o);
  report(bench, "after the return", r);
  for (const FrameRecord &sent : late.frames) {
    const OutFrame *out = delivered(board, 0, sent);
    if (out && (out->sat || out->lock_lost || (out->slip && &sent != &late.frames.front())))
      bench.error(format("frame %.0f after the return carries sat %.0f slip %.0f lost-lock %.0f", sent.index, out->sat,
                         out->slip, out->lock_lost));
  }
  bench.expect_no_errors();
});


// ----------------------------------------------------------------------------
// Loop status registers
// ----------------------------------------------------------------------------
// In track, after the offload has had eight of its time constants, the
// steering offset, the timing integrator and the noise variance are read as
// snapshots over the last frame and compared with the channel and with the
// SNR model run on the sent symbols at the same Es/N0.
struct LoopStatus {
  double offset_hz = 0;
  double rate = 0;  // relative symbol-rate error
  double noise = 0;  // relative to the unit symbol
};

LoopStatus read_loop_status(Bench &bench, const CarrierSettings &s) {
  LoopStatus status;
  const int32_t offset = int32_t(bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_FREQ_OFFSET)));
  const int32_t rate = int32_t(bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_RATE_CORR)));
  const uint32_t noise = bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_NOISE_VAR));
  status.offset_hz = double(offset) * sir::kSampleRate / 4294967296.0;
  status.rate = double(rate) / double(s.timing_step);
  status.noise = double(noise & 0xFFFF) / 65536;
  return status;
}

Register loop_status("top_loop_status", [] {
  Link link;
  link.pilots = true;
  link.length = 7;
  link.offset = 0.01;
  link.clock_ppm = 100;
  link.frames = 16;
  link.seed = 961;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  params.esn0_db = 13;
  params.seed = 962;
  sir::Channel channel(params);
  const CarrierParams &c = params.carriers[0];
  const CarrierSettings s = settings_for(c);
  const uint64_t last = symbol_clock(c, double(frame_start(c, link.frames - 1)));
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, link.frames)));
  Bench bench("top_loop_status", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);
  bench.run(last - bench.cycle());
  const uint32_t state = bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_CSTATUS)) & SIR_RF_CSTATUS_ACQ_MASK;
  if (state != kTrack) bench.error(format("carrier in state %.0f at the last frame, track not reached", state));

  // snapshots over the last frame
  LoopStatus mean;
  const int reads = 32;
  for (int n = 0; n < reads; ++n) {
    bench.run((clocks - last) / reads);
    const LoopStatus one = read_loop_status(bench, s);
    mean.offset_hz += one.offset_hz / reads;
    mean.rate += one.rate / reads;
    mean.noise += one.noise / reads;
  }

  // SNR model on the sent symbols at the channel's Es/N0
  sir::SnrModel snr;
  std::mt19937_64 rng(963);
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5 * std::pow(10.0, -params.esn0_db / 10)));
  const auto &symbols = channel.carrier(0).symbols();
  const auto &kinds = channel.carrier(0).kinds();
  double model = 0;
  long counted = 0, data = 0;
  int index = 0, previous = -1;
  const size_t from = size_t(frame_start(c, link.frames - 1));
  for (size_t n = size_t(frame_start(c, 2)); n < symbols.size() && n < size_t(frame_start(c, link.frames)); ++n) {
    const int kind = kinds[n];
    index = kind == previous && kind != sir::kKindData ? index + 1 : 0;
    data = kind == sir::kKindData ? data + 1 : 0;
    previous = kind;
    snr.process(symbols[n] + sir::cplx(gauss(rng), gauss(rng)), kind, kind == sir::kKindData ? int(data & 63) : index,
                link.modulation, false, false);
    if (n >= from) {
      model += snr.variance();
      ++counted;
    }
  }
  model /= double(std::max(1L, counted));

  const double true_offset = c.freq_offset;
  const double true_rate = c.clock_ppm * 1e-6;
  const double true_noise = std::pow(10.0, -params.esn0_db / 10);
  const double noise_db = 10 * std::log10(mean.noise), model_db = 10 * std::log10(model),
               true_db = 10 * std::log10(true_noise);
  std::printf("  FREQ_OFFSET %.0f Hz (channel %.0f Hz), RATE_CORR %.2f ppm (channel %.2f ppm)\n", mean.offset_hz,
              true_offset, mean.rate * 1e6, true_rate * 1e6);
  std::printf("  NOISE_VAR %.2f dB (model %.2f dB, channel %.2f dB)\n", noise_db, model_db, true_db);
  if (std::fabs(mean.offset_hz - true_offset) > 1e-4 * c.symbol_rate)
    bench.error(format("FREQ_OFFSET %.0f Hz, channel %.0f Hz, bound %.0f Hz", mean.offset_hz, true_offset,
                       1e-4 * c.symbol_rate));
  if (std::fabs(mean.rate - true_rate) > 0.1 * std::fabs(true_rate))
    bench.error(format("RATE_CORR gives %.2f ppm, channel %.2f ppm", mean.rate * 1e6, true_rate * 1e6));
  if (std::fabs(noise_db - model_db) > 0.5 || std::fabs(noise_db - true_db) > 1.0)
    bench.error(format("NOISE_VAR %.2f dB, model %.2f dB, channel %.2f dB", noise_db, model_db, true_db));
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

}  // namespace
}  // namespace tb
