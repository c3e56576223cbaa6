// ============================================================================
// tests_defects_lock.cpp : lost headers, outages and header status in lock
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "header_status.h"
#include "helpers.h"
#include "link.h"
#include "regmap.h"
#include "scoreboard.h"
#include "settings.h"
#include "sir_bch.h"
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

// ----------------------------------------------------------------------------
// Positions, states and delivered frames
// ----------------------------------------------------------------------------
long data_start(const CarrierParams &c, int n) { return frame_start(c, n) + sir::kSofLen + sir::kHdrLen; }

// frames with index in [first, last], and how many of them have finished
SentFrames frames_between(sir::CarrierSource &source, double rate, int first, int last) {
  SentFrames out;
  const double margin = latency_symbols(rate);
  for (const FrameRecord &r : source.frames()) {
    if (r.index < first || r.index > last) continue;
    out.frames.push_back(r);
    if (double(r.first_symbol + sir::frame_symbols(r.spec.fields)) + margin < source.symbol_time())
      out.finished = out.frames.size();
  }
  return out;
}

// Compares the delivered frames of one carrier that belong to part with the
// model on a scoreboard of their own. Every finished frame of part must
// have been delivered.
CarrierResult check_frames(Bench &bench, const Scoreboard &all, int carrier, const SentFrames &part, double esn0_db,
                           bool clean_flags) {
  auto saved = bench.sink().on_beat;
  Scoreboard board(bench);
  bench.sink().on_beat = saved;
  for (const OutFrame &f : all.frames(carrier))
    for (const FrameRecord &r : part.frames)
      if (f.closed && r.header == f.first.header) {
        for (const Beat &beat : f.beats) board.on_beat(beat);
        break;
      }
  CheckOptions o = link_options(esn0_db, int(part.finished));
  o.required = part.finished;
  o.clean_flags = clean_flags;
  CarrierResult r = board.check_carrier(carrier, part.frames, o);
  if (part.finished && !delivered(all, carrier, part.frames.front()))
    bench.error(format("carrier %d: frame %d, the first that must be delivered, never left the block", carrier,
                       part.frames.front().index));
  std::printf("  carrier %d frames %d to %d: %d checked, %ld bit errors in %ld bits (bound %ld)\n", carrier,
              part.frames.empty() ? -1 : part.frames.front().index, part.frames.empty() ? -1 : part.frames.back().index,
              r.frames_checked, r.bit_errors, r.bits, r.bound);
  return r;
}

// every frame that started on the stream carries a header that its carrier sent
void expect_sent_headers(Bench &bench, const Scoreboard &board, sir::Channel &channel) {
  for (int k = 0; k < channel.carriers(); ++k)
    for (const OutFrame &f : board.frames(k))
      if (frame_of(channel.carrier(k).frames(), f.first.header) < 0)
        bench.error(format("carrier %d: frame with header 0x%05x, sent by no frame, started at clock %llu "
                           "(%zu beats, sat %d)",
                           k, f.first.header, (unsigned long long)f.first_cycle, f.beats.size(), int(f.sat)));
}

void print_frames(const Scoreboard &board, sir::Channel &channel, int carrier) {
  std::string line;
  for (const OutFrame &f : board.frames(carrier))
    line += format(" %d@%llu(%zu%s%s%s%s)", frame_of(channel.carrier(carrier).frames(), f.first.header),
                   (unsigned long long)f.first_cycle, f.beats.size(), f.closed ? "" : " open",
                   f.truncated ? " trunc" : "", f.sat ? " sat" : "", f.lock_lost ? " lostlock" : "");
  std::printf("  carrier %d frames on the stream (index@clock(beats)):%s\n", carrier, line.empty() ? " none" : line.c_str());
}

// four bit errors that the model's decoder refuses
uint64_t refused_flip(uint32_t header) {
  const uint64_t word = sir::bch_encode(header);
  for (int a = 0; a < 36; ++a)
    for (int b = a + 1; b < 36; ++b) {
      const uint64_t flip = (1ULL << a) | (1ULL << b) | (1ULL << ((a + 7) % 36)) | (1ULL << ((b + 19) % 36));
      if (__builtin_popcountll(flip) == 4 && !sir::bch_decode(word ^ flip).ok) return flip;
    }
  throw TestFailure("test setup: no refused four-error pattern");
}

uint32_t sticky_of(Bench &bench, int carrier) { return bench.read(SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_STICKY)); }

// ----------------------------------------------------------------------------
// Clipping burst over a header in track
// ----------------------------------------------------------------------------
// Carrier 0 runs at 30 Msym/s with HOLD 0, so hold never times out, beside
// two carriers at 25 Msym/s. An 8 us full-scale burst, with the saturation
// flag on every sample, starts at header symbol 24 of carrier 0's frame 4,
// after a clean SOF, and falls into the data of frame 3 of the other two.
// A header with saturated symbols must not be accepted, so no header that
// carrier 0 never sent may be shown or delivered, carrier 0 must stay locked
// on its frame grid and deliver every frame after the burst, and the other
// carriers keep lock and deliver every frame, the one under the burst whole
// with the saturation flag.
constexpr int kClipFrames = 9;
constexpr int kClipHit = 4;
constexpr int kClipHeaderSymbol = 24;
constexpr double kClipSeconds = 8e-6;
constexpr uint64_t kStatusPoll = 64;

Register clip_in_header("top_impair_clip_in_header_lock", [] {
  const double rates[3] = {30e6, 25e6, 25e6};
  const double places[3] = {-80e6, -20e6, 40e6};
  const int leads[3] = {kLeadIn, kLeadIn, kLeadIn + 100};
  ChannelParams params;
  for (int k = 0; k < 3; ++k) {
    params.carriers.push_back(
        qpsk_stream(kClipFrames, rates[k], places[k], 0.001 * (k + 1), 0.4 + 1.1 * k, 3501 + uint64_t(k)));
    params.carriers[size_t(k)].frames.front().gap_before = leads[k];
  }
  const CarrierParams &x = params.carriers[0];
  const long burst_symbol = frame_start(x, kClipHit) + sir::kSofLen + kClipHeaderSymbol;
  const double burst_start = symbol_seconds(x, double(burst_symbol));
  params.clips.push_back({burst_start, kClipSeconds});
  params.clip_flag_all = true;
  params.esn0_db = 13;
  // With this seed the clipped header symbols lie within distance 3 of a
  // word never sent. With most seeds the header fails to decode.
  params.seed = 3559;
  sir::Channel channel(params);

  // where the burst falls in the other carriers' frames
  int hits[3] = {kClipHit, -1, -1};
  double esn0[3] = {params.esn0_db, 0, 0};
  for (int k = 1; k < 3; ++k) {
    const CarrierParams &c = params.carriers[size_t(k)];
    esn0[k] = params.esn0_db + 10 * std::log10(rates[0] / rates[k]);
    const double from = burst_start * c.symbol_rate, to = (burst_start + kClipSeconds) * c.symbol_rate;
    for (int n = 0; n < kClipFrames; ++n)
      if (from > double(data_start(c, n) + 20) && to + 20 < double(frame_start(c, n + 1))) hits[k] = n;
    if (hits[k] < 0) throw TestFailure(format("test setup: the burst is not inside the data of carrier %d", k));
    std::printf("  carrier %d: burst over data symbols %.0f to %.0f of frame %d, Es/N0 %.2f dB\n", k,
                from - double(data_start(c, hits[k])), to - double(data_start(c, hits[k])), hits[k], esn0[k]);
  }

  std::vector<CarrierSettings> settings = settings_for(params);
  settings[0].hold_timer = 0;
  const uint64_t burst = symbol_clock(x, double(burst_symbol));
  const uint64_t clocks = symbol_clock(x, double(frame_start(x, kClipFrames))) + 20000;
  Bench bench("top_impair_clip_in_header_lock", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings, true);

  // states of all three, and carrier 0's header status from its frame 4 on
  StateLog trails[3];
  std::set<uint32_t> shown;
  HeaderStatus wrong;
  const uint64_t watch_from = symbol_clock(x, double(frame_start(x, kClipHit)));
  auto poll = [&](uint64_t until, uint64_t period) {
    while (bench.cycle() < until) {
      bench.run(std::min(period, until - bench.cycle()));
      for (int k = 0; k < 3; ++k) trails[k].add(bench.cycle(), state_of(bench, k));
      if (bench.cycle() < watch_from) continue;
      const HeaderStatus h = read_header_status(bench, 0);
      if (h.result != kResultDecoded && h.result != kResultReserved) continue;
      if (!shown.count(h.raw)) std::printf("  clock %llu: HDR_STATUS %s\n", (unsigned long long)bench.cycle(), describe(h).c_str());
      shown.insert(h.raw);
      if (frame_of(channel.carrier(0).frames(), h.header) < 0 && !wrong.raw) {
        wrong = h;
        bench.error(format("clock %llu: HDR_STATUS shows a header that carrier 0 never sent, ",
                           (unsigned long long)bench.cycle()) + describe(h));
      }
    }
  };
  poll(watch_from, kPollClocks);
  poll(burst, kStatusPoll);
  for (int k = 0; k < 3; ++k)
    if (trails[k].last() != kTrack)
      bench.error(format("carrier %d in %s at the burst, track expected", k, state_name(trails[k].last())));
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
  poll(clocks, kStatusPoll);

  std::printf("  burst at clock %llu over %.0f symbols of carrier 0, HDR_FAIL +%u\n", (unsigned long long)burst,
              kClipSeconds * rates[0], read_counter(bench, 0, Counter::kHeaderFail) - failed);
  for (int k = 0; k < 3; ++k) {
    std::printf("  carrier %d states:%s\n", k, trails[k].describe(burst).c_str());
    const uint32_t left = trails[k].left_lock(burst);
    if (left != 8) bench.error(format("carrier %d left lock after the burst, read in %s", k, state_name(left)));
    if (sticky_of(bench, k) & SIR_RF_EVT_LOL_MASK) bench.error(format("carrier %d: LOL sticky bit set", k));
  }
  expect_sent_headers(bench, board, channel);

  // carrier 0 on its grid from the frame after the burst, the others whole
  for (int k = 0; k < 3; ++k) {
    print_frames(board, channel, k);
    const CarrierParams &c = params.carriers[size_t(k)];
    expect_frame_at(channel.carrier(k), hits[k], frame_start(c, hits[k]));
    check_frames(bench, board, k, frames_between(channel.carrier(k), c.symbol_rate, 2, hits[k] - 1), esn0[k], true);
    check_frames(bench, board, k, frames_between(channel.carrier(k), c.symbol_rate, hits[k] + 1, 1 << 20), esn0[k],
                 true);
    if (k == 0) continue;
    const FrameRecord *hit = nullptr;
    for (const FrameRecord &r : channel.carrier(k).frames())
      if (r.index == hits[k]) hit = &r;
    if (!hit) throw TestFailure(format("test setup: carrier %d never sent frame %d", k, hits[k]));
    const OutFrame *f = delivered(board, k, *hit);
    const sir::ExpectedFrame e = sir::predict(*hit);
    if (!f) bench.error(format("carrier %d: frame %d under the burst not delivered", k, hits[k]));
    else if (f->truncated || long(f->beats.size()) != e.beats || !f->sat)
      bench.error(format("carrier %d: frame %d under the burst has %zu beats (model %d), truncated %d, sat %d", k,
                         hits[k], f->beats.size(), e.beats, int(f->truncated), int(f->sat)));
  }
  for (int k = 0; k < 3; ++k) print_carrier_status(bench, k);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Lost header after an outage, and after faded SOFs
// ----------------------------------------------------------------------------
// One QPSK carrier at 50 Msym/s and 20 dB with frames of one block, MISS 3.
// After a lost header in track the next SOF must be taken where a frame of
// legal length ends, within a symbol, and further misses must be counted
// and coasted up to MISS, so the carrier never passes through reacquire or
// search and delivers every frame from the first that it takes again. The
// header that is lost is sent with four errors, so that it fails whatever
// the channel does.
constexpr double kLostEsN0 = 20;
constexpr int kLostMiss = 3;

struct LostRun {
  StateLog trail;
  uint32_t failed = 0;  // HDR_FAIL from the disturbance on
  uint32_t missed = 0;  // SOF_MISS from the disturbance on
  uint64_t from = 0;
};

// Runs to the disturbance at symbol at, then to the end, reading the state
// every poll. The carrier must be in track at the disturbance and never
// leave lock after it.
LostRun run_lost(Bench &bench, const CarrierParams &c, const CarrierSettings &s, long at, uint64_t clocks) {
  LostRun run;
  bring_up(bench, s);
  const uint64_t from = symbol_clock(c, double(at));
  while (bench.cycle() < from) {
    bench.run(std::min(kPollClocks, from - bench.cycle()));
    run.trail.add(bench.cycle(), state_of(bench, 0));
  }
  if (run.trail.last() != kTrack)
    bench.error(format("carrier in %s at the disturbance, track expected", state_name(run.trail.last())));
  run.from = bench.cycle();
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
  const uint32_t missed = read_counter(bench, 0, Counter::kSofMiss);
  while (bench.cycle() < clocks) {
    bench.run(std::min(kPollClocks, clocks - bench.cycle()));
    run.trail.add(bench.cycle(), state_of(bench, 0));
  }
  run.failed = read_counter(bench, 0, Counter::kHeaderFail) - failed;
  run.missed = read_counter(bench, 0, Counter::kSofMiss) - missed;
  std::printf("  states:%s\n  HDR_FAIL +%u, SOF_MISS +%u from clock %llu\n", run.trail.describe(run.from).c_str(),
              run.failed, run.missed, (unsigned long long)run.from);
  const uint32_t left = run.trail.left_lock(run.from);
  if (left != 8) bench.error(format("the carrier left lock after the disturbance, read in %s", state_name(left)));
  if (sticky_of(bench, 0) & SIR_RF_EVT_LOL_MASK) bench.error("LOL sticky bit set");
  return run;
}

CarrierSettings lost_settings(const CarrierParams &c) {
  CarrierSettings s = settings_for(c);
  s.miss_limit = kLostMiss;
  return s;
}

// The carrier vanishes for 395 symbols in the data of frame 4 and returns
// with a new phase, no SOF in the gap. The header of frame 5 fails, and
// frame 5 is sent one data symbol short, so the SOF of frame 6 ends one
// symbol before a frame of legal length would.
constexpr int kVanishFrames = 10;
constexpr int kVanishFrame = 4;
constexpr long kVanishSymbols = 395;

Register vanish_lost_header("top_impair_vanish_lost_header_window", [] {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kVanishFrames, kRate, 31.25e6, 0.001, 0.9, 3601));
  CarrierParams &c = params.carriers[0];
  const long gone = data_start(c, kVanishFrame) + 300;
  c.absent.push_back({symbol_seconds(c, double(gone)), symbol_seconds(c, double(kVanishSymbols))});
  sir::FrameSpec &lost = c.frames[kVanishFrame + 1];
  lost.header_flip = refused_flip(sir::pack_header(lost.fields));
  lost.trim = 1;
  params.esn0_db = kLostEsN0;
  params.seed = 3602;
  sir::Channel channel(params);

  const uint64_t clocks = symbol_clock(c, double(frame_start(c, kVanishFrames))) + 20000;
  Bench bench("top_impair_vanish_lost_header_window", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  const LostRun run = run_lost(bench, c, lost_settings(c), gone, clocks);
  if (!run.failed) bench.error("no header failure counted after the return, frame 5's header must fail");

  print_frames(board, channel, 0);
  expect_frame_at(channel.carrier(0), kVanishFrame, frame_start(c, kVanishFrame));
  // The first frame delivered after the return can carry the slip that the
  // new phase gives, and no other flag is allowed.
  const SentFrames after = frames_between(channel.carrier(0), kRate, kVanishFrame + 2, 1 << 20);
  check_frames(bench, board, 0, after, kLostEsN0, false);
  for (const FrameRecord &r : after.frames) {
    const OutFrame *f = delivered(board, 0, r);
    if (f && (f->sat || f->lock_lost || f->eq_range || (f->slip && r.index != kVanishFrame + 2)))
      bench.error(format("frame %d carries sat %d, slip %d, lost lock %d, equalizer range %d", r.index, int(f->sat),
                         int(f->slip), int(f->lock_lost), int(f->eq_range)));
  }
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

// The SOFs of frames 5, 6 and 7 are faded by 25 dB and the header of frame
// 5 fails. Each SOF is a miss, three in all, which MISS 3 allows, and the SOF
// of frame 8 is taken.
constexpr int kFadeFrames = 11;
constexpr int kFadeFirst = 5;
constexpr int kFadeCount = 3;
constexpr double kFadeDb = -25;

Register faded_sofs("top_impair_faded_sofs_coast", [] {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kFadeFrames, kRate, 31.25e6, 0.001, 1.3, 3701));
  CarrierParams &c = params.carriers[0];
  for (int n = kFadeFirst; n < kFadeFirst + kFadeCount; ++n)
    c.fades.push_back({symbol_seconds(c, double(frame_start(c, n))), symbol_seconds(c, sir::kSofLen), kFadeDb});
  c.frames[kFadeFirst].header_flip = refused_flip(sir::pack_header(c.frames[kFadeFirst].fields));
  params.esn0_db = kLostEsN0;
  params.seed = 3702;
  sir::Channel channel(params);

  const uint64_t clocks = symbol_clock(c, double(frame_start(c, kFadeFrames))) + 20000;
  Bench bench("top_impair_faded_sofs_coast", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  const LostRun run = run_lost(bench, c, lost_settings(c), frame_start(c, kFadeFirst) - 200, clocks);
  if (run.missed != uint32_t(kFadeCount))
    bench.error(format("SOF_MISS +%u over the %d faded SOFs, each must count one", run.missed, kFadeCount));

  print_frames(board, channel, 0);
  expect_frame_at(channel.carrier(0), kFadeFirst, frame_start(c, kFadeFirst));
  check_frames(bench, board, 0, frames_between(channel.carrier(0), kRate, kFadeFirst + kFadeCount, 1 << 20), kLostEsN0,
               true);
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Frame found in reacquire after a short outage
// ----------------------------------------------------------------------------
// QPSK and 8PSK frames in turn at 50 Msym/s and 20 dB, MISS 0 and HOLD 100.
// The carrier is absent from 100 symbols before the SOF of frame 5 to 150
// symbols after it and returns with a new phase. The missed SOF takes it to
// reacquire, where the SOF of frame 6 is found. Every frame delivered from
// frame 6 on must be right, its hard decisions within the bound at its
// Es/N0, or not be delivered, and the carrier must deliver frames again
// before the run ends.
constexpr int kOutageFrames = 12;
constexpr int kOutageFrame = 5;
constexpr double kOutageEsN0 = 20;

Register reacquire_short_outage("top_impair_reacquire_short_outage", [] {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kOutageFrames, kRate, 31.25e6, 0.001, 2.1, 3801));
  CarrierParams &c = params.carriers[0];
  for (size_t n = 0; n < c.frames.size(); ++n) c.frames[n].fields.modulation = n % 2 ? sir::k8psk : sir::kQpsk;
  c.default_frame = c.frames.back();
  const long gone = frame_start(c, kOutageFrame) - 100;
  c.absent.push_back({symbol_seconds(c, double(gone)), symbol_seconds(c, 250)});
  params.esn0_db = kOutageEsN0;
  params.seed = 3802;
  sir::Channel channel(params);

  CarrierSettings s = settings_for(c);
  s.miss_limit = 0;
  s.hold_timer = 100;
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, kOutageFrames))) + 20000;
  Bench bench("top_impair_reacquire_short_outage", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);
  StateLog trail;
  const uint64_t from = symbol_clock(c, double(gone));
  while (bench.cycle() < from) {
    bench.run(std::min(kPollClocks, from - bench.cycle()));
    trail.add(bench.cycle(), state_of(bench, 0));
  }
  if (trail.last() != kTrack) bench.error(format("carrier in %s at the outage, track expected", state_name(trail.last())));
  const uint32_t missed = read_counter(bench, 0, Counter::kSofMiss);
  while (bench.cycle() < clocks) {
    bench.run(std::min(kPollClocks, clocks - bench.cycle()));
    trail.add(bench.cycle(), state_of(bench, 0));
  }
  std::printf("  outage at clock %llu, states:%s, SOF_MISS +%u\n", (unsigned long long)from,
              trail.describe(from).c_str(), read_counter(bench, 0, Counter::kSofMiss) - missed);
  if (!trail.visited(kReacquire, from) || read_counter(bench, 0, Counter::kSofMiss) == missed)
    bench.error("test setup: no SOF_MISS and reacquire after the outage, the case was not reached");
  print_frames(board, channel, 0);

  // each delivered frame alone against the model, none required
  int good = 0;
  for (const FrameRecord &r : channel.carrier(0).frames()) {
    if (r.index <= kOutageFrame) continue;
    const OutFrame *f = delivered(board, 0, r);
    if (!f) continue;
    SentFrames one;
    one.frames.push_back(r);
    const int errors = bench.errors();
    const CarrierResult result = check_frames(bench, board, 0, one, kOutageEsN0, false);
    if (bench.errors() == errors && result.bit_errors <= result.bound) ++good;
    std::printf("  frame %d (%s): %ld of %ld LLR signs wrong, bound %ld%s%s\n", r.index,
                r.spec.fields.modulation == sir::k8psk ? "8PSK" : "QPSK", result.bit_errors, result.bits, result.bound,
                f->lock_lost ? ", lostlock" : "", f->slip ? ", slip" : "");
  }
  if (!good) bench.error("no frame after the outage was delivered right");
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Header status of a reserved modulation
// ----------------------------------------------------------------------------
// One QPSK carrier at 50 Msym/s and 22 dB in track. Frame 4's header is
// 0x30004 (modulation 3, stream 4) and is sent without a bit error. The
// decoder takes it with no correction and the frame synchronizer fails it,
// so HDR_FAIL counts it, HDR_CORR stays, and HDR_STATUS read 400 symbols
// into the frame's data shows RESULT 3 with the decoded bits and NCORR 0.
constexpr int kReservedFrames = 6;
constexpr int kReservedFrame = 4;
constexpr uint32_t kReservedHeader = 0x30004;
constexpr uint32_t kReservedStatus = 0x00330004;

Register header_status_reserved("top_header_status_reserved", [] {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kReservedFrames, kRate, 31.25e6, 0.001, 0.3, 3901));
  CarrierParams &c = params.carriers[0];
  for (size_t n = 0; n < c.frames.size(); ++n) c.frames[n].fields.code = 0;
  c.frames[kReservedFrame].fields.modulation = sir::kReserved;
  c.default_frame = c.frames.back();
  if (sir::pack_header(c.frames[kReservedFrame].fields) != kReservedHeader)
    throw TestFailure(format("test setup: frame %d's header is 0x%05x", kReservedFrame,
                             sir::pack_header(c.frames[kReservedFrame].fields)));
  params.esn0_db = 22;
  params.seed = 3902;
  sir::Channel channel(params);

  const uint64_t before = symbol_clock(c, double(frame_start(c, kReservedFrame)));
  const uint64_t read_at = symbol_clock(c, double(data_start(c, kReservedFrame) + 400));
  Bench bench("top_header_status_reserved", kRandSeed, read_at + 60000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));
  uint32_t state = kSearch;
  run_polled(bench, before - bench.cycle(), [&](uint32_t seen) { state = seen; });
  if (state != kTrack) bench.error(format("carrier in %s at frame %d, track expected", state_name(state), kReservedFrame));
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
  const uint32_t corrected = read_counter(bench, 0, Counter::kHeaderCorr);
  bench.run(read_at - bench.cycle());
  const HeaderStatus status = read_header_status(bench, 0);
  const uint32_t failed_now = read_counter(bench, 0, Counter::kHeaderFail) - failed;
  const uint32_t corrected_now = read_counter(bench, 0, Counter::kHeaderCorr) - corrected;
  std::printf("  HDR_STATUS %s at data symbol 400 of frame %d, HDR_FAIL +%u, HDR_CORR +%u\n", describe(status).c_str(),
              kReservedFrame, failed_now, corrected_now);
  if (status.raw != kReservedStatus)
    bench.error(format("HDR_STATUS reads 0x%08x, 0x%08x expected (RESULT 3, HDR 0x%05x, NCORR 0)", status.raw,
                       kReservedStatus, kReservedHeader));
  if (failed_now != 1) bench.error(format("HDR_FAIL +%u over frame %d, one failure expected", failed_now, kReservedFrame));
  if (corrected_now) bench.error(format("HDR_CORR +%u over frame %d, its header has no error", corrected_now, kReservedFrame));
  print_frames(board, channel, 0);
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

}  // namespace
}  // namespace tb
