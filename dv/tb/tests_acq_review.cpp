// ============================================================================
// tests_acq_review.cpp : preconditions and pending steering of review tests
// ============================================================================
#include <algorithm>
#include <cstdint>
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
#include "sir_channel.h"
#include "sir_demod_regs.h"
#include "tests.h"

namespace tb {
namespace {

using sir::CarrierParams;
using sir::ChannelParams;

constexpr double kRate = 50e6;
constexpr double kFrequency = 31.25e6;
constexpr uint64_t kFinePoll = 64;

// QPSK at roll-off 0.35, frames of one block unless a length is given.
// Frames past the list repeat the last one with stream ID 127.
CarrierParams qpsk_frames(int frames, double offset, double phase, uint64_t seed, int length = 0) {
  CarrierParams c = qpsk_stream(frames, kRate, kFrequency, offset, phase, seed, length);
  c.number_streams = false;
  c.default_frame.fields.stream = 127;
  return c;
}

int32_t steering_raw(Bench &bench, int carrier) {
  return int32_t(bench.read(SIR_RF_LOOP_ADDR(uint32_t(carrier), SIR_RF_FREQ_OFFSET)));
}

// ----------------------------------------------------------------------------
// R17 and R18: steering while a header is pending
// ----------------------------------------------------------------------------
// The placement of top_review_r17_false_header_near and
// top_review_r18_false_header_far, with their seeds. No retune is made for a
// pending header, so FREQ_OFFSET must read exactly 0 from the restart until
// the SOF of the stream's frame 1, which confirms the stream's frame 0. The
// carrier must be read in acquire between the lone header and the stream's
// first SOF, or the case was not reached.
constexpr int kLoneLength = 31;
constexpr int kLoneStream = 99;

void run_pending_steering(const std::string &name, double lone_offset, double stream_offset, uint64_t seed) {
  ChannelParams params;
  params.carriers.push_back(qpsk_frames(1, lone_offset, 0.4 + 0.23 * double(seed % 11), seed));
  params.carriers.push_back(qpsk_frames(8, stream_offset, 0.4 + 0.23 * double((seed + 1) % 11), seed + 1));
  CarrierParams &lone = params.carriers[0];
  CarrierParams &stream = params.carriers[1];
  lone.frames[0].fields.length = kLoneLength;
  lone.frames[0].fields.stream = kLoneStream;
  lone.frames[0].fields.code = 5;
  const double lone_end = kLeadIn + sir::kSofLen + sir::kHdrLen;
  const double stream_start = lone_end + (sir::kSofLen + sir::kHdrLen + sir::kBlockLen) / 4;
  const double handover = (lone_end + stream_start) / 2;
  lone.absent.push_back({symbol_seconds(lone, handover), 1.0});
  stream.frames[0].gap_before = int(stream_start);
  stream.number_streams = true;
  stream.absent.push_back({0, symbol_seconds(stream, handover)});
  params.esn0_db = 13;
  params.seed = seed + 2;
  sir::Channel channel(params);

  const uint64_t confirming_sof = symbol_clock(stream, double(frame_start(stream, 1)));
  const uint64_t lone_decoded = symbol_clock(stream, handover);
  const uint64_t stream_sof = symbol_clock(stream, stream_start);
  Bench bench(name, kRandSeed, confirming_sof + 40000);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(stream));

  bool pending_read = false;
  int polls = 0;
  StateTrace trace{bench};
  while (bench.cycle() < confirming_sof) {
    bench.run(std::min(kPollClocks, confirming_sof - bench.cycle()));
    const uint32_t state = state_of(bench, 0);
    const int32_t steering = steering_raw(bench, 0);
    ++polls;
    trace(state);
    if (bench.cycle() >= lone_decoded && bench.cycle() < stream_sof && state == kAcquire) pending_read = true;
    if (steering != 0)
      bench.error(format("FREQ_OFFSET reads 0x%08lx at clock %ld in %s, before the confirming SOF at clock %ld",
                         long(uint32_t(steering)), long(bench.cycle()), state_name(state), long(confirming_sof)));
  }
  std::printf("  lone header %+.3f, stream %+.3f from symbol %.0f, %d reads of FREQ_OFFSET to clock %llu, "
              "acquire read after the lone header: %s, HDR_FAIL %u\n",
              lone_offset, stream_offset, stream_start, polls, (unsigned long long)confirming_sof,
              pending_read ? "yes" : "no", read_counter(bench, 0, Counter::kHeaderFail));
  if (!pending_read) bench.error("never read in acquire between the lone header and the stream's first SOF");
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
}

Register r17_steering("top_review_r17_pending_steering",
                      [] { run_pending_steering("top_review_r17_pending_steering", 0.05, 0.02, 1701); });
Register r18_steering("top_review_r18_pending_steering",
                      [] { run_pending_steering("top_review_r18_pending_steering", -0.07, 0.08, 1801); });

// ----------------------------------------------------------------------------
// R22 and R29: the decoy is detected
// ----------------------------------------------------------------------------
// The decoys of top_r22_decoy_before_sof and top_r29_decoy_level_step, with
// their seeds, levels and cuts. The stream's first SOF moves 200 symbols
// later, so that its random filler follows the cut at the stream's level and
// gives the decoy's window the same energy without a true SOF. The decoy
// must be detected (acquire read or a header result) after its own SOF and
// before the stream's, otherwise the replacement tests pass without a decoy.
constexpr int kDecoyStream = 99;
constexpr int kDecoyFrames = 5;
constexpr int kQuietGap = 200;

struct DecoyCase {
  const char *test;
  int spacing;
  double decoy_db;
  double stream_db;
  uint64_t seed;
};

std::string run_decoy_alone(const DecoyCase &d) {
  ChannelParams params;
  params.carriers.push_back(qpsk_frames(1, 0.01, 1.3, d.seed));
  params.carriers.push_back(qpsk_frames(kDecoyFrames, 0.001, 0.4, d.seed + 1));
  CarrierParams &decoy = params.carriers[0];
  CarrierParams &stream = params.carriers[1];
  decoy.frames[0].fields.stream = kDecoyStream;
  decoy.frames[0].fields.code = 5;
  decoy.level_db = d.decoy_db;
  stream.level_db = d.stream_db;
  stream.number_streams = true;
  const long decoy_sof = kLeadIn;
  const long cut = decoy_sof + d.spacing;
  stream.frames[0].gap_before = int(cut + kQuietGap);
  const double handover = symbol_seconds(stream, double(cut) - 0.5);
  decoy.absent.push_back({handover, 1.0});
  stream.absent.push_back({0, handover});
  params.reference = 1;
  params.esn0_db = 20;
  params.seed = d.seed + 2;
  sir::Channel channel(params);

  const uint64_t decoy_end = symbol_clock(stream, double(decoy_sof + sir::kSofLen));
  const uint64_t stream_sof = symbol_clock(stream, double(cut + kQuietGap));
  const std::string name = format("%s spacing %ld", d.test, d.spacing);
  Bench bench(name, kRandSeed, stream_sof + 40000);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(stream));

  uint64_t found = 0;
  std::string evidence;
  while (bench.cycle() < stream_sof && !found) {
    bench.run(std::min(kFinePoll, stream_sof - bench.cycle()));
    const uint32_t state = state_of(bench, 0);
    const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
    const HeaderStatus status = read_header_status(bench, 0);
    if (state == kSearch && !failed && status.result == kResultNone) continue;
    found = bench.cycle();
    evidence = format("%s, HDR_FAIL %ld, HDR_STATUS %s", state_name(state), long(failed), describe(status));
  }
  std::printf("  -- %s: decoy at %+.0f dB from symbol %ld, cut at %ld, stream at %+.0f dB from symbol %ld\n",
              name.c_str(), d.decoy_db, decoy_sof, cut, d.stream_db, cut + kQuietGap);
  std::printf("  decoy SOF ends on the bus at clock %llu, stream SOF at %llu, first detection read at clock %llu "
              "(%s)\n",
              (unsigned long long)decoy_end, (unsigned long long)stream_sof, (unsigned long long)found,
              found ? evidence.c_str() : "none");
  if (!found) bench.error("the decoy was never detected: search, no header result before the stream's SOF");
  else if (found < decoy_end) bench.error(format("a detection was read at clock %ld, before the decoy SOF ended", long(found)));
  expect_frame_at(channel.carrier(0), 0, decoy_sof);
  return bench.errors() ? name + ": " + bench.first_error() : "";
}

Register r22_decoy("top_r22_decoy_detected", [] {
  const DecoyCase cases[] = {{"top_r22_decoy_before_sof", 26, -2, 0, 2226},
                             {"top_r22_decoy_before_sof", 28, -2, 0, 2228},
                             {"top_r22_decoy_before_sof", 30, -2, 0, 2230},
                             {"top_r29_decoy_level_step", 26, 0, -6, 2901}};
  std::vector<std::string> failures;
  for (const DecoyCase &d : cases) {
    const std::string failure = run_decoy_alone(d);
    if (!failure.empty()) failures.push_back(failure);
  }
  for (const std::string &f : failures) std::printf("  failure: %s\n", f.c_str());
  if (!failures.empty())
    throw TestFailure(std::to_string(failures.size()) + " of 4 decoys not detected, first: " + failures.front());
});

// ----------------------------------------------------------------------------
// R21: detections on noise at the low threshold
// ----------------------------------------------------------------------------
// One noise carrier as in top_r21_low_thresh_sixteen (3.9 Msym/s, roll-off
// 0.10) at THRESH 6, which that test takes to give a false detection every
// few hundred symbols. Over 5,000 symbol periods the failed and decoded
// header results, read every 64 clocks, must number at least one per 500.
constexpr double kLowThreshold = 6;
constexpr double kNoiseRate = 3.9e6;
constexpr double kNoisePeriods = 5000;
constexpr double kPeriodsPerDetection = 500;

Register r21_rate("top_r21_noise_detection_rate", [] {
  ChannelParams params;
  CarrierParams c = qpsk_frames(1, 0.001, 0.71, 2101);
  c.symbol_rate = kNoiseRate;
  c.frequency = -162.5e6;
  c.rolloff = 1;
  c.freq_offset = 0.001 * kNoiseRate;
  c.level_db = -300;
  params.carriers.push_back(c);
  params.esn0_db = 16;
  params.seed = 2131;
  sir::Channel channel(params);
  CarrierSettings s;
  {
    ThresholdScope scope(kLowThreshold);
    s = settings_for(c);
  }
  const uint64_t clocks = symbol_clock(kNoiseRate, kNoisePeriods);
  Bench bench("top_r21_noise_detection_rate", kRandSeed, clocks + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);
  const uint64_t start = bench.cycle();

  long decoded = 0, entries = 0;
  uint32_t last_raw = 0, previous = kSearch;
  while (bench.cycle() < start + clocks) {
    bench.run(std::min(kFinePoll, start + clocks - bench.cycle()));
    const HeaderStatus status = read_header_status(bench, 0);
    const uint32_t state = state_of(bench, 0);
    if (status.result == kResultDecoded && status.raw != last_raw) ++decoded;
    entries += previous == kSearch && state != kSearch;
    last_raw = status.raw;
    previous = state;
  }
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
  const long detections = long(failed) + decoded;
  const long needed = long(kNoisePeriods / kPeriodsPerDetection);
  print_carrier_status(bench, 0);
  std::printf("  result: THRESH field %d, %.0f symbol periods at %.1f Msym/s: HDR_FAIL %u, decoded results %ld, "
              "entries to acquire %ld, at least %ld detections (%ld needed)\n",
              s.sof_threshold, kNoisePeriods, kNoiseRate / 1e6, failed, decoded, entries,
              std::max(detections, entries), needed);
  if (std::max(detections, entries) < needed)
    bench.error(format("%ld detections in %.0f symbol periods of noise at THRESH 6, fewer than one per %.0f",
                       std::max(detections, entries), kNoisePeriods, kPeriodsPerDetection));
  if (board.beats()) bench.error(format("%ld beats left from noise alone", long(board.beats())));
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// R21: the full plan at the low threshold
// ----------------------------------------------------------------------------
Register full_plan_low("top_multi_full_plan_thresh6", [] {
  const TestCase *found = nullptr;
  for (const TestCase &t : registry())
    if (t.name == "top_multi_full_plan") found = &t;
  if (!found) throw TestFailure("no registered test top_multi_full_plan");
  ThresholdScope scope(kLowThreshold);
  std::printf("  top_multi_full_plan with THRESH %.4f (field value %d)\n", kLowThreshold, sof_threshold());
  found->body();
}, true);

}  // namespace
}  // namespace tb
