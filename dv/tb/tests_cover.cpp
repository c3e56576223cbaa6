// ============================================================================
// tests_cover.cpp : acquisition transitions outside the link tests
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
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
using sir::FrameSpec;

constexpr double kRate = 50e6;
constexpr double kEsN0 = 13;
constexpr uint64_t kFinePoll = 16;   // clocks between state reads near a short state

// ----------------------------------------------------------------------------
// One QPSK carrier at 50 Msym/s
// ----------------------------------------------------------------------------
CarrierParams carrier_for(int frames, uint64_t seed) {
  return qpsk_stream(frames, kRate, 31.25e6, 0.001, 0.5 + 0.17 * double(seed % 19), seed);
}

// last SOF symbol of frame n
long sof_end(const CarrierParams &c, int n) { return frame_start(c, n) + sir::kSofLen - 1; }

void watch(Bench &bench, StateLog &log, uint64_t until, uint64_t period = kPollClocks) {
  while (bench.cycle() < until) {
    bench.run(std::min(period, until - bench.cycle()));
    log.add(bench.cycle(), state_of(bench, 0));
  }
}

// true when wanted appears in seen as consecutive states
bool in_order(const std::vector<uint32_t> &seen, const std::vector<uint32_t> &wanted) {
  if (wanted.size() > seen.size()) return false;
  for (size_t at = 0; at + wanted.size() <= seen.size(); ++at)
    if (std::equal(wanted.begin(), wanted.end(), seen.begin() + long(at))) return true;
  return false;
}

std::string names(const std::vector<uint32_t> &states) {
  std::string line;
  for (uint32_t s : states) line += std::string(line.empty() ? "" : ", ") + state_name(s);
  return line;
}

uint32_t sticky(Bench &bench) { return bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_STICKY)); }

double steering_share(Bench &bench) {
  const int32_t offset = int32_t(bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_FREQ_OFFSET)));
  return double(offset) * sir::kSampleRate / 4294967296.0 / kRate;
}

// ----------------------------------------------------------------------------
// Delivered frames
// ----------------------------------------------------------------------------
// Checks the delivered frames that belong to part on a scoreboard of their
// own, and that every finished frame of part was delivered.
CarrierResult check_part(Bench &bench, const Scoreboard &all, const SentFrames &part, bool clean_flags,
                         bool first_required = true) {
  CheckOptions o = link_options(kEsN0, first_required ? int(part.finished) : 1);
  o.clean_flags = clean_flags;
  CarrierResult r = check_delivered(bench, all, 0, part, o);
  if (first_required && !part.frames.empty() && part.finished && !delivered(all, 0, part.frames.front()))
    bench.error(format("frame %d, the first that must be delivered, never left the block", part.frames.front().index));
  return r;
}

void expect_undelivered(Bench &bench, const Scoreboard &board, sir::CarrierSource &source, int below) {
  for (const FrameRecord &r : source.frames())
    if (r.index < below && delivered(board, 0, r))
      bench.error(format("frame %d was delivered, its data must be discarded", r.index));
}

void print_delivered(const Scoreboard &board, sir::CarrierSource &source) {
  std::string line;
  for (const OutFrame &f : board.frames(0)) {
    int index = -1;
    for (const FrameRecord &r : source.frames())
      if (r.header == f.first.header) index = r.index;
    line += format(" %d@%llu(%zu beats%s%s%s%s)", index, (unsigned long long)f.first_cycle, f.beats.size(),
                   f.closed ? "" : ", open", f.truncated ? ", truncated" : "", f.sat ? ", sat" : "",
                   f.lock_lost ? ", lostlock" : "");
  }
  std::printf("  frames on the stream:%s\n", line.empty() ? " none" : line.c_str());
}

// ----------------------------------------------------------------------------
// ENABLE cleared in track
// ----------------------------------------------------------------------------
// ENABLE is a shadow setting, so writing it alone changes nothing until a
// restart loads it. The restart that loads ENABLE = 0 must take the carrier
// from track to search, where it stays. Nothing of the carrier leaves
// afterwards except the terminator of the frame that was open on the
// stream, which TRUNC does not count.
Register disable_in_track("top_cover_disable_in_track", [] {
  const int frames = 6;
  ChannelParams params;
  params.carriers.push_back(carrier_for(frames, 1101));
  const CarrierParams &c = params.carriers[0];
  params.esn0_db = kEsN0;
  params.seed = 1102;
  sir::Channel channel(params);

  const uint64_t off = symbol_clock(c, double(data_start(c, 4) + 300));
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, frames))) + 20000;
  Bench bench("top_cover_disable_in_track", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  CarrierSettings s = settings_for(c);
  bring_up(bench, s);
  StateLog log;
  watch(bench, log, off);
  if (log.last() != kTrack) bench.error(std::string("carrier in ") + state_name(log.last()) + ", track not reached");

  // shadow write alone
  s.enable = false;
  bench.write(carrier_word_addr(0, 0), s.words()[0]);
  const uint64_t written = bench.cycle();
  watch(bench, log, written + 2000);
  if (log.since(written) != std::vector<uint32_t>{kTrack})
    bench.error("the state changed after a shadow write of ENABLE = 0:" + log.describe(written));

  // restart with ENABLE = 0
  const uint32_t gen_before = (bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_CSTATUS)) & SIR_RF_CSTATUS_GEN_MASK) >>
                              SIR_RF_CSTATUS_GEN_LSB;
  const ApbResult r = bench.access(true, SIR_RF_RESTART, SIR_RF_RESTART_GO_MASK);
  if (r.slverr) bench.error("restart with ENABLE = 0 refused");
  const uint64_t restarted = bench.cycle();
  const uint32_t status = bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_CSTATUS));
  const uint32_t active = bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_ACT));
  if (status & SIR_RF_CSTATUS_ACQ_MASK) bench.error(std::string("carrier in ") + state_name(status) + " after the restart");
  if (((status & SIR_RF_CSTATUS_GEN_MASK) >> SIR_RF_CSTATUS_GEN_LSB) != ((gen_before + 1) & 3))
    bench.error(format("generation %u after the restart, %u before", (status & SIR_RF_CSTATUS_GEN_MASK) >> 4, gen_before));
  if (active & 1) bench.error("ACT0.ENABLE still set after the restart");
  if (steering_share(bench) != 0) bench.error("FREQ_OFFSET not cleared by the restart");
  const uint64_t quiet_from = bench.cycle();
  log.add(quiet_from, status & SIR_RF_CSTATUS_ACQ_MASK);
  watch(bench, log, clocks);
  if (log.since(quiet_from) != std::vector<uint32_t>{kSearch})
    bench.error("the disabled carrier left search:" + log.describe(restarted));

  // at most the beat on the bus and a terminator after the restart
  long late = 0, starts = 0;
  for (const OutFrame &f : board.frames(0))
    for (const Beat &b : f.beats) {
      if (b.cycle <= restarted + 4) continue;
      const sir::Tuser u = sir::unpack_tuser(b.user);
      if (u.sof) ++starts;
      if (!(u.trunc && b.last) || b.cycle > quiet_from + 2000) ++late;
    }
  if (starts || late) bench.error(format("%ld frame starts and %ld other beats after the disabling restart", starts, late));
  for (const OutFrame &f : board.frames(0))
    if (!f.closed) bench.error(format("a frame started at clock %llu was left open", (unsigned long long)f.first_cycle));
  const uint32_t truncated = read_counter(bench, 0, Counter::kTrunc);
  if (truncated) bench.error(format("TRUNC %u, the terminator after a restart is not counted", truncated));
  std::printf("  states:%s\n", log.describe().c_str());
  print_delivered(board, channel.carrier(0));
  print_carrier_status(bench, 0);

  SentFrames early;
  for (const FrameRecord &f : channel.carrier(0).frames())
    if (f.index >= 2 && f.index < 4) early.frames.push_back(f);
  early.finished = early.frames.size();
  check_part(bench, board, early, true, false);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Clipping burst in frame lock
// ----------------------------------------------------------------------------
// TRKHDR = 15 keeps the carrier in frame lock. A 5 us burst in the data of
// frame 3, shorter than HOLD, must take it to hold and back to frame lock,
// never to reacquire or search. The frame under the burst is delivered whole
// with the saturation flag, every other frame from frame 2 on is clean.
Register clip_in_frame_lock("top_cover_clip_in_frame_lock", [] {
  const int frames = 6;
  const int hit = 3;
  ChannelParams params;
  params.carriers.push_back(carrier_for(frames, 1201));
  const CarrierParams &c = params.carriers[0];
  const long burst_symbol = data_start(c, hit) + 300;
  const double burst_seconds = 5e-6;
  params.esn0_db = kEsN0;
  params.seed = 1202;
  params.clips.push_back({symbol_seconds(c, double(burst_symbol)), burst_seconds});
  sir::Channel channel(params);

  const uint64_t burst = symbol_clock(c, double(burst_symbol));
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, frames))) + 20000;
  Bench bench("top_cover_clip_in_frame_lock", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  CarrierSettings s = settings_for(c);
  s.track_headers = 15;
  bring_up(bench, s);
  StateLog log;
  watch(bench, log, burst);
  if (log.last() != kFrameLock)
    bench.error(std::string("carrier in ") + state_name(log.last()) + " at the burst, frame lock expected");
  const uint64_t start = bench.cycle();
  watch(bench, log, burst + symbol_clock(c, 400), kFinePoll);
  watch(bench, log, clocks);
  std::printf("  burst at clock %llu over %.0f symbols, states:%s\n", (unsigned long long)burst,
              burst_seconds * kRate, log.describe().c_str());
  if (log.since(start) != std::vector<uint32_t>{kFrameLock, kHold, kFrameLock} &&
      log.since(start) != std::vector<uint32_t>{kHold, kFrameLock})
    bench.error("states from the burst on: " + names(log.since(start)) + ", expected hold and back to frame lock");
  if (sticky(bench) & SIR_RF_EVT_LOL_MASK) bench.error("LOL sticky bit set by the burst");

  const SentFrames sent = sent_from(channel.carrier(0), 2, kRate);
  SentFrames clean;
  for (size_t n = 0; n < sent.frames.size(); ++n) {
    const FrameRecord &r = sent.frames[n];
    if (r.index == hit) {
      const OutFrame *f = delivered(board, 0, r);
      const sir::ExpectedFrame e = sir::predict(r);
      if (!f) bench.error("the frame under the burst was not delivered");
      else if (f->truncated || long(f->beats.size()) != e.beats || !f->sat)
        bench.error(format("frame under the burst: %zu beats (model %d), truncated %d, sat %d", f->beats.size(), e.beats,
                           int(f->truncated), int(f->sat)));
      continue;
    }
    clean.frames.push_back(r);
    if (n < sent.finished) clean.finished = clean.frames.size();
  }
  expect_frame_at(channel.carrier(0), hit, frame_start(c, hit));
  check_part(bench, board, clean, true);
  print_delivered(board, channel.carrier(0));
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Carrier gone briefly in frame lock
// ----------------------------------------------------------------------------
// TRKHDR = 15 keeps the carrier in frame lock and MISS = 0 loses lock at the
// first missed SOF. The carrier vanishes in the data of frame 3 and returns
// 200 symbols after frame 4's SOF, long before the reacquire timer. The SOF of
// frame 4 is missed, so the carrier must go to reacquire with one SOF_MISS
// and the LOL event, and frame 5's header must take it back to frame lock
// with its steering kept. Frame 5 was detected in reacquire, so it is
// delivered, and so is every frame after it.
Register vanish_in_frame_lock("top_cover_vanish_in_frame_lock", [] {
  const int frames = 8;
  ChannelParams params;
  params.carriers.push_back(carrier_for(frames, 1301));
  CarrierParams &c = params.carriers[0];
  const long gone_symbol = data_start(c, 3) + 300;
  const long back_symbol = frame_start(c, 4) + 200;
  c.absent.push_back({symbol_seconds(c, double(gone_symbol)), symbol_seconds(c, double(back_symbol - gone_symbol))});
  params.esn0_db = kEsN0;
  params.seed = 1302;
  sir::Channel channel(params);

  const uint64_t clocks = symbol_clock(c, double(frame_start(c, frames))) + 20000;
  Bench bench("top_cover_vanish_in_frame_lock", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  CarrierSettings s = settings_for(c);
  s.track_headers = 15;
  s.miss_limit = 0;
  bring_up(bench, s);
  StateLog log;
  watch(bench, log, symbol_clock(c, double(gone_symbol)));
  if (log.last() != kFrameLock)
    bench.error(std::string("carrier in ") + state_name(log.last()) + " when it vanished, frame lock expected");
  const double steering_before = steering_share(bench);
  const uint64_t gone = bench.cycle();
  const uint32_t misses_before = read_counter(bench, 0, Counter::kSofMiss);
  watch(bench, log, symbol_clock(c, double(frame_start(c, 6))));
  const uint64_t reacquired = log.first(kReacquire, gone);
  const uint64_t missed = symbol_clock(c, double(sof_end(c, 4) + 1));
  const uint32_t misses = read_counter(bench, 0, Counter::kSofMiss) - misses_before;
  std::printf("  gone at clock %llu, SOF of frame 4 due at clock %llu, back at clock %llu, states:%s\n",
              (unsigned long long)gone, (unsigned long long)missed,
              (unsigned long long)symbol_clock(c, double(back_symbol)), log.describe(gone).c_str());
  if (log.since(gone) != std::vector<uint32_t>{kFrameLock, kReacquire, kFrameLock} &&
      log.since(gone) != std::vector<uint32_t>{kReacquire, kFrameLock})
    bench.error("states after the carrier vanished: " + names(log.since(gone)) +
                ", expected reacquire and back to frame lock");
  if (reacquired && (reacquired < missed || reacquired > missed + symbol_clock(c, 300)))
    bench.error(format("reacquire entered at clock %llu, the missed SOF was due at clock %llu",
                       (unsigned long long)reacquired, (unsigned long long)missed));
  if (misses != 1) bench.error(format("%u SOF_MISS counted, MISS = 0 allows one", misses));
  if (!(sticky(bench) & SIR_RF_EVT_LOL_MASK)) bench.error("LOL sticky bit not set by the loss of lock");
  const double steering_after = steering_share(bench);
  std::printf("  FREQ_OFFSET %+.5f of the symbol rate before, %+.5f after, channel %+.5f\n", steering_before,
              steering_after, c.freq_offset / kRate);
  if (std::fabs(steering_after - c.freq_offset / kRate) > 0.002)
    bench.error(format("FREQ_OFFSET %+.5f of the symbol rate after reacquiring, channel at %+.5f", steering_after,
                       c.freq_offset / kRate));
  watch(bench, log, clocks);
  if (log.last() != kFrameLock) bench.error(std::string("carrier in ") + state_name(log.last()) + " at the end");

  expect_frame_at(channel.carrier(0), 4, back_symbol - 200);
  SentFrames early;
  for (const FrameRecord &f : channel.carrier(0).frames())
    if (f.index == 2) early.frames.push_back(f);
  early.finished = early.frames.size();
  check_part(bench, board, early, true, false);
  check_part(bench, board, sent_from(channel.carrier(0), 5, kRate), true);
  print_delivered(board, channel.carrier(0));
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Saturation longer than the hold timer
// ----------------------------------------------------------------------------
// A 1200-symbol burst in the data of frame 4 outlasts HOLD (1000 symbols)
// and covers the SOF of frame 5. The carrier must go from lock to hold and,
// when the timer expires, to reacquire with the LOL event, never to search.
// Issue runs at one symbol per 8 to 8.5 clocks, so the hold lasts between
// 8 and 8.5 clocks per HOLD symbol. The burst ends 700 symbols ahead of
// frame 6, whose header must take the carrier back to frame lock. Frame 6 was
// detected in reacquire, so it and every frame after it are delivered clean.
Register hold_timeout("top_cover_hold_timeout", [] {
  const int frames = 9;
  ChannelParams params;
  params.carriers.push_back(carrier_for(frames, 1401));
  const CarrierParams &c = params.carriers[0];
  const long burst_symbol = data_start(c, 4) + 100;
  const double burst_symbols = 1200;
  params.esn0_db = kEsN0;
  params.seed = 1402;
  params.clips.push_back({symbol_seconds(c, double(burst_symbol)), symbol_seconds(c, burst_symbols)});
  sir::Channel channel(params);

  const uint64_t burst = symbol_clock(c, double(burst_symbol));
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, frames))) + 20000;
  Bench bench("top_cover_hold_timeout", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  CarrierSettings s = settings_for(c);
  bring_up(bench, s);
  StateLog log;
  watch(bench, log, burst);
  if (log.last() != kTrack && log.last() != kFrameLock)
    bench.error(std::string("carrier in ") + state_name(log.last()) + " at the burst, frame lock or track expected");
  const uint64_t start = bench.cycle();
  watch(bench, log, burst + symbol_clock(c, burst_symbols + 300), kFinePoll);
  watch(bench, log, symbol_clock(c, double(frame_start(c, 7))));
  const uint64_t held = log.first(kHold, start);
  const uint64_t expired = log.first(kReacquire, start);
  std::printf("  burst at clock %llu over %.0f symbols, states:%s\n", (unsigned long long)burst, burst_symbols,
              log.describe(start).c_str());
  const std::vector<uint32_t> wanted = {kHold, kReacquire, kFrameLock};
  if (!in_order(log.since(start), wanted) || log.visited(kSearch, start) || log.visited(kAcquire, start))
    bench.error("states from the burst on: " + names(log.since(start)) + ", expected hold, reacquire, frame lock");
  if (held && expired) {
    const uint64_t slack = 2 * (kFinePoll + 8);
    std::printf("  hold lasted %llu clocks, HOLD %d\n", (unsigned long long)(expired - held), s.hold_timer);
    if (expired - held + slack < uint64_t(8 * s.hold_timer) || expired - held > uint64_t(8.5 * s.hold_timer) + slack)
      bench.error(format("hold lasted %llu clocks, HOLD %d symbols allow %d to %.0f", (unsigned long long)(expired - held),
                         s.hold_timer, 8 * s.hold_timer, 8.5 * s.hold_timer));
  }
  if (!(sticky(bench) & SIR_RF_EVT_LOL_MASK)) bench.error("LOL sticky bit not set by the hold timer");
  watch(bench, log, clocks);

  SentFrames early;
  for (const FrameRecord &f : channel.carrier(0).frames())
    if (f.index >= 2 && f.index < 4) early.frames.push_back(f);
  early.finished = early.frames.size();
  check_part(bench, board, early, true, false);
  check_part(bench, board, sent_from(channel.carrier(0), 6, kRate), true);
  print_delivered(board, channel.carrier(0));
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Header of the confirming frame fails
// ----------------------------------------------------------------------------
// The headers of frames 1 and 3 carry four errors that the model's decoder
// refuses. Whichever of frames 0 and 2 is found first in search stays
// pending, and the next SOF confirms it, so at least one of the refused
// headers belongs to a confirming frame. That header must return the carrier
// from acquire to search with one HDR_FAIL, no loss of lock and no steering.
// A refused header found in search itself goes through acquire for its own
// header only. The carrier locks on frames 4 and 5 at the latest, and no
// frame before frame 6 is delivered.
uint64_t refused_pattern(uint32_t header) {
  const uint64_t word = sir::bch_encode(header);
  for (int a = 0; a < 36; ++a)
    for (int b = a + 1; b < 36; ++b) {
      const uint64_t flip = (1ULL << a) | (1ULL << b) | (1ULL << ((a + 13) % 36)) | (1ULL << ((b + 29) % 36));
      if (__builtin_popcountll(flip) == 4 && !sir::bch_decode(word ^ flip).ok) return flip;
    }
  throw TestFailure("test setup: no refused four-error pattern");
}

Register confirming_fail("top_cover_confirming_header_fail", [] {
  const int frames = 9;
  ChannelParams params;
  params.carriers.push_back(carrier_for(frames, 1501));
  CarrierParams &c = params.carriers[0];
  for (int n : {1, 3}) c.frames[n].header_flip = refused_pattern(sir::pack_header(c.frames[n].fields));
  params.esn0_db = kEsN0;
  params.seed = 1502;
  sir::Channel channel(params);

  const uint64_t clocks = symbol_clock(c, double(frame_start(c, frames))) + 20000;
  Bench bench("top_cover_confirming_header_fail", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));
  StateLog log;

  // The state lags the air by the latency of the block, so the state read at
  // the end of a frame's SOF still tells whether a header was pending.
  //
  // A false detection on the data of the frame, which a low THRESH gives,
  // adds a further acquire and search with at most one failure of its own.
  // HDR_FAIL is read at every entry to acquire, so each visit is charged with
  // the failures counted up to the next one.
  int confirming = 0;
  for (int n : {1, 3}) {
    watch(bench, log, symbol_clock(c, double(sof_end(c, n))));
    const uint64_t from = bench.cycle();
    const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
    const uint64_t until = symbol_clock(c, double(frame_start(c, n + 1) - 100));
    std::vector<uint32_t> entries = {failed};
    while (bench.cycle() < until) {
      const uint32_t previous = log.last();
      watch(bench, log, std::min(bench.cycle() + kFinePoll, until), kFinePoll);
      if (log.last() == kAcquire && previous != kAcquire)
        entries.push_back(read_counter(bench, 0, Counter::kHeaderFail));
    }
    const std::vector<uint32_t> seen = log.since(from);
    const uint32_t now = read_counter(bench, 0, Counter::kHeaderFail);
    const uint32_t counted = now - failed;
    const double steering = steering_share(bench);
    std::printf("  frame %d: states %s, HDR_FAIL +%u, FREQ_OFFSET %+.5f\n", n, names(seen).c_str(), counted, steering);

    // states: an optional acquire, then search, acquire, search and so on
    bool alternating = !seen.empty() && seen.back() == kSearch;
    for (size_t i = 0; i < seen.size(); ++i)
      alternating = alternating && (seen[i] == ((seen.size() - i) % 2 ? kSearch : kAcquire));
    const bool confirmed = alternating && seen.front() == kAcquire;
    const bool found = alternating && seen.front() == kSearch && seen.size() >= 3;
    confirming += confirmed;
    if (!confirmed && !found && !(n == 1 && seen == std::vector<uint32_t>{kSearch}))
      bench.error(format("frame %d: states %s, expected acquire then search", n, names(seen).c_str()));

    // failures per visit to acquire, the first being the refused header
    entries.push_back(now);
    if (!confirmed) entries.erase(entries.begin());
    for (size_t v = 0; (confirmed || found) && v + 1 < entries.size(); ++v) {
      const uint32_t visit = entries[v + 1] - entries[v];
      if (v == 0 && visit != 1) bench.error(format("frame %d: HDR_FAIL +%u for the refused header, 1 expected", n, visit));
      if (v > 0 && visit > 1) bench.error(format("frame %d: HDR_FAIL +%u in visit %zu to acquire, at most 1", n, visit, v + 1));
    }
    if (steering != 0) bench.error(format("frame %d: FREQ_OFFSET %+.5f of the symbol rate, no retune was made", n, steering));
  }
  if (!confirming) bench.error("neither refused header belonged to a confirming frame, the case was not reached");
  if (!(sticky(bench) & SIR_RF_EVT_HDR_FAIL_MASK)) bench.error("HDR_FAIL sticky bit not set");
  if (sticky(bench) & SIR_RF_EVT_LOL_MASK) bench.error("LOL sticky bit set");

  const uint64_t again = bench.cycle();
  watch(bench, log, clocks);
  std::printf("  states after frame 3:%s\n", log.describe(again).c_str());
  if (!in_order(log.since(again), {kAcquire, kFrameLock}))
    bench.error("no acquire and frame lock after the refused headers: " + names(log.since(again)));
  expect_undelivered(bench, board, channel.carrier(0), 6);
  check_part(bench, board, sent_from(channel.carrier(0), 6, kRate), true, false);
  print_delivered(board, channel.carrier(0));
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Lone header whose window passes
// ----------------------------------------------------------------------------
// One SOF and a decodable header naming the shortest frame, 200 data symbols,
// then noise alone. The header stays pending until its window passes, which
// must give one SOF_MISS and take the carrier back to search without a
// steering clear, a retune, a loss of lock or a delivered frame.
Register window_passed("top_cover_pending_window_passed", [] {
  ChannelParams params;
  params.carriers.push_back(carrier_for(1, 1601));
  CarrierParams &c = params.carriers[0];
  const long gone_symbol = data_start(c, 0) + 200;
  c.absent.push_back({symbol_seconds(c, double(gone_symbol)), 1.0});
  params.esn0_db = kEsN0;
  params.seed = 1602;
  sir::Channel channel(params);

  const long window = sof_end(c, 1) + 1;
  const uint64_t clocks = symbol_clock(c, double(window + 600));
  Bench bench("top_cover_pending_window_passed", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));
  StateLog log;
  watch(bench, log, symbol_clock(c, double(gone_symbol)));
  if (log.last() != kAcquire || read_counter(bench, 0, Counter::kHeaderFail))
    bench.error(format("after the lone header: %s with HDR_FAIL %u, acquire with none expected", state_name(log.last()),
                       read_counter(bench, 0, Counter::kHeaderFail)));
  const uint64_t pending = bench.cycle();
  watch(bench, log, clocks);
  const uint64_t back = log.first(kSearch, pending);
  const uint64_t due = symbol_clock(c, double(window));
  std::printf("  window due at clock %llu, states:%s\n", (unsigned long long)due, log.describe().c_str());
  if (log.since(pending) != std::vector<uint32_t>{kAcquire, kSearch})
    bench.error("states after the lone header: " + names(log.since(pending)) + ", expected acquire then search");
  if (back && (back < due || back > due + symbol_clock(c, 300)))
    bench.error(format("back in search at clock %llu, the window passed at clock %llu", (unsigned long long)back,
                       (unsigned long long)due));
  const uint32_t misses = read_counter(bench, 0, Counter::kSofMiss);
  if (misses != 1) bench.error(format("%u SOF_MISS counted, one expected for the passed window", misses));
  if (read_counter(bench, 0, Counter::kHeaderFail)) bench.error("a header failure was counted");
  if (sticky(bench) & SIR_RF_EVT_LOL_MASK) bench.error("LOL sticky bit set, reacquire was entered");
  if (steering_share(bench) != 0) bench.error("FREQ_OFFSET not zero, a retune was made for the pending header");
  if (!board.frames(0).empty()) bench.error(format("%zu frames delivered", board.frames(0).size()));
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Reacquire timeout during a header
// ----------------------------------------------------------------------------
// The carrier acquires with steering off and reaches track, then steering is
// switched on. MISS = 0, so when the carrier vanishes in frame 3 the missed
// SOF of frame 4 takes it from track to reacquire well before the loss-of-
// lock timer. It returns ahead of frame 6, and REACQ is set so that the timer
// expires while frame 6's header, detected in reacquire, is being decoded.
// The carrier must go to search with a steering clear, the mixer takes the
// clear and the settle wait starts. The header then decodes in search, which
// makes it a pending header (acquire), and SETTLE (48 symbols, less than the
// 64 symbols the wait lasts at least) must time the wait out in acquire and
// return the carrier to search. Steering is then switched off again, so the
// carrier locks on frames 7 and 8.
//
// Frame 6 started on the stream in acquire, and the settle timeout takes its
// remaining data symbols, so its last symbol never comes. The output buffer
// closes it with a terminator when the next frame starts, which is frame 9
// after the confirming frame, and drops frame 9 whole. TRUNC counts both, and
// frame 10 is the first delivered.
Register reacquire_timeout("top_cover_reacquire_timeout_in_header", [] {
  const int frames = 11;
  ChannelParams params;
  params.carriers.push_back(carrier_for(frames, 1701));
  CarrierParams &c = params.carriers[0];
  const long gone_symbol = data_start(c, 3) + 300;
  const long back_symbol = frame_start(c, 6) - 500;
  c.absent.push_back({symbol_seconds(c, double(gone_symbol)), symbol_seconds(c, double(back_symbol - gone_symbol))});
  params.esn0_db = kEsN0;
  params.seed = 1702;
  sir::Channel channel(params);

  // The timer starts a few symbols after the missed SOF of frame 4, and
  // issue runs some symbols ahead of the frame synchronizer. Aimed at header
  // symbol 15 of frame 6 it expires about halfway between the detection
  // event and the header result, and it stays between them when moved by
  // 12 symbols either way.
  CarrierSettings s = settings_for(c);
  s.miss_limit = 0;
  s.settle_timeout = 48;
  s.reacquire_timer = int((sof_end(c, 6) + 16) - (sof_end(c, 4) + 1));
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, frames))) + 20000;
  Bench bench("top_cover_reacquire_timeout_in_header", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, std::vector<CarrierSettings>{s}, false);
  StateLog log;
  watch(bench, log, symbol_clock(c, double(data_start(c, 3))));
  if (log.last() != kTrack) bench.error(std::string("carrier in ") + state_name(log.last()) + ", track not reached");
  set_steering(bench, true);
  const uint32_t misses_before = read_counter(bench, 0, Counter::kSofMiss);
  const uint32_t failed_before = read_counter(bench, 0, Counter::kHeaderFail);
  const uint64_t gone = symbol_clock(c, double(gone_symbol));
  watch(bench, log, gone);
  watch(bench, log, symbol_clock(c, double(back_symbol)));
  const uint64_t lost = log.first(kReacquire, gone);
  const uint64_t missed = symbol_clock(c, double(sof_end(c, 4) + 1));
  if (log.since(gone) != std::vector<uint32_t>{kTrack, kReacquire})
    bench.error("states while the carrier was away: " + names(log.since(gone)) + ", expected track then reacquire");
  if (lost && (lost < missed || lost > missed + symbol_clock(c, 300)))
    bench.error(format("reacquire entered at clock %llu, the missed SOF was due at clock %llu", (unsigned long long)lost,
                       (unsigned long long)missed));
  if (read_counter(bench, 0, Counter::kSofMiss) - misses_before != 1) bench.error("not exactly one SOF_MISS counted");
  if (!(sticky(bench) & SIR_RF_EVT_LOL_MASK)) bench.error("LOL sticky bit not set by the loss of lock");

  // Fine polling over frame 6, then steering off. HDR_STATUS is read as the
  // carrier enters acquire, before a later detection can overwrite it.
  const uint64_t header = symbol_clock(c, double(frame_start(c, 6)));
  watch(bench, log, header - 2000);
  const uint64_t from = bench.cycle();
  const uint64_t over = header + symbol_clock(c, 300);
  HeaderStatus pending;
  bool pending_read = false;
  while (bench.cycle() < over) {
    watch(bench, log, std::min(bench.cycle() + kFinePoll, over), kFinePoll);
    if (!pending_read && log.last() == kAcquire) {
      pending = read_header_status(bench, 0);
      pending_read = true;
    }
  }
  const double steering = steering_share(bench);
  set_steering(bench, false);
  const std::vector<uint32_t> wanted = {kReacquire, kSearch, kAcquire, kSearch};
  std::printf("  missed SOF due at clock %llu, frame 6 at clock %llu, states:%s\n", (unsigned long long)missed,
              (unsigned long long)header, log.describe(gone).c_str());
  if (log.since(from) != wanted)
    bench.error("states over frame 6: " + names(log.since(from)) + ", expected reacquire, search, acquire, search");

  // Frame 6's header must decode. A false detection on the noise while the
  // carrier is away can fail its own header at a low THRESH, so the failures
  // counted since frame 3 are reported and not required to be zero.
  uint32_t sent_header = 0;
  for (const FrameRecord &r : channel.carrier(0).frames())
    if (r.index == 6) sent_header = r.header;
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail) - failed_before;
  std::printf("  HDR_STATUS in acquire: %s, %u header failures counted since frame 3\n",
              pending_read ? describe(pending).c_str() : "not read", failed);
  if (!pending_read || pending.result != kResultDecoded || !pending.pending || pending.header != sent_header)
    bench.error(format("HDR_STATUS in acquire reads %s, frame 6's header %05x must decode and be pending",
                       pending_read ? describe(pending).c_str() : "nothing", sent_header));
  if (steering != 0) bench.error(format("FREQ_OFFSET %+.5f of the symbol rate, the clears must leave 0", steering));

  // Locked again from frame 7. Frame lock can last a single clock, when the
  // pending and the confirming header make the run of good headers and
  // carrier recovery is already locked, and track is entered only from
  // frame lock, so track read after acquire also shows the frame lock.
  const uint64_t again = bench.cycle();
  watch(bench, log, clocks);
  std::printf("  states after:%s\n", log.describe(again).c_str());
  if (!in_order(log.since(again), {kAcquire, kFrameLock}) && !in_order(log.since(again), {kAcquire, kTrack}))
    bench.error("no acquire and frame lock after the settle timeout: " + names(log.since(again)));
  const FrameRecord *cut = nullptr;
  for (const FrameRecord &r : channel.carrier(0).frames()) {
    if (r.index == 6) cut = &r;
    if (r.index >= 7 && r.index <= 9 && delivered(board, 0, r))
      bench.error(format("frame %d was delivered, it must be discarded or dropped", r.index));
  }
  const OutFrame *open = cut ? delivered(board, 0, *cut) : nullptr;
  if (!open || !open->truncated) bench.error("frame 6 was not started and closed with a terminator");
  const uint32_t truncated = read_counter(bench, 0, Counter::kTrunc);
  if (truncated != 2) bench.error(format("TRUNC %u, the terminator of frame 6 and the dropped frame 9 give 2", truncated));
  check_part(bench, board, sent_from(channel.carrier(0), 10, kRate), true);
  print_delivered(board, channel.carrier(0));
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

}  // namespace
}  // namespace tb
