// ============================================================================
// tests_return.cpp : returns after an outage and tap shifts near headers
// ============================================================================
#include <algorithm>
#include <cmath>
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

constexpr double kFrequency = 31.25e6;

// ----------------------------------------------------------------------------
// Frames after a return
// ----------------------------------------------------------------------------
const char *modulation_name(const FrameRecord &r) { return r.spec.fields.modulation == sir::k8psk ? "8PSK" : "QPSK"; }

// Every frame of a carrier from a frame on, delivered right or not at all,
// and at least one delivered right
struct AfterReturn {
  std::vector<std::string> failures;
  int right = 0;
  int first_found = -1;
};

AfterReturn frames_after(Bench &bench, const Scoreboard &board, int carrier, const sir::CarrierSource &source,
                         int after, double esn0_db) {
  AfterReturn out;
  for (const FrameRecord &r : source.frames()) {
    if (r.index <= after) continue;
    const OutFrame *f = delivered(board, carrier, r);
    if (!f) continue;
    if (out.first_found < 0) out.first_found = r.index;
    const FrameCheck check = check_alone(bench, carrier, r, *f, esn0_db, false);
    const bool right = check.errors == 0 && check.result.bit_errors <= check.result.bound;
    out.right += right;
    const std::string seen =
        format("%ld of %ld LLR signs wrong (bound %ld)", check.result.bit_errors, check.result.bits, check.result.bound) +
        (check.first_wrong >= 0 ? format(" in data symbols %ld to %ld", check.first_wrong, check.last_wrong)
                                : std::string()) +
        format(", slip %d, lostlock %d", int(f->slip), int(f->lock_lost));
    std::printf("  carrier %d frame %d (%s), delivered from clock %llu: %s%s\n", carrier, r.index, modulation_name(r),
                (unsigned long long)f->first_cycle, seen.c_str(), right ? "" : ", WRONG");
    if (!right)
      out.failures.push_back(format("frame %d (%s%s) delivered wrong, ", r.index, modulation_name(r),
                                    r.index == out.first_found ? ", first after the return" : "") +
                             seen);
  }
  if (!out.right) out.failures.push_back("no frame after the outage was delivered right");
  return out;
}

// ----------------------------------------------------------------------------
// Return probe: two carriers, one absent
// ----------------------------------------------------------------------------
// Carrier 0 is absent from 100 symbols before the SOF of frame 5 for 200 to
// 3,000 symbols and returns with a new phase and its timing moved by 0.25 to
// 0.5 symbol either way. Its frames alternate between QPSK and 8PSK so that
// the first whole frame after the return is 8PSK. Carrier 1 runs beside it
// at the same rate and is never absent. Steering is off, so carrier 1 must
// deliver exactly the beats of a run in which carrier 0 is disabled. The
// same cases are also run with carrier 0 alone at the full input level and
// steering on, as in top_loops_reacquire_timing_move_sweep, whose settings
// both runs share: 20 dB, MISS 0 and HOLD 100.
constexpr int kOutageFrame = 5;
constexpr long kGoneBefore = 100;
constexpr int kMissLimit = 0;
constexpr int kHoldTimer = 100;
constexpr double kOutageEsN0 = 20;
constexpr double kOtherFrequency = -70e6;
constexpr int kFramesAfter = 4;

struct ReturnCase {
  double rate = 50e6;
  long length = 1000;  // symbols
  double jump = 0.5;   // symbols
  uint64_t seed = 1;
  bool pair = true;  // carrier 1 beside it and steering off
};

std::string describe(const ReturnCase &k) {
  return format("%.0f Msym/s, outage %ld symbols, timing move %+.3f, seed %llu%s", k.rate / 1e6, k.length, k.jump,
                (unsigned long long)k.seed, k.pair ? "" : ", alone with steering");
}

struct ReturnChannel {
  ChannelParams params;
  long gone = 0;   // symbol of carrier 0 at which it goes
  int first = 0;   // first frame of carrier 0 whose SOF starts after the return
  int frames = 0;  // frames of carrier 0
};

ReturnChannel return_channel(const ReturnCase &k) {
  ReturnChannel out;
  const CarrierParams probe = qpsk_stream(kOutageFrame + 8, k.rate, kFrequency, 0.001, 0, k.seed);
  out.gone = frame_start(probe, kOutageFrame) - kGoneBefore;
  out.first = kOutageFrame;
  while (frame_start(probe, out.first) < out.gone + k.length) ++out.first;
  out.frames = out.first + kFramesAfter;

  CarrierParams a = qpsk_stream(out.frames, k.rate, kFrequency, 0.001, 0.3 + 0.1 * double(k.seed % 17), k.seed);
  for (size_t n = 0; n < a.frames.size(); ++n)
    a.frames[n].fields.modulation = (int(n) - out.first) % 2 ? sir::kQpsk : sir::k8psk;
  a.default_frame = a.frames.back();
  a.absent.push_back({symbol_seconds(a, double(out.gone)), symbol_seconds(a, double(k.length))});
  a.return_timing = k.jump;
  CarrierParams b =
      qpsk_stream(out.frames, k.rate, kOtherFrequency, 0.001, 1.1 + 0.1 * double(k.seed % 13), k.seed + 5000);
  for (size_t n = 0; n < b.frames.size(); ++n) b.frames[n].fields.modulation = n % 2 ? sir::k8psk : sir::kQpsk;
  b.default_frame = b.frames.back();
  out.params.carriers = {a};
  if (k.pair) out.params.carriers.push_back(b);
  out.params.reference = 0;
  out.params.esn0_db = kOutageEsN0;
  out.params.seed = k.seed * 31 + 7;
  return out;
}

// shared: both carriers enabled; otherwise carrier 1 alone
std::string return_run(const ReturnCase &k, bool shared) {
  ReturnChannel rc = return_channel(k);
  sir::Channel channel(rc.params);
  const CarrierParams &c = rc.params.carriers[0];
  if (frame_start(c, rc.first) < rc.gone + k.length ||
      rc.params.carriers[0].frames[size_t(rc.first)].fields.modulation != sir::k8psk)
    return "FAIL test setup: the first frame after the return is not 8PSK";

  std::vector<CarrierSettings> s = settings_for(rc.params);
  s[0].miss_limit = kMissLimit;
  s[0].hold_timer = kHoldTimer;
  s[0].enable = shared;
  const uint64_t outage = symbol_clock(c, double(rc.gone));
  const uint64_t back = symbol_clock(c, double(rc.gone + k.length));
  const uint64_t samples = symbol_clock(c, double(frame_start(c, rc.frames))) + 20000;
  const uint64_t clocks = samples + (shared ? drain_clocks(k.rate) : 0);
  Bench bench(format("top_return_outage_probe %s ", shared ? "shared" : "alone") + describe(k), kRandSeed,
              clocks + 40000);
  Scoreboard board(bench);
  std::vector<Beat> beats[kCarriers];
  bench.sink().on_beat = [&board, &beats](const Beat &beat) {
    beats[beat.dest & (kCarriers - 1)].push_back(beat);
    board.on_beat(beat);
  };
  bench.set_channel(&channel);
  if (k.pair)
    bring_up(bench, s, false);
  else
    bring_up(bench, s[0]);

  // both runs read the same registers at the same clocks
  StateLog trail;
  uint32_t missed = 0;
  uint32_t at_outage = 8, at_return = 8;
  while (bench.cycle() < clocks) {
    const uint64_t to = bench.cycle() < outage ? outage : clocks;
    bench.run(std::min(kPollClocks, to - bench.cycle()));
    const bool reached = at_outage == 8 && bench.cycle() >= outage;
    const bool returned = at_return == 8 && bench.cycle() >= back;
    trail.add(bench.cycle(), state_of(bench, 0));
    if (reached) {
      at_outage = trail.last();
      missed = read_counter(bench, 0, Counter::kSofMiss);
    }
    if (returned) at_return = trail.last();
  }
  std::vector<std::string> problems;
  if (shared) {
    const uint32_t missed_now = read_counter(bench, 0, Counter::kSofMiss) - missed;
    const uint64_t reacquire = trail.first(kReacquire, outage);
    std::printf("  %s\n  outage at clock %llu, return at clock %llu in %s, reacquire read at %llu, first frame after "
                "the return %d (8PSK)\n",
                describe(k).c_str(), (unsigned long long)outage, (unsigned long long)back, state_name(at_return),
                (unsigned long long)reacquire, rc.first);
    std::printf("  states:%s, SOF_MISS +%u\n", trail.describe(outage).c_str(), missed_now);
    std::printf("  carrier 0 frames (index@clock(beats)):%s\n", stream_line(board, 0, channel.carrier(0)).c_str());
    if (at_outage != kTrack)
      problems.push_back(format("test setup: carrier 0 in %s at the outage, track expected", state_name(at_outage)));
    else if (!reacquire || !missed_now)
      problems.push_back("test setup: no SOF_MISS and reacquire after the outage, the case was not reached");
    else {
      const int before = bench.errors();
      AfterReturn after = frames_after(bench, board, 0, channel.carrier(0), kOutageFrame, kOutageEsN0);
      const int frame_errors = bench.errors() - before;
      for (const std::string &f : after.failures) problems.push_back("carrier 0: " + f);
      if (bench.errors() > frame_errors) problems.push_back("stream: " + bench.first_error());
    }
    print_carrier_status(bench, 0);
    if (!k.pair) return case_result(problems);
  } else {
    if (!beats[0].empty()) problems.push_back("beats on disabled carrier 0");
    CheckOptions o = link_options(kOutageEsN0, 1);
    o.required = finished(channel.carrier(1), latency_symbols(k.rate)).size();
    const CarrierResult r = board.check_carrier(1, channel.carrier(1).frames(), o);
    std::printf("  carrier 1 alone: %d frames checked, %ld bit errors in %ld bits (bound %ld)\n", r.frames_checked,
                r.bit_errors, r.bits, r.bound);
    if (bench.errors()) problems.push_back("carrier 1 alone: " + bench.first_error());
  }
  std::printf("  carrier 1 frames (index@clock(beats)):%s\n", stream_line(board, 1, channel.carrier(1)).c_str());
  print_carrier_status(bench, 1);
  return pack_beats(bench, problems, beats, {1});
}

// Empty when the alone beats are a prefix of the shared beats
std::string prefix_difference(const std::vector<Beat> &alone, const std::vector<Beat> &shared) {
  const size_t n = std::min(alone.size(), shared.size());
  for (size_t i = 0; i < n; ++i)
    if (alone[i].data != shared[i].data || alone[i].user != shared[i].user || alone[i].last != shared[i].last)
      return format("beat %zu differs: data %016llx/%016llx tuser %08x/%08x at clocks %llu/%llu (alone/shared)", i,
                    (unsigned long long)alone[i].data, (unsigned long long)shared[i].data, alone[i].user,
                    shared[i].user, (unsigned long long)alone[i].cycle, (unsigned long long)shared[i].cycle);
  if (shared.size() < alone.size())
    return format("shared run delivered %zu beats, alone run %zu", shared.size(), alone.size());
  return "";
}

void return_cases(const std::vector<ReturnCase> &cases) {
  std::vector<std::function<std::string()>> jobs;
  for (const ReturnCase &k : cases) {
    jobs.push_back([k] { return return_run(k, true); });
    jobs.push_back([k] { return return_run(k, false); });
  }
  std::fflush(stdout);
  const std::vector<ChildResult> children = run_children(jobs);
  std::vector<std::string> failures;
  int passed = 0;
  for (size_t n = 0; n < cases.size(); ++n) {
    const ChildResult &shared = children[2 * n], &alone = children[2 * n + 1];
    std::printf("  -- case %zu, %s, shared run\n%s  -- alone run\n%s", n, describe(cases[n]).c_str(),
                shared.log.c_str(), alone.log.c_str());
    std::vector<Beat> shared_beats[kCarriers], alone_beats[kCarriers];
    std::vector<std::string> found;
    const std::string shared_failure = unpack_beats(shared, shared_beats);
    const std::string alone_failure = unpack_beats(alone, alone_beats);
    if (!shared_failure.empty()) found.push_back("shared run: " + shared_failure);
    if (!alone_failure.empty()) found.push_back("alone run: " + alone_failure);
    const std::string diff = prefix_difference(alone_beats[1], shared_beats[1]);
    std::printf("  carrier 1: %zu beats alone, %zu shared%s\n", alone_beats[1].size(), shared_beats[1].size(),
                diff.empty() ? ", alone run a prefix of the shared run" : "");
    if (!diff.empty()) found.push_back("carrier 1 alone against shared: " + diff);
    if (alone_beats[1].empty()) found.push_back("carrier 1 delivered nothing alone, nothing was compared");
    if (found.empty()) ++passed;
    for (const std::string &f : found) failures.push_back(describe(cases[n]) + ": " + f);
  }
  std::printf("  %d of %zu cases passed\n", passed, cases.size());
  if (failures.empty()) return;
  for (const std::string &f : failures) std::printf("  failure: %s\n", f.c_str());
  throw TestFailure(format("%zu failures in %zu of %zu cases, first: ", failures.size(), cases.size() - size_t(passed),
                           cases.size()) +
                    failures.front());
}

// The 16 corners of rate, outage length, move size and move sign, then
// outage lengths and moves drawn per seed
std::vector<ReturnCase> return_sweep(uint64_t first, int count) {
  const long lengths[] = {200, 3000};
  const double moves[] = {0.25, 0.5};
  std::vector<ReturnCase> cases;
  for (int n = 0; n < count; ++n) {
    ReturnCase k;
    k.seed = first + uint64_t(n);
    std::mt19937_64 rng(k.seed * 7919 + 11);
    k.rate = n % 2 ? 36e6 : 50e6;
    if (n < 16) {
      k.length = lengths[(n >> 1) & 1];
      k.jump = moves[(n >> 2) & 1] * ((n >> 3) & 1 ? -1 : 1);
    } else {
      k.length = std::uniform_int_distribution<long>(200, 3000)(rng);
      k.jump = std::uniform_real_distribution<double>(0.25, 0.5)(rng) * (n % 4 >= 2 ? -1 : 1);
    }
    cases.push_back(k);
  }
  return cases;
}

void single_cases(std::vector<ReturnCase> cases) {
  std::vector<std::string> names;
  std::vector<std::function<std::string()>> jobs;
  for (ReturnCase &k : cases) {
    k.pair = false;
    names.push_back(describe(k));
    jobs.push_back([k] { return return_run(k, true); });
  }
  run_cases(names, jobs);
}

Register return_probe(
    "top_return_outage_probe",
    [] {
      std::vector<std::string> failures;
      for (const std::function<void()> &part : std::vector<std::function<void()>>{
               [] { return_cases(return_sweep(7101, 24)); }, [] { single_cases(return_sweep(7101, 24)); }}) {
        try {
          part();
        } catch (const TestFailure &f) {
          failures.push_back(f.what());
        }
      }
      fail_on(failures);
    },
    true);

// ----------------------------------------------------------------------------
// Tap shifts near a header
// ----------------------------------------------------------------------------
// The moving ray of top_eq_shift_drift, with the symbol clock off by 100 to
// 300 ppm either way. The moves start so that the shift they ask for falls
// about 48 symbols before to 48 symbols after header symbol 0 of frames 3 and
// 5, one placement per run. Every header that the model decodes is delivered,
// and every delivered frame is right, except where EQ_RANGE counts a shift
// past the range.
constexpr int kShiftFrames = 7;
constexpr double kBoundEsN0 = 9.80;         // QPSK at BER 1e-3
constexpr int kEqLms = 7;                   // LMS step 2^-7
constexpr long kLaterLead = 445 - 18;       // move start ahead of header symbol 0, later move
constexpr long kEarlierLead = 420 - 18;     // and back
constexpr long kMoveWindow = 1000;          // symbols from a move's start that hold its shift
constexpr int kFirstChecked = 3;            // first frame that must be delivered
constexpr uint64_t kMainPoll = 32;          // clocks between EQ_MAIN reads
constexpr uint32_t kEqRangeOffset = 0x05C;  // carrier page, RO

struct RangeRead {
  uint64_t clock = 0;
  int frame = 0;  // on the air at the read
};

struct NearCase {
  long placement = 0;  // symbols from header symbol 0
  double ppm = 100;
  uint64_t seed = 1;
};

std::string describe(const NearCase &k) {
  return format("placement %+ld symbols, %+.0f ppm, seed %llu", k.placement, k.ppm, (unsigned long long)k.seed);
}

std::string near_run(const NearCase &k) {
  const CarrierParams plan = ray_plan(kShiftFrames);
  const long header3 = frame_start(plan, 3) + sir::kSofLen;
  const long header5 = frame_start(plan, 5) + sir::kSofLen;
  const RayMove later = {header3 + k.placement - kLaterLead, 25};
  const RayMove earlier = {header5 + k.placement - kEarlierLead, 25};
  ChannelParams params = ray_channel(kShiftFrames, later, earlier, k.ppm, k.seed);
  sir::Channel channel(params);
  const CarrierParams &c = params.carriers[0];
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, kShiftFrames))) + 20000;
  Bench bench("top_eq_shift_near_header " + describe(k), kRandSeed, clocks + clocks / 4 + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  CarrierSettings settings = settings_for(c);
  settings.eq_lms = kEqLms;
  bring_up(bench, settings);

  const uint64_t later_start = symbol_clock(c, double(later.start));
  const uint64_t earlier_start = symbol_clock(c, double(earlier.start));
  const double margin = latency_symbols(c.symbol_rate);
  const long first_header = frame_start(plan, 0) + sir::kSofLen;
  const long frame_length = frame_start(plan, 1) - frame_start(plan, 0);
  uint32_t main_tap = 3, range = 0, state = kSearch, at_later = kSearch, at_earlier = kSearch;
  uint64_t next_state = 0;
  std::string changes, ranges;
  std::vector<RangeRead> range_reads;
  StateLog trail;
  while (bench.cycle() < clocks) {
    bench.run(std::min(kMainPoll, clocks - bench.cycle()));
    bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_FREQ_OFFSET));
    const uint32_t now_main = bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_EQ_MAIN)) & ((1u << SIR_RF_EQ_MAIN_W) - 1);
    // symbol on the air, from header symbol 0 of the nearest frame
    const double symbol = double(bench.cycle()) / sir::kSampleRate * c.symbol_rate;
    const long frame = std::max(0L, std::lround((symbol - double(first_header)) / double(frame_length)));
    const long from_header = long(std::floor(symbol)) - (frame_start(plan, int(frame)) + sir::kSofLen);
    if (now_main != main_tap)
      changes += format(" %u->%u@%llu(frame %ld, %+ld)", main_tap, now_main, (unsigned long long)bench.cycle(), frame,
                        from_header);
    main_tap = now_main;
    const ApbResult r = bench.access(false, SIR_RF_CAR_ADDR(0u, kEqRangeOffset), 0);
    if (r.slverr) return "FAIL EQ_RANGE at carrier offset 0x05C refuses the read (PSLVERR)";
    if (r.data != range) {
      ranges += format(" %u->%u@%llu(frame %ld, %+ld)", range, r.data, (unsigned long long)bench.cycle(), frame,
                       from_header);
      range_reads.push_back({bench.cycle(), int(frame)});
    }
    range = r.data;
    if (bench.cycle() >= next_state) {
      state = state_of(bench, 0);
      trail.add(bench.cycle(), state);
      next_state = bench.cycle() + kPollClocks;
    }
    if (bench.cycle() < later_start) at_later = state;
    if (bench.cycle() < earlier_start) at_earlier = state;
  }
  std::printf("  %s, moves from clock %llu and %llu\n", describe(k).c_str(), (unsigned long long)later_start,
              (unsigned long long)earlier_start);
  std::printf("  EQ_MAIN changes (old->new@clock(frame, symbols on the air from its header symbol 0)):%s\n",
              changes.empty() ? " none" : changes.c_str());
  std::printf("  EQ_RANGE changes:%s\n", ranges.empty() ? " none" : ranges.c_str());
  std::printf("  states:%s\n", trail.describe().c_str());

  std::vector<std::string> failures;
  if (at_later != kTrack || at_earlier != kTrack)
    return "FAIL " + format("test setup: carrier in %s and %s at the moves, track expected", state_name(at_later),
                            state_name(at_earlier));

  // A shift past the range (Equalizer, section 4.6) can follow a move when
  // an earlier shift left the window offset at its limit. Its slip may cost
  // the frame on the air at the read and the one before it, which is still
  // leaving the block: such a frame may be lost, delivered with the range
  // flag, or delivered with its data right although its header was sliced
  // from the flagged outputs, and the next SOF may be found a symbol off.
  // Every other frame is delivered right and without a flag.
  std::vector<int> struck;
  const uint64_t move_clocks = symbol_clock(c, double(kMoveWindow));
  for (const RangeRead &e : range_reads) {
    struck.push_back(e.frame - 1);
    struck.push_back(e.frame);
    const bool in_move = (e.clock >= later_start && e.clock < later_start + move_clocks) ||
                         (e.clock >= earlier_start && e.clock < earlier_start + move_clocks);
    if (!in_move) failures.push_back(format("EQ_RANGE counts at clock %llu, outside the moves", (unsigned long long)e.clock));
  }
  auto struck_frame = [&struck](int n) { return std::find(struck.begin(), struck.end(), n) != struck.end(); };
  if (range > 2) failures.push_back(format("EQ_RANGE counts %u for two moves of one symbol", range));
  const uint32_t slips = read_counter(bench, 0, Counter::kSlip);
  if (slips > range) failures.push_back(format("SLIP counts %u, EQ_RANGE %u", slips, range));
  const uint32_t header_fails = read_counter(bench, 0, Counter::kHeaderFail);
  const int stream_errors = bench.errors();
  const std::string first_stream_error = bench.first_error();

  std::vector<FrameRecord> sent;
  size_t finished_count = 0;
  for (const FrameRecord &r : channel.carrier(0).frames()) {
    sent.push_back(r);
    if (double(r.first_symbol + sir::frame_symbols(r.spec.fields)) + margin < channel.carrier(0).symbol_time())
      finished_count = sent.size();
  }
  std::printf("  frames (index@clock(beats)):%s\n", stream_line(board, 0, channel.carrier(0)).c_str());
  std::printf("  EQ_RANGE %u, SLIP %u, HDR_FAIL %u\n", range, slips, header_fails);
  for (int n = kFirstChecked; n < int(finished_count); ++n) {
    const FrameRecord &r = sent[size_t(n)];
    const bool may = struck_frame(n);
    const OutFrame *f = delivered(board, 0, r);
    if (!f) {
      std::printf("  frame %d not delivered%s\n", n, may ? ", a slip may cost it" : "");
      if (sir::predict(r).delivered && !may)
        failures.push_back(format("frame %d not delivered, the model decodes its header", n));
      continue;
    }
    const FrameCheck check = check_alone(bench, 0, r, *f, kBoundEsN0, false);
    const bool data_right = check.result.bit_errors <= check.result.bound;
    const bool right = check.errors == 0 && data_right;
    const std::string seen =
        format("%ld of %ld LLR signs wrong (bound %ld)", check.result.bit_errors, check.result.bits, check.result.bound) +
        (check.first_wrong >= 0 ? format(" in data symbols %ld to %ld", check.first_wrong, check.last_wrong)
                                : std::string()) +
        format(", %d corrections, slip %d, eqrange %d", f->first.corrections, int(f->slip), int(f->eq_range));
    std::printf("  frame %d delivered from clock %llu: %s%s\n", n, (unsigned long long)f->first_cycle, seen.c_str(),
                right ? "" : ", WRONG");
    if (!right && !(may && (f->eq_range || data_right)))
      failures.push_back(format("frame %d delivered wrong%s, ", n, f->eq_range ? "" : " without the range flag") + seen);
    else if (f->eq_range && !may)
      failures.push_back(format("frame %d flagged EQRANGE with no range count near it", n));
    else if (f->slip && !may && !struck_frame(n - 1))
      failures.push_back(format("frame %d flagged slip with no range count near it", n));
  }
  if (stream_errors) failures.push_back(format("%d stream errors, first: ", stream_errors) + first_stream_error);
  print_carrier_status(bench, 0);
  return case_result(failures);
}

std::vector<NearCase> near_sweep(const std::vector<long> &placements, uint64_t first_seed) {
  std::vector<NearCase> cases;
  const double ppms[] = {100, -200, 300, -100, 200, -300};
  for (size_t n = 0; n < placements.size(); ++n) {
    NearCase k;
    k.placement = placements[n];
    k.ppm = ppms[n % 6];
    k.seed = first_seed + n;
    cases.push_back(k);
  }
  return cases;
}

void near_cases(const std::vector<NearCase> &cases) {
  std::vector<std::string> names;
  std::vector<std::function<std::string()>> jobs;
  for (const NearCase &k : cases) {
    names.push_back(describe(k));
    jobs.push_back([k] { return near_run(k); });
  }
  run_cases(names, jobs);
}

Register near_header("top_eq_shift_near_header", [] {
  near_cases(near_sweep({-48, -24, -12, -6, -3, -1, 0, 1, 2, 3, 6, 12, 24, 48}, 2401));
});

Register near_header_sweep(
    "top_eq_shift_near_header_sweep",
    [] {
      std::vector<long> placements;
      for (long p = -30; p <= 30; p += 2) placements.push_back(p);
      near_cases(near_sweep(placements, 2501));
    },
    true);

}  // namespace
}  // namespace tb
