// ============================================================================
// tests_acq_rules.cpp : threshold, false-detection and header status tests
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "header_status.h"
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
using sir::FrameSpec;

constexpr double kRate = 50e6;
constexpr double kFrequency = 31.25e6;
constexpr int kHeaderEnd = sir::kSofLen + sir::kHdrLen;
constexpr int kPlainFrame = kHeaderEnd + sir::kBlockLen;
constexpr uint64_t kDrainClocks = 20000;
// At THRESH 1/16 the creep of the noise estimate while the metric stays
// above the threshold keeps detections on noise rare, so the near-zero
// threshold is 0, where every local peak of the metric is a detection.
constexpr double kNearZero = 0;
constexpr int kDecoyStream = 99;

// ----------------------------------------------------------------------------
// Streams and frame positions
// ----------------------------------------------------------------------------
// QPSK at 50 Msym/s
CarrierParams stream_for(int frames, double offset, double phase, uint64_t seed, int length = 0) {
  return qpsk_stream(frames, kRate, kFrequency, offset, phase, seed, length);
}

int first_delivered(const Scoreboard &board, int carrier, const std::vector<FrameRecord> &sent) {
  for (const OutFrame &f : board.frames(carrier))
    if (f.closed) return frame_of(sent, f.first.header);
  return -1;
}

void print_frames(const Scoreboard &board, int carrier, const std::vector<FrameRecord> &sent) {
  std::string line;
  for (const OutFrame &f : board.frames(carrier))
    line += format(" %d@%llu(%zu beats%s)", frame_of(sent, f.first.header), (unsigned long long)f.first_cycle,
                   f.beats.size(), f.closed ? "" : ", open");
  std::printf("  carrier %d frames on the stream:%s\n", carrier, line.empty() ? " none" : line.c_str());
}

// Every sent frame is compared, the finished ones must be delivered after the first delivered one
CarrierResult check_stream(Scoreboard &board, int carrier, sir::CarrierSource &source, double rate, double esn0_db,
                           int allowed_before) {
  const size_t required = finished(source, latency_symbols(rate)).size();
  CheckOptions o;
  o.esn0_db = esn0_db;
  o.min_frames = std::max(1, int(required) - allowed_before);
  o.required = required;
  return board.check_carrier(carrier, source.frames(), o);
}

// every beat to the scoreboard and to the list of its carrier
void keep_beats(Bench &bench, Scoreboard &board, std::vector<Beat> *beats) {
  bench.sink().on_beat = [&board, beats](const Beat &beat) {
    beats[beat.dest & 15].push_back(beat);
    board.on_beat(beat);
  };
}

// Empty when the alone beats are a prefix of the shared beats
std::string compare_prefix(const std::vector<Beat> &alone, const std::vector<Beat> &shared) {
  const size_t n = std::min(alone.size(), shared.size());
  for (size_t i = 0; i < n; ++i)
    if (alone[i].data != shared[i].data || alone[i].user != shared[i].user || alone[i].last != shared[i].last)
      return format("beat %zu differs: data %016llx/%016llx tuser %08x/%08x tlast %d/%d at clocks %llu/%llu (alone/shared)",
                    i, (unsigned long long)alone[i].data, (unsigned long long)shared[i].data, alone[i].user,
                    shared[i].user, int(alone[i].last), int(shared[i].last), (unsigned long long)alone[i].cycle,
                    (unsigned long long)shared[i].cycle);
  if (shared.size() < alone.size())
    return format("shared run delivered %zu beats, alone run %zu, first missing beat at clock %llu of the alone run",
                  shared.size(), alone.size(), (unsigned long long)alone[n].cycle);
  return "";
}

// ----------------------------------------------------------------------------
// Registered tests at another threshold
// ----------------------------------------------------------------------------
void run_registered_at(const std::string &test, double times) {
  const TestCase *found = nullptr;
  for (const TestCase &t : registry())
    if (t.name == test) found = &t;
  if (!found) throw TestFailure("no registered test " + test);
  ThresholdScope scope(times);
  std::printf("  %s with THRESH %.4f (field value %d)\n", test.c_str(), times, sof_threshold());
  found->body();
}

Register confirming_fail_8("top_cover_confirming_header_fail_thresh8",
                           [] { run_registered_at("top_cover_confirming_header_fail", 8); });
Register reacquire_timeout_8("top_cover_reacquire_timeout_in_header_thresh8",
                             [] { run_registered_at("top_cover_reacquire_timeout_in_header", 8); });
Register full_plan_8("top_multi_full_plan_thresh8", [] { run_registered_at("top_multi_full_plan", 8); }, true);

// ----------------------------------------------------------------------------
// R21: sixteen carriers at a low threshold
// ----------------------------------------------------------------------------
// Carrier 0 sends frames of one block in pi/2-BPSK and carrier 15 in 8PSK,
// both at 30 Msym/s (R = 3), and the fourteen others noise alone at 3.9
// Msym/s (R = 27), so both job lanes hold both kinds: 114.6 Msym/s and
// 251.9 MS/s, steering off. THRESH 6 gives a false detection
// every few hundred symbols on noise. Each carrier with frames runs alone on
// the same feed, and the noise carriers run together without them, and the
// beats of every carrier in those runs must be a prefix of its shared beats.
constexpr double kFewHundredThreshold = 6;
constexpr double kStreamRate = 30e6;
constexpr double kNoiseRate = 3.9e6;
constexpr double kSixteenEsN0 = 16;
constexpr int kSixteenFrames = 4;
constexpr int kNoiseGroup = -2;

bool streams(int k) { return k == 0 || k == kCarriers - 1; }

ChannelParams sixteen_channel() {
  ChannelParams params;
  for (int k = 0; k < kCarriers; ++k) {
    CarrierParams c;
    c.symbol_rate = streams(k) ? kStreamRate : kNoiseRate;
    c.frequency = -187.5e6 + 25e6 * k;
    c.rolloff = k % 4;
    c.freq_offset = 0.001 * c.symbol_rate;
    c.phase = 0.3 + 0.41 * k;
    c.seed = 2100 + uint64_t(k);
    for (int n = 0; n < kSixteenFrames + 2; ++n) {
      FrameSpec f;
      f.fields.modulation = k == 0 ? sir::kBpsk : sir::k8psk;
      f.fields.code = n & 7;
      f.fields.stream = n & 127;
      c.frames.push_back(f);
    }
    c.frames.front().gap_before = kLeadIn + 37 * k;
    c.default_frame = c.frames.back();
    c.default_frame.fields.stream = 127;
    if (!streams(k)) c.level_db = -300;
    params.carriers.push_back(c);
  }
  params.reference = 0;
  params.esn0_db = kSixteenEsN0;
  params.seed = 2131;
  return params;
}

// the symbol and sample rates as the plan check sees them
void expect_in_plan(const std::vector<CarrierSettings> &all) {
  double symbols = 0, samples = 0;
  for (const CarrierSettings &s : all)
    if (s.enable) {
      symbols += sir::kSampleRate / (2.0 * s.ratio * (2 + s.sps_frac / 256.0));
      samples += sir::kSampleRate / (2.0 * s.ratio);
    }
  std::printf("  plan: %.3f Msym/s, %.3f MS/s filtered\n", symbols / 1e6, samples / 1e6);
  if (symbols > 127.9e6 || samples > 399e6) throw TestFailure("test setup: plan outside the limits");
}

// alone is a carrier, kNoiseGroup for the noise carriers together, or -1 for all
bool enabled_in(int alone, int k) { return alone == -1 || alone == k || (alone == kNoiseGroup && !streams(k)); }

std::string sixteen_run(const ChannelParams &params, const std::vector<CarrierSettings> &all, int alone,
                        uint64_t clocks) {
  std::vector<CarrierSettings> settings = all;
  for (int j = 0; j < kCarriers; ++j) settings[j].enable = enabled_in(alone, j);
  sir::Channel channel(params);
  const std::string name = alone == -1          ? std::string("top_r21_low_thresh_sixteen shared")
                           : alone == kNoiseGroup ? std::string("top_r21_low_thresh_sixteen noise carriers")
                                                  : format("top_r21_low_thresh_sixteen alone %d", alone);
  Bench bench(name, kRandSeed, clocks + 30000);
  Scoreboard board(bench);
  std::vector<Beat> beats[kCarriers];
  keep_beats(bench, board, beats);
  bench.set_channel(&channel);
  bring_up(bench, settings, false);
  bench.run(clocks - bench.cycle());

  std::vector<std::string> problems;
  std::vector<int> carriers;
  for (int k = 0; k < kCarriers; ++k) {
    if (!enabled_in(alone, k)) {
      if (!beats[k].empty()) problems.push_back(format("beats on disabled carrier %d", k));
      continue;
    }
    carriers.push_back(k);
    print_carrier_status(bench, k);
    if (read_counter(bench, k, Counter::kOverflow)) problems.push_back(format("carrier %d: OVF counted", k));
    if (!streams(k)) continue;
    const std::vector<FrameRecord> sent = channel.carrier(k).frames();
    const CarrierResult r = check_stream(board, k, channel.carrier(k), kStreamRate, kSixteenEsN0, kSixteenFrames);
    const int first = first_delivered(board, k, sent);
    std::printf("  carrier %d: %d frames checked, %ld bit errors in %ld bits (bound %ld), first delivered frame %d\n",
                k, r.frames_checked, r.bit_errors, r.bits, r.bound, first);
    if (r.frames_checked == 0) problems.push_back(format("carrier %d delivered no frame, never acquired", k));
    else if (first < 0 || first > 3) problems.push_back(format("carrier %d delivered frame %d first, frame 3 at the latest", k, first));
  }
  return pack_beats(bench, problems, beats, carriers);
}

Register r21("top_r21_low_thresh_sixteen", [] {
  ThresholdScope scope(kFewHundredThreshold);
  const ChannelParams params = sixteen_channel();
  const std::vector<CarrierSettings> all = settings_for(params);
  expect_in_plan(all);
  const long last_sof = frame_start(params.carriers[kCarriers - 1], kSixteenFrames);
  const uint64_t alone_clocks = symbol_clock(kStreamRate, double(last_sof + 200)) + 15000;
  const uint64_t shared_clocks = alone_clocks + kDrainClocks;
  std::printf("  THRESH %.1f, shared run %llu clocks, other runs %llu clocks\n", kFewHundredThreshold,
              (unsigned long long)shared_clocks, (unsigned long long)alone_clocks);

  std::vector<int> runs = {-1, kNoiseGroup};
  for (int k = 0; k < kCarriers; ++k)
    if (streams(k)) runs.push_back(k);
  std::vector<std::function<std::string()>> jobs;
  for (int run : runs)
    jobs.push_back([&, run] { return sixteen_run(params, all, run, run == -1 ? shared_clocks : alone_clocks); });
  std::fflush(stdout);
  const std::vector<ChildResult> children = run_children(jobs);

  std::vector<std::string> failures;
  std::vector<Beat> beats[4][kCarriers];
  for (size_t n = 0; n < children.size(); ++n) {
    std::printf("  -- run %zu\n%s", n, children[n].log.c_str());
    const std::string failure = unpack_beats(children[n], beats[n]);
    if (!failure.empty()) failures.push_back(format("run %zu: ", n) + failure);
  }
  for (size_t n = 1; n < runs.size(); ++n)
    for (int k = 0; k < kCarriers; ++k) {
      if (!enabled_in(runs[n], k)) continue;
      const std::string diff = compare_prefix(beats[n][k], beats[0][k]);
      std::printf("  carrier %d (%s): %zu beats in run %zu, %zu shared%s\n", k, streams(k) ? "frames" : "noise",
                  beats[n][k].size(), n, beats[0][k].size(), diff.empty() ? ", a prefix of the shared run" : "");
      if (!diff.empty()) failures.push_back(format("carrier %d, run %zu against shared: ", k, n) + diff);
    }
  fail_on(failures);
});

// ----------------------------------------------------------------------------
// R22 and R29: a decoy SOF ahead of the true SOF
// ----------------------------------------------------------------------------
// A lone SOF (the decoy) starts at symbol 256 and is cut when the true
// stream's first SOF starts, a spacing of 26 to 30 symbols later, so the two
// SOFs overlap and the true detection falls inside the decoy's window, fewer
// than 32 symbols after the decoy's detection. The decoy's correlation holds
// its first spacing - 1 products only, so its metric over the window energy
// stays below that of the true SOF. At -2 dB against the stream the
// noise-free ratio is about 16, 20 and 25 at spacings 26, 28 and 30 against
// 31 for the true SOF, all above THRESH 12. The R29 run puts the decoy 6 dB
// above the stream, so its raw metric is far larger across the level step
// while its ratio (about 25) stays below. The true frame 0 must be found and
// confirmed by frame 1: frame lock after the SOF of frame 1, frame 2
// delivered first, every finished frame after it delivered, and no frame
// with the decoy header.
constexpr int kDecoyFrames = 5;
constexpr double kDecoyEsN0 = 20;

struct Decoy {
  int spacing = 28;
  double decoy_db = -2;
  double stream_db = 0;
};

std::string run_decoy(const std::string &name, const Decoy &d, uint64_t seed) {
  ChannelParams params;
  params.carriers.push_back(stream_for(1, 0.01, 1.3, seed));
  params.carriers.push_back(stream_for(kDecoyFrames, 0.001, 0.4, seed + 1));
  CarrierParams &decoy = params.carriers[0];
  CarrierParams &stream = params.carriers[1];
  decoy.frames[0].fields.stream = kDecoyStream;
  decoy.frames[0].fields.code = 5;
  decoy.number_streams = false;
  decoy.level_db = d.decoy_db;
  stream.level_db = d.stream_db;
  const long decoy_sof = kLeadIn;
  const long true_sof = decoy_sof + d.spacing;
  stream.frames[0].gap_before = int(true_sof);
  const double handover = symbol_seconds(stream, double(true_sof) - 0.5);
  decoy.absent.push_back({handover, 1.0});
  stream.absent.push_back({0, handover});
  params.reference = 1;
  params.esn0_db = kDecoyEsN0;
  params.seed = seed + 2;
  sir::Channel channel(params);

  const uint64_t clocks = symbol_clock(stream, double(frame_start(stream, kDecoyFrames))) + 20000;
  Bench bench(name, kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(stream));
  std::printf("  -- %s: decoy SOF %ld to %ld at %+.0f dB, true SOF %ld to %ld at %+.0f dB, detections %d symbols apart\n",
              name.c_str(), decoy_sof, true_sof - 1, d.decoy_db, true_sof, true_sof + sir::kSofLen - 1, d.stream_db,
              d.spacing);

  StateTrace trace{bench};
  run_polled(bench, clocks - bench.cycle(), std::ref(trace));
  const uint64_t locked = trace.locked;

  expect_frame_at(channel.carrier(0), 0, decoy_sof);
  expect_frame_at(channel.carrier(1), 0, true_sof);
  const uint32_t decoy_header = channel.carrier(0).frames().front().header;
  for (const OutFrame &f : board.frames(0))
    if (f.first.header == decoy_header)
      bench.error(format("a frame with the decoy header 0x%05x left at clock %llu", decoy_header,
                         (unsigned long long)f.first_cycle));
  const std::vector<FrameRecord> sent = channel.carrier(1).frames();
  const CarrierResult r = check_stream(board, 0, channel.carrier(1), kRate, kDecoyEsN0, 2);
  const int lock_frame = frame_before(channel.carrier(1), kRate, locked);
  const int first = first_delivered(board, 0, sent);
  std::printf("  frame lock read at clock %llu after the SOF of frame %d, first frame delivered %d\n",
              (unsigned long long)locked, lock_frame, first);
  if (!locked) bench.error("never read in frame lock or track");
  else if (lock_frame != 1) bench.error(format("frame lock entered after the SOF of frame %d, not frame 1", lock_frame));
  if (first != 2) bench.error(format("first frame delivered is %d, frame 2 expected", first));
  print_frames(board, 0, sent);
  report(bench, name, r);
  return bench.errors() ? format("spacing %d: %d errors, first: ", d.spacing, bench.errors()) + bench.first_error() : "";
}

Register r22("top_r22_decoy_before_sof", [] {
  std::vector<std::string> failures;
  for (int spacing : {26, 28, 30}) {
    Decoy d;
    d.spacing = spacing;
    const std::string failure = run_decoy(format("top_r22_decoy_before_sof spacing %d", spacing), d, 2200 + uint64_t(spacing));
    if (!failure.empty()) failures.push_back(failure);
  }
  fail_on(failures);
});

Register r29("top_r29_decoy_level_step", [] {
  Decoy d;
  d.spacing = 26;
  d.decoy_db = 0;
  d.stream_db = -6;
  const std::string failure = run_decoy("top_r29_decoy_level_step", d, 2901);
  if (!failure.empty()) throw TestFailure(failure);
});

// ----------------------------------------------------------------------------
// R27: a carrier on noise at a threshold near zero shares a job lane
// ----------------------------------------------------------------------------
// Carriers 0 and 2 at 50 Msym/s on lane 0 (even carriers), carrier 1
// disabled. Carrier 0 searches noise at THRESH 0, so it detects about
// every 32 symbols and starts an estimator job each time. Carrier 2 streams
// QPSK at the threshold of section 1.3 of the test plan and must give the
// same beats as in its run with carrier 0 disabled.
constexpr int kShareFrames = 8;
constexpr double kShareEsN0 = 13;

std::string share_run(bool with_noise, uint64_t clocks) {
  ChannelParams params;
  params.carriers.push_back(stream_for(1, 0, 0, 2701));
  params.carriers.push_back(stream_for(kShareFrames, 0.001, 0.7, 2702));
  params.carriers[0].frequency = -100e6;
  params.carriers[0].level_db = -300;
  params.carriers[1].frequency = 100e6;
  params.reference = 1;
  params.esn0_db = kShareEsN0;
  params.seed = 2703;
  sir::Channel channel(params);

  std::vector<CarrierSettings> settings(3);
  {
    ThresholdScope scope(kNearZero);
    settings[0] = settings_for(params.carriers[0], 2);
  }
  settings[2] = settings_for(params.carriers[1], 2);
  settings[1] = settings[2];
  settings[1].enable = false;
  settings[0].enable = with_noise;

  Bench bench(with_noise ? "top_r27_noise_carrier_share shared" : "top_r27_noise_carrier_share alone", kRandSeed,
              clocks + 30000);
  Scoreboard board(bench);
  std::vector<Beat> beats[kCarriers];
  keep_beats(bench, board, beats);
  bench.set_channel(&channel);
  bring_up(bench, settings, false);

  // At THRESH 0 each detection replaces the header of the one before, so
  // carrier 0 stays in acquire and HDR_FAIL hardly counts. Both runs read
  // its state alike, so the APB traffic is the same.
  int polls = 0, found = 0;
  while (bench.cycle() < clocks) {
    bench.run(std::min<uint64_t>(2000, clocks - bench.cycle()));
    ++polls;
    found += state_of(bench, 0) != kSearch;
  }

  std::vector<std::string> problems;
  for (int k : {0, 2}) print_carrier_status(bench, k);
  const uint32_t noise_fails = read_counter(bench, 0, Counter::kHeaderFail);
  std::printf("  carrier 0 THRESH field %d, carrier 2 THRESH field %d, carrier 0 HDR_FAIL %u, out of search in %d of "
              "%d reads\n",
              settings[0].sof_threshold, settings[2].sof_threshold, noise_fails, found, polls);
  if (with_noise && found < polls / 2)
    problems.push_back(format("carrier 0 was out of search in only %d of %d reads, the near-zero threshold case was not "
                              "reached", found, polls));
  if (!beats[1].empty()) problems.push_back("beats on disabled carrier 1");
  if (!with_noise && !beats[0].empty()) problems.push_back("beats on disabled carrier 0");
  const std::vector<FrameRecord> sent = channel.carrier(1).frames();
  const CarrierResult r = check_stream(board, 2, channel.carrier(1), kRate, kShareEsN0, 3);
  std::printf("  carrier 2: %d frames checked, %ld bit errors in %ld bits (bound %ld), first delivered frame %d\n",
              r.frames_checked, r.bit_errors, r.bits, r.bound, first_delivered(board, 2, sent));
  print_frames(board, 2, sent);
  if (r.frames_checked == 0) problems.push_back("carrier 2 delivered no frame");
  return pack_beats(bench, problems, beats, {2});
}

Register r27("top_r27_noise_carrier_share", [] {
  const CarrierParams probe = stream_for(kShareFrames, 0.001, 0.7, 2702);
  const uint64_t alone_clocks = symbol_clock(kRate, double(frame_start(probe, kShareFrames))) + 20000;
  std::vector<std::function<std::string()>> jobs = {[&] { return share_run(true, alone_clocks + kDrainClocks); },
                                                    [&] { return share_run(false, alone_clocks); }};
  std::fflush(stdout);
  const std::vector<ChildResult> children = run_children(jobs);
  std::vector<std::string> failures;
  std::vector<Beat> shared[kCarriers], alone[kCarriers];
  std::printf("  -- shared run\n%s  -- alone run\n%s", children[0].log.c_str(), children[1].log.c_str());
  const std::string shared_failure = unpack_beats(children[0], shared);
  const std::string alone_failure = unpack_beats(children[1], alone);
  if (!shared_failure.empty()) failures.push_back("shared run: " + shared_failure);
  if (!alone_failure.empty()) failures.push_back("alone run: " + alone_failure);
  const std::string diff = compare_prefix(alone[2], shared[2]);
  std::printf("  carrier 2: %zu beats alone, %zu shared%s\n", alone[2].size(), shared[2].size(),
              diff.empty() ? ", alone run is a prefix of the shared run" : "");
  if (!diff.empty()) failures.push_back("carrier 2 alone against shared: " + diff);
  if (alone[2].empty()) failures.push_back("carrier 2 delivered nothing alone, nothing was compared");
  fail_on(failures);
});

// ----------------------------------------------------------------------------
// R28: long frames at a threshold near zero
// ----------------------------------------------------------------------------
// QPSK frames of 32 blocks (length field 31, 32,836 symbols) at 13 dB and
// THRESH 0, so false detections come every few tens of symbols and some
// of their headers decode while the true header of frame 0 is pending. The
// stream must be confirmed within two frames of its first SOF: frame lock
// after the SOF of frame 1 or 2, and the frame after the confirming one
// starts first on the stream with its header. The run ends at that frame's
// first beat, so no long frame is waited for to its end.
constexpr int kLongFrames = 4;
constexpr int kLongLength = 31;
constexpr double kLongEsN0 = 13;

Register r28("top_r28_long_frames_low_thresh", [] {
  ChannelParams params;
  params.carriers.push_back(stream_for(kLongFrames, 0.001, 0.6, 2801, kLongLength));
  params.esn0_db = kLongEsN0;
  params.seed = 2802;
  sir::Channel channel(params);
  CarrierParams &c = params.carriers[0];
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, 3) + 600)) + 15000;
  Bench bench("top_r28_long_frames_low_thresh", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  CarrierSettings s;
  {
    ThresholdScope scope(kNearZero);
    s = settings_for(c);
  }
  bring_up(bench, s);
  std::printf("  THRESH field %d, frames of %d symbols\n", s.sof_threshold, sir::frame_symbols(c.frames[0].fields));

  StateTrace trace{bench};
  int first = -1;
  while (bench.cycle() < clocks && first < 0) {
    bench.run(std::min(kPollClocks, clocks - bench.cycle()));
    trace(state_of(bench, 0));
    if (!board.frames(0).empty()) first = frame_of(channel.carrier(0).frames(), board.frames(0).front().first.header);
  }
  bench.run(2000);
  const uint64_t locked = trace.locked;

  const std::vector<FrameRecord> sent = channel.carrier(0).frames();
  const int lock_frame = frame_before(channel.carrier(0), kRate, locked);
  std::printf("  frame lock read at clock %llu after the SOF of frame %d, first frame started %d, HDR_FAIL %u, "
              "HDR_CORR %u\n",
              (unsigned long long)locked, lock_frame, first, read_counter(bench, 0, Counter::kHeaderFail),
              read_counter(bench, 0, Counter::kHeaderCorr));
  if (!locked) bench.error("never read in frame lock or track");
  else if (lock_frame < 1 || lock_frame > 2)
    bench.error(format("frame lock entered after the SOF of frame %d, frame 1 or 2 expected", lock_frame));
  if (locked && first != lock_frame + 1)
    bench.error(format("first frame on the stream is %d, frame %d expected after confirmation by frame %d", first,
                       lock_frame + 1, lock_frame));
  print_frames(board, 0, sent);
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Header status
// ----------------------------------------------------------------------------
// QPSK at 50 Msym/s and 13 dB, steering on. Frame 4 is sent with a header
// that the model refuses. HDR_STATUS of carrier 0 is polled with a fresh
// snapshot every 64 clocks and checked against the frames sent: the pending
// header of the first detection, the confirming header, the failed header of
// frame 4 and the cleared status after a restart. The snapshot must hold its
// value while a later header decodes, and across the restart until the next
// read of FREQ_OFFSET.
constexpr int kStatusFrames = 9;
constexpr int kRefusedFrame = 4;
constexpr uint64_t kStatusPoll = 64;

uint64_t refused_pattern(uint32_t header) {
  const uint64_t word = sir::bch_encode(header);
  for (int a = 0; a < 36; ++a)
    for (int b = a + 1; b < 36; ++b) {
      const uint64_t flip = (1ULL << a) | (1ULL << b) | (1ULL << ((a + 11) % 36)) | (1ULL << ((b + 23) % 36));
      if (__builtin_popcountll(flip) == 4 && !sir::bch_decode(word ^ flip).ok) return flip;
    }
  throw TestFailure("test setup: no refused four-error pattern");
}

struct StatusSeen {
  uint64_t clock = 0;
  uint32_t state = 0;
  HeaderStatus status;
};

Register header_status("top_header_status", [] {
  ChannelParams params;
  params.carriers.push_back(stream_for(kStatusFrames, 0.001, 0.5, 3001));
  CarrierParams &c = params.carriers[0];
  c.frames[kRefusedFrame].header_flip = refused_pattern(sir::pack_header(c.frames[kRefusedFrame].fields));
  params.esn0_db = 13;
  params.seed = 3002;
  sir::Channel channel(params);
  sir::CarrierSource &source = channel.carrier(0);
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, kStatusFrames))) + 40000;
  Bench bench("top_header_status", kRandSeed, clocks + 60000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  const CarrierSettings s = settings_for(c);

  bench.reset(8);
  bench.run(16);
  if (!header_status_mapped(bench))
    throw TestFailure("the loop status block has no HDR_STATUS layout: a read of 0x200 (carrier 8's FREQ_OFFSET at "
                      "0x20 bytes per carrier) ended with PSLVERR");
  const HeaderStatus reset_value = read_header_status(bench, 0);
  if (reset_value.raw) bench.error("HDR_STATUS after reset reads " + describe(reset_value) + ", 0 expected");
  for (int k : {0, 15})
    for (uint32_t offset : {0x14u, 0x18u, 0x1Cu})
      if (!bench.access(false, status_addr(k, offset), 0).slverr)
        bench.error(format("read of carrier %d block offset 0x%02x (0x%03x) gave no PSLVERR", k, offset, status_addr(k, offset)));
  for (uint32_t addr : {0x300u, 0x4F0u, 0x7FCu})
    if (!bench.access(false, addr, 0).slverr) bench.error(format("read of 0x%03x gave no PSLVERR", addr));
  set_steering(bench, true);
  if (!configure_carrier(bench, 0, s)) bench.error("carrier plan refused");

  // polled snapshots, each new value logged
  std::vector<StatusSeen> seen;
  auto poll_until = [&](uint64_t until) {
    while (bench.cycle() < until) {
      bench.run(std::min(kStatusPoll, until - bench.cycle()));
      StatusSeen now;
      now.status = read_header_status(bench, 0);
      now.state = state_of(bench, 0);
      now.clock = bench.cycle();
      if (seen.empty() || seen.back().status.raw != now.status.raw || seen.back().state != now.state) {
        std::printf("  clock %llu: %s, HDR_STATUS %s\n", (unsigned long long)now.clock, state_name(now.state),
                    describe(now.status).c_str());
        seen.push_back(now);
      }
    }
  };
  const long refused_sof = frame_start(c, kRefusedFrame);
  poll_until(symbol_clock(c, double(frame_start(c, 3))));

  // snapshot held while the next header decodes
  const HeaderStatus held = read_header_status(bench, 0);
  bench.run(symbol_clock(c, double(kPlainFrame)));
  const HeaderStatus again = read_snapshot_header(bench, 0);
  std::printf("  snapshot %s, one frame later without a FREQ_OFFSET read %s\n", describe(held).c_str(),
              describe(again).c_str());
  if (again.raw != held.raw) bench.error("HDR_STATUS changed without a read of FREQ_OFFSET: " + describe(again));
  poll_until(symbol_clock(c, double(frame_start(c, kStatusFrames - 2))));

  // every decoded result against the sent frames and the model
  const std::vector<FrameRecord> sent = source.frames();
  int pending_frame = -1, confirmed_frame = -1;
  bool failed_seen = false;
  uint64_t lock_clock = 0;
  for (const StatusSeen &o : seen) {
    const HeaderStatus &h = o.status;
    if (!lock_clock && (o.state == kFrameLock || o.state == kTrack)) lock_clock = o.clock;
    if (h.raw >> 24) bench.error(format("clock %llu: HDR_STATUS bits 31:24 set, ", (unsigned long long)o.clock) + describe(h));
    if (h.pending && h.confirmed) bench.error(format("clock %llu: PENDING and CONFIRMED together", (unsigned long long)o.clock));
    if (h.result != kResultDecoded && (h.header || h.corrections) && h.result != kResultReserved)
      bench.error(format("clock %llu: HDR or NCORR set without a decoded result, ", (unsigned long long)o.clock) + describe(h));
    if (h.result == kResultFailed && (h.pending || h.confirmed))
      bench.error(format("clock %llu: a failed result marked pending or confirmed, ", (unsigned long long)o.clock) + describe(h));
    if (h.result == kResultFailed) failed_seen |= o.clock > symbol_clock(c, double(refused_sof));
    if (h.result != kResultDecoded) continue;
    const int frame = frame_of(sent, h.header);
    if (frame < 0) {
      bench.error(format("clock %llu: HDR_STATUS shows a header sent by no frame, ", (unsigned long long)o.clock) + describe(h));
      continue;
    }
    const sir::ExpectedFrame e = sir::predict(sent[size_t(frame)]);
    if (h.corrections != e.corrections)
      bench.error(format("clock %llu: frame %d NCORR %d, model %d", (unsigned long long)o.clock, frame, h.corrections,
                         e.corrections));
    if (h.pending && confirmed_frame < 0) pending_frame = frame;
    if (h.confirmed && confirmed_frame < 0) confirmed_frame = frame;
  }
  std::printf("  pending frame %d, first confirmed frame %d, frame lock read at clock %llu, failed result %s\n",
              pending_frame, confirmed_frame, (unsigned long long)lock_clock, failed_seen ? "seen" : "not seen");
  if (pending_frame < 0) bench.error("no pending header was shown");
  if (confirmed_frame < 0) bench.error("no confirmed header was shown");
  else if (pending_frame >= 0 && confirmed_frame != pending_frame + 1)
    bench.error(format("first confirmed header is frame %d, the confirming frame %d expected", confirmed_frame,
                       pending_frame + 1));
  if (!failed_seen) bench.error(format("the refused header of frame %d was never shown as failed", kRefusedFrame));

  // restart: the snapshot keeps its value, a new one shows the cleared status
  const HeaderStatus before = read_header_status(bench, 0);
  if (!configure_carrier(bench, 0, s)) bench.error("restart refused");
  const HeaderStatus kept = read_snapshot_header(bench, 0);
  const HeaderStatus cleared = read_header_status(bench, 0);
  std::printf("  before the restart %s, after it %s, new snapshot %s\n", describe(before).c_str(),
              describe(kept).c_str(), describe(cleared).c_str());
  if (kept.raw != before.raw) bench.error("the restart changed the snapshot: " + describe(kept));
  if (cleared.raw) bench.error("HDR_STATUS after the restart reads " + describe(cleared) + ", 0 expected");
  bench.run(200);
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

}  // namespace
}  // namespace tb
