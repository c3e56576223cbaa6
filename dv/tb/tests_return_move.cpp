// ============================================================================
// tests_return_move.cpp : frames after returns with a move or a search
// ============================================================================
#include <algorithm>
#include <cstdint>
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
#include "sir_refmodel.h"
#include "tests.h"

namespace tb {
namespace {

using sir::CarrierParams;
using sir::ChannelParams;
using sir::FrameRecord;

constexpr double kRate = 50e6;
constexpr double kFrequency = 31.25e6;
constexpr double kEsN0 = 20;
constexpr long kGoneBefore = 100;  // symbols of absence ahead of an SOF
constexpr long kCutMargin = 16;    // data symbols ahead of a cut left unchecked

// ----------------------------------------------------------------------------
// Polled state and main tap
// ----------------------------------------------------------------------------
struct PollLog {
  StateLog states;
  std::vector<uint64_t> clocks;
  std::vector<uint32_t> main_taps;

  void poll(Bench &bench) {
    states.add(bench.cycle(), state_of(bench, 0));
    bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_FREQ_OFFSET));
    clocks.push_back(bench.cycle());
    main_taps.push_back(bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_EQ_MAIN)) & ((1u << SIR_RF_EQ_MAIN_W) - 1));
  }

  // the range of EQ_MAIN read between two clocks
  std::string main_between(uint64_t from, uint64_t to) const {
    uint32_t low = 8, high = 0;
    for (size_t n = 0; n < clocks.size(); ++n)
      if (clocks[n] >= from && clocks[n] < to) {
        low = std::min(low, main_taps[n]);
        high = std::max(high, main_taps[n]);
      }
    if (low > high) return "EQ_MAIN not read";
    return low == high ? format("EQ_MAIN %u", low) : format("EQ_MAIN %u to %u", low, high);
  }

  std::string main_changes() const {
    std::string line;
    uint32_t last = SIR_RF_EQ_MAIN_RESET;
    for (size_t n = 0; n < clocks.size(); ++n) {
      if (main_taps[n] != last) line += format(" %u->%u@%llu", last, main_taps[n], (unsigned long long)clocks[n]);
      last = main_taps[n];
    }
    return line.empty() ? " none" : line;
  }
};

// ----------------------------------------------------------------------------
// Delivered frames against the sent data
// ----------------------------------------------------------------------------
const char *modulation_name(const FrameRecord &r) {
  return r.spec.fields.modulation == sir::k8psk ? "8PSK" : r.spec.fields.modulation == sir::kQpsk ? "QPSK" : "BPSK";
}

long data_symbols(const FrameRecord &r) {
  return long(sir::frame_symbols(r.spec.fields)) - sir::kSofLen - sir::kHdrLen;
}

struct Verdict {
  bool right = false;
  int errors = 0;  // bench errors of the check
  std::string seen;
};

// The whole frame, or its data symbols before a cut when cut >= 0
Verdict judge(Bench &bench, const FrameRecord &r, const OutFrame &f, const PollLog &log, long cut) {
  Verdict v;
  const uint64_t on_air = symbol_clock(kRate, double(r.first_symbol + sir::kSofLen + sir::kHdrLen));
  const uint64_t off_air = symbol_clock(kRate, double(r.first_symbol + sir::frame_symbols(r.spec.fields)));
  const std::string flags = format(", slip %d, lostlock %d, eqrange %d, ", int(f.slip), int(f.lock_lost),
                                   int(f.eq_range)) +
                            log.main_between(on_air, off_air) + " while its data was on the air";
  if (cut < 0) {
    const int before = bench.errors();
    const FrameCheck check = check_alone(bench, 0, r, f, kEsN0, false);
    v.errors = bench.errors() - before;
    v.right = check.errors == 0 && check.result.bit_errors <= check.result.bound;
    v.seen = format("%ld of %ld LLR signs wrong (bound %ld)", check.result.bit_errors, check.result.bits,
                    check.result.bound) +
             (check.first_wrong >= 0 ? format(" in data symbols %ld to %ld", check.first_wrong, check.last_wrong)
                                     : std::string()) +
             flags;
    return v;
  }
  const sir::ExpectedFrame e = sir::predict(r);
  const long per_symbol = sir::bits_per_symbol(r.spec.fields.modulation);
  const long bits = std::min<long>({long(f.llrs.size()), e.bits ? long(e.bits->size()) : 0L, cut * per_symbol});
  long wrong = 0, first = -1, last = -1;
  for (long i = 0; i < bits; ++i)
    if (sir::llr_bit(f.llrs[size_t(i)]) != (*e.bits)[size_t(i)]) {
      ++wrong;
      if (first < 0) first = i / per_symbol;
      last = i / per_symbol;
    }
  const long bound = sir::error_bound(r.spec.fields.modulation, kEsN0, kLinkLoss, bits);
  v.right = bits == cut * per_symbol && wrong <= bound && f.first.header == e.header;
  v.seen = format("%ld of %ld LLR signs wrong (bound %ld) in data symbols 0 to %ld before the cut", wrong, bits,
                  bound, cut - 1) +
           (first >= 0 ? format(", wrong in data symbols %ld to %ld", first, last) : std::string()) + flags;
  return v;
}

bool finished_frame(sir::CarrierSource &source, const FrameRecord &r) {
  return double(r.first_symbol + sir::frame_symbols(r.spec.fields)) + latency_symbols(kRate) < source.symbol_time();
}

// closed frames with a header that no sent frame carries
std::vector<const OutFrame *> unsent_frames(const Scoreboard &board, const sir::CarrierSource &source) {
  std::vector<const OutFrame *> out;
  for (const OutFrame &f : board.frames(0))
    if (f.closed && frame_of(source.frames(), f.first.header) < 0) out.push_back(&f);
  return out;
}

// ----------------------------------------------------------------------------
// Three returns in reacquire with a timing move
// ----------------------------------------------------------------------------
// QPSK and 8PSK frames of one block in turn, MISS 0 and HOLD 100, in track.
// The carrier is absent from 100 symbols before the SOFs of frames 5, 10
// and 15 for 1,000 to 1,060 symbols each, so it returns inside that frame's
// data, 132 to 192 symbols before the next SOF, with a new phase and its
// timing moved by 0.45 to 0.5 symbol either way. The missed SOF takes it to
// reacquire. The SOF after the return comes while the timing loop still
// pulls the move in with its proportional path alone, so it may be missed,
// and the one after that, about 1,250 symbols after the return, is found in
// reacquire or in frame lock and its frame is delivered. Every delivered
// frame must carry the data sent, the frame cut by an outage over its data
// before the cut.
constexpr int kMoveFrames = 20;
constexpr int kMoveReturns = 3;
constexpr int kMoveOutages[kMoveReturns] = {5, 10, 15};
constexpr int kMustAfter = 2;  // frames after the one a return falls in

struct MoveCase {
  uint64_t seed = 1;
  long lengths[kMoveReturns] = {1000, 1000, 1000};  // symbols
  double jump = 0.5;                                // symbols, at every return
};

std::string describe(const MoveCase &k) {
  return format("seed %llu, outages %ld, %ld and %ld symbols, timing move %+.3f", (unsigned long long)k.seed,
                k.lengths[0], k.lengths[1], k.lengths[2], k.jump);
}

// the move is ahead for an even seed and back for an odd one
MoveCase move_case(uint64_t seed) {
  MoveCase k;
  k.seed = seed;
  std::mt19937_64 rng(seed * 7919 + 11);
  for (long &length : k.lengths) length = std::uniform_int_distribution<long>(1000, 1060)(rng);
  k.jump = std::uniform_real_distribution<double>(0.45, 0.5)(rng);
  if (seed % 2) k.jump = -k.jump;
  return k;
}

std::string move_run(const std::string &name, const MoveCase &k) {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kMoveFrames, kRate, kFrequency, 0.001, 0.3 + 0.1 * double(k.seed % 17), k.seed));
  CarrierParams &c = params.carriers[0];
  for (size_t n = 0; n < c.frames.size(); ++n) c.frames[n].fields.modulation = n % 2 ? sir::k8psk : sir::kQpsk;
  c.default_frame = c.frames.back();

  // outages in stream symbols, placed on the air after the earlier moves
  long gone[kMoveReturns], back[kMoveReturns];
  uint64_t gone_clock[kMoveReturns], back_clock[kMoveReturns];
  for (int i = 0; i < kMoveReturns; ++i) {
    gone[i] = frame_start(c, kMoveOutages[i]) - kGoneBefore;
    back[i] = gone[i] + k.lengths[i];
    const double air = double(gone[i]) - k.jump * i;
    c.absent.push_back({symbol_seconds(c, air), symbol_seconds(c, double(k.lengths[i]))});
    gone_clock[i] = symbol_clock(c, air);
    back_clock[i] = symbol_clock(c, air + double(k.lengths[i]));
    if (back[i] + 100 > frame_start(c, kMoveOutages[i] + 1) || back[i] < data_start(c, kMoveOutages[i]))
      return "FAIL test setup: a return falls outside the data of its frame";
  }
  c.return_timing = k.jump;
  params.esn0_db = kEsN0;
  params.seed = k.seed * 31 + 7;
  sir::Channel channel(params);

  CarrierSettings s = settings_for(c);
  s.miss_limit = 0;
  s.hold_timer = 100;
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, kMoveFrames))) + 20000;
  Bench bench(name + " " + describe(k), kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);

  // poll, with the state and SOF_MISS taken at each outage
  PollLog log;
  uint32_t at_outage[kMoveReturns], missed[kMoveReturns + 1];
  int next = 0;
  while (bench.cycle() < clocks) {
    const uint64_t to = next < kMoveReturns ? std::min(gone_clock[next], clocks) : clocks;
    bench.run(std::max<uint64_t>(1, std::min(kPollClocks, to - std::min(to, bench.cycle()))));
    log.poll(bench);
    if (next < kMoveReturns && bench.cycle() >= gone_clock[next]) {
      at_outage[next] = log.states.last();
      missed[next] = read_counter(bench, 0, Counter::kSofMiss);
      ++next;
    }
  }
  missed[kMoveReturns] = read_counter(bench, 0, Counter::kSofMiss);
  if (next < kMoveReturns) return "FAIL test setup: the run ended before the last outage";

  std::printf("  %s\n  states:%s\n", describe(k).c_str(), log.states.describe().c_str());
  std::printf("  EQ_MAIN changes (old->new@clock):%s\n", log.main_changes().c_str());
  std::printf("  frames on the stream (index@clock(beats)):%s\n", stream_line(board, 0, channel.carrier(0)).c_str());
  if (at_outage[0] != kTrack)
    return "FAIL " + format("test setup: carrier in %s at the first outage, track expected", state_name(at_outage[0]));

  std::vector<std::string> failures;
  int frame_errors = 0;
  for (int i = 0; i < kMoveReturns; ++i) {
    const uint64_t until = i + 1 < kMoveReturns ? gone_clock[i + 1] : clocks;
    const uint64_t reacquire = log.states.first(kReacquire, gone_clock[i]);
    std::printf("  return %d: outage clocks %llu to %llu, %s at the outage, SOF_MISS +%u, reacquire read at %llu, "
                "frame lock at %llu\n",
                i + 1, (unsigned long long)gone_clock[i], (unsigned long long)back_clock[i], state_name(at_outage[i]),
                missed[i + 1] - missed[i], (unsigned long long)reacquire,
                (unsigned long long)(reacquire ? log.states.first(kFrameLock, reacquire) : 0));
    if (!reacquire || reacquire >= until || missed[i + 1] == missed[i])
      failures.push_back(format("return %d: no SOF_MISS and reacquire after the outage, the case was not reached", i + 1));
  }

  // every delivered frame, and the ones that must be
  for (const FrameRecord &r : channel.carrier(0).frames()) {
    int after = -1;  // the return that r follows
    for (int i = 0; i < kMoveReturns; ++i)
      if (r.index > kMoveOutages[i]) after = i;
    const bool cut = after + 1 < kMoveReturns && r.index == kMoveOutages[after + 1] - 1;
    const int last_required = after + 1 < kMoveReturns ? kMoveOutages[after + 1] - 2 : kMoveFrames - 1;
    const bool required = after >= 0 && r.index >= kMoveOutages[after] + kMustAfter && r.index <= last_required &&
                          finished_frame(channel.carrier(0), r);
    const OutFrame *f = delivered(board, 0, r);
    if (!f) {
      if (required)
        failures.push_back(format("frame %d (%s) not delivered, return %d came inside frame %d", r.index,
                                  modulation_name(r), after + 1, kMoveOutages[after]));
      continue;
    }
    const Verdict v = judge(bench, r, *f, log, cut ? data_symbols(r) - kGoneBefore - kCutMargin : -1);
    frame_errors += v.errors;
    bool first_after = after >= 0;
    for (const FrameRecord &q : channel.carrier(0).frames())
      if (q.index > kMoveOutages[after < 0 ? 0 : after] && q.index < r.index && delivered(board, 0, q))
        first_after = false;
    std::printf("  frame %d (%s), delivered from clock %llu: %s%s\n", r.index, modulation_name(r),
                (unsigned long long)f->first_cycle, v.seen.c_str(), v.right ? "" : ", WRONG");
    if (!v.right)
      failures.push_back(format("frame %d (%s%s) delivered wrong, ", r.index, modulation_name(r),
                                first_after ? format(", first after return %d", after + 1) : std::string()) +
                         v.seen);
  }

  // a header never sent is a false frame on noise while the carrier is away
  for (const OutFrame *f : unsent_frames(board, channel.carrier(0))) {
    int during = -1;
    for (int i = 0; i < kMoveReturns; ++i)
      if (f->first_cycle >= gone_clock[i]) during = i;
    bool away = false;
    if (during >= 0)
      for (const FrameRecord &r : channel.carrier(0).frames()) {
        const OutFrame *g = delivered(board, 0, r);
        if (r.index > kMoveOutages[during] && g) {
          away = f->first_cycle < g->first_cycle;
          break;
        }
      }
    std::printf("  frame with header 0x%05x, never sent, delivered from clock %llu%s\n", f->first.header,
                (unsigned long long)f->first_cycle, away ? ", on noise before the first frame after the return" : "");
    if (!away)
      failures.push_back(format("frame with header 0x%05x, never sent, delivered from clock %llu", f->first.header,
                                (unsigned long long)f->first_cycle));
  }
  if (bench.errors() > frame_errors) failures.push_back("stream: " + bench.first_error());
  print_carrier_status(bench, 0);
  return case_result(failures);
}

void move_cases(const std::string &name, const std::vector<MoveCase> &cases) {
  std::vector<std::string> names;
  std::vector<std::function<std::string()>> jobs;
  for (const MoveCase &k : cases) {
    names.push_back(describe(k));
    jobs.push_back([name, k] { return move_run(name, k); });
  }
  run_cases(names, jobs);
}

Register timing_move_miss0("top_return_timing_move_miss0", [] {
  std::vector<MoveCase> cases;
  for (uint64_t seed : {4101, 4104, 4106, 4112}) cases.push_back(move_case(seed));
  move_cases("top_return_timing_move_miss0", cases);
});

Register timing_move_miss0_sweep(
    "top_return_timing_move_miss0_sweep",
    [] {
      std::vector<MoveCase> cases;
      for (uint64_t seed = 4101; seed < 4101 + 24; ++seed) cases.push_back(move_case(seed));
      move_cases("top_return_timing_move_miss0_sweep", cases);
    },
    true);

// ----------------------------------------------------------------------------
// Return to search at an offset
// ----------------------------------------------------------------------------
// 8PSK and QPSK frames of one block in turn, offset by -3.5% of the symbol
// rate, THRESH 8, LOL 2,404 and REACQ 2,148 symbols, in track. The carrier
// is absent for 14,000 symbols from 100 to 1,000 symbols before the SOF of
// frame 7, drawn from the seed, long enough to pass through reacquire to
// search, and returns with a new phase and the same timing. The first whole frame after the return can be
// found in search, the next one confirms it and the one after that is the
// first delivered. One SOF may be missed, so every frame from the fourth
// after the return on must be delivered, and every delivered frame must
// carry the data sent.
constexpr int kSearchOutage = 7;
constexpr long kSearchAway = 14000;  // symbols
constexpr double kSearchOffset = -0.035;
constexpr double kSearchThreshold = 8;
constexpr int kSearchLol = 2404;    // symbols
constexpr int kSearchReacq = 2148;  // symbols
constexpr int kSearchAfter = 7;     // frames sent after the return
constexpr int kSearchMustFrom = 3;  // from the first whole frame after the return

std::string search_run(const std::string &name, uint64_t seed) {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(1, kRate, kFrequency, kSearchOffset, 0.3 + 0.1 * double(seed % 17), seed));
  CarrierParams &probe = params.carriers[0];
  std::mt19937_64 rng(seed * 7919 + 13);
  const long lead = std::uniform_int_distribution<long>(kGoneBefore, 1000)(rng);
  const long gone = frame_start(probe, kSearchOutage) - lead;
  const long back = gone + kSearchAway;
  int first = kSearchOutage;
  while (frame_start(probe, first) < back) ++first;
  const int frames = first + kSearchAfter;

  params.carriers[0] = qpsk_stream(frames, kRate, kFrequency, kSearchOffset, 0.3 + 0.1 * double(seed % 17), seed);
  CarrierParams &c = params.carriers[0];
  for (size_t n = 0; n < c.frames.size(); ++n) c.frames[n].fields.modulation = n % 2 ? sir::kQpsk : sir::k8psk;
  c.default_frame = c.frames.back();
  c.absent.push_back({symbol_seconds(c, double(gone)), symbol_seconds(c, double(kSearchAway))});
  params.esn0_db = kEsN0;
  params.seed = seed * 31 + 7;
  sir::Channel channel(params);

  CarrierSettings s;
  {
    ThresholdScope scope(kSearchThreshold);
    s = settings_for(c);
  }
  s.lock_loss_timer = kSearchLol;
  s.reacquire_timer = kSearchReacq;
  const uint64_t gone_clock = symbol_clock(c, double(gone));
  const uint64_t back_clock = symbol_clock(c, double(back));
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, frames))) + 20000;
  Bench bench(name + format(" seed %llu", (unsigned long long)seed), kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);

  PollLog log;
  uint32_t at_outage = 8;
  while (bench.cycle() < clocks) {
    const uint64_t to = at_outage == 8 ? std::min(gone_clock, clocks) : clocks;
    bench.run(std::max<uint64_t>(1, std::min(kPollClocks, to - std::min(to, bench.cycle()))));
    log.poll(bench);
    if (at_outage == 8 && bench.cycle() >= gone_clock) at_outage = log.states.last();
  }
  const uint64_t reacquire = log.states.first(kReacquire, gone_clock);
  const uint64_t search = reacquire ? log.states.first(kSearch, reacquire) : 0;
  std::printf("  seed %llu, THRESH %d, outage from %ld symbols before the SOF of frame %d, clocks %llu to %llu, first "
              "whole frame after the return %d (%s)\n",
              (unsigned long long)seed, s.sof_threshold, lead, kSearchOutage, (unsigned long long)gone_clock,
              (unsigned long long)back_clock, first, c.frames[size_t(first)].fields.modulation == sir::k8psk ? "8PSK" : "QPSK");
  std::printf("  states:%s\n", log.states.describe().c_str());
  std::printf("  hold %sread after the outage\n", log.states.visited(kHold, gone_clock) ? "" : "not ");
  std::printf("  EQ_MAIN changes (old->new@clock):%s\n", log.main_changes().c_str());
  std::printf("  frames on the stream (index@clock(beats)):%s\n", stream_line(board, 0, channel.carrier(0)).c_str());
  if (s.sof_threshold != int(kSearchThreshold * 16))
    return format("FAIL test setup: THRESH %d, %d expected", s.sof_threshold, int(kSearchThreshold * 16));
  if (at_outage != kTrack)
    return "FAIL " + format("test setup: carrier in %s at the outage, track expected", state_name(at_outage));
  if (!reacquire || !search || search >= back_clock)
    return "FAIL test setup: the carrier did not pass through reacquire to search while away, the case was not reached";

  std::vector<std::string> failures;
  int frame_errors = 0, found = -1;
  for (const FrameRecord &r : channel.carrier(0).frames()) {
    const bool required = r.index >= first + kSearchMustFrom && finished_frame(channel.carrier(0), r);
    const OutFrame *f = delivered(board, 0, r);
    if (!f) {
      if (required) failures.push_back(format("frame %d (%s) not delivered", r.index, modulation_name(r)));
      continue;
    }
    const bool cut = r.index == kSearchOutage - 1;
    const Verdict v = judge(bench, r, *f, log, cut ? data_symbols(r) - lead - kCutMargin : -1);
    frame_errors += v.errors;
    if (found < 0 && r.index >= first) found = r.index;
    std::printf("  frame %d (%s), delivered from clock %llu: %s%s\n", r.index, modulation_name(r),
                (unsigned long long)f->first_cycle, v.seen.c_str(), v.right ? "" : ", WRONG");
    if (!v.right)
      failures.push_back(format("frame %d (%s%s) delivered wrong, ", r.index, modulation_name(r),
                                r.index == found ? ", first after the return" : "") +
                         v.seen);
  }
  const OutFrame *first_right = nullptr;
  for (const FrameRecord &r : channel.carrier(0).frames())
    if (r.index >= first && (first_right = delivered(board, 0, r))) break;
  for (const OutFrame *f : unsent_frames(board, channel.carrier(0))) {
    const bool away = f->first_cycle >= gone_clock && (!first_right || f->first_cycle < first_right->first_cycle);
    std::printf("  frame with header 0x%05x, never sent, delivered from clock %llu%s\n", f->first.header,
                (unsigned long long)f->first_cycle, away ? ", on noise while the carrier was away" : "");
    if (!away)
      failures.push_back(format("frame with header 0x%05x, never sent, delivered from clock %llu", f->first.header,
                                (unsigned long long)f->first_cycle));
  }
  if (bench.errors() > frame_errors) failures.push_back("stream: " + bench.first_error());
  print_carrier_status(bench, 0);
  return case_result(failures);
}

void search_cases(const std::string &name, const std::vector<uint64_t> &seeds) {
  std::vector<std::string> names;
  std::vector<std::function<std::string()>> jobs;
  for (uint64_t seed : seeds) {
    names.push_back(format("seed %llu", (unsigned long long)seed));
    jobs.push_back([name, seed] { return search_run(name, seed); });
  }
  run_cases(names, jobs);
}

Register return_to_search_offset("top_return_to_search_offset", [] {
  search_cases("top_return_to_search_offset", {4201, 4207, 4213});
});

Register return_to_search_offset_sweep(
    "top_return_to_search_offset_sweep",
    [] {
      std::vector<uint64_t> seeds;
      for (uint64_t seed = 4201; seed < 4201 + 24; ++seed) seeds.push_back(seed);
      search_cases("top_return_to_search_offset_sweep", seeds);
    },
    true);

}  // namespace
}  // namespace tb
