// ============================================================================
// tests_replace.cpp : replaced detections and replaced pending headers
// ============================================================================
#include <algorithm>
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
using sir::FrameSpec;

constexpr double kRate = 50e6;
constexpr double kFrequency = 31.25e6;
constexpr int kHeaderEnd = sir::kSofLen + sir::kHdrLen;
constexpr int kPlainFrame = kHeaderEnd + sir::kBlockLen;
constexpr uint64_t kFinePoll = 16;
constexpr uint32_t kMissEvents = SIR_RF_EVT_SOF_MISS_MASK | SIR_RF_EVT_LOL_MASK;

int first_delivered(const Scoreboard &board, const std::vector<FrameRecord> &sent) {
  for (const OutFrame &f : board.frames(0))
    for (const FrameRecord &r : sent)
      if (f.closed && f.first.header == r.header) return r.index;
  return -1;
}

std::vector<FrameRecord> finished_frames(sir::CarrierSource &source, size_t *count) {
  std::vector<FrameRecord> all = source.frames();
  const std::vector<FrameRecord> done = finished(source, latency_symbols(kRate));
  *count = done.size();
  return all;
}

// Noise-free correlation of the sent symbols with the SOF, metric over
// window energy, for the window that ends at symbol last. An ideal SOF gives
// 31, and data or a header gives about 1 on average.
double sent_metric_ratio(const sir::CarrierSource &source, long last) {
  const std::vector<sir::cplx> &y = source.symbols();
  if (last < sir::kSofLen || last >= long(y.size())) return -1;
  sir::cplx sum = 0;
  double energy = 0;
  for (int k = 1; k < sir::kSofLen; ++k) {
    const sir::cplx ref = sir::map_pi2_bpsk((sir::kSofWord >> (31 - k)) & 1, k) *
                          std::conj(sir::map_pi2_bpsk((sir::kSofWord >> (32 - k)) & 1, k - 1));
    const long n = last - (sir::kSofLen - 1) + k;
    const sir::cplx d = y[size_t(n)] * std::conj(y[size_t(n - 1)]);
    sum += std::conj(ref) * d;
    energy += std::norm(d);
  }
  return std::norm(sum) / energy;
}

void print_frames(const Scoreboard &board, const std::vector<FrameRecord> &sent) {
  std::string line;
  for (const OutFrame &f : board.frames(0)) {
    int index = -1;
    for (const FrameRecord &r : sent)
      if (r.header == f.first.header) index = r.index;
    line += format(" %d@%llu(%zu beats%s)", index, (unsigned long long)f.first_cycle, f.beats.size(),
                   f.closed ? "" : ", open");
  }
  std::printf("  frames on the stream:%s\n", line.empty() ? " none" : line.c_str());
}

// ----------------------------------------------------------------------------
// Detection replaced within its header window
// ----------------------------------------------------------------------------
// A lone SOF at +3% is detected in search at its last symbol. The true
// stream at +0.1% takes over the slot after the lone header's first symbol,
// so the rest of that header never goes on the air. The stream's first SOF
// is detected at the lone header's symbol 32, which replaces the open
// barrier, and the lone header ends three symbols later, inside the stream's
// own header. The stream's header must be sliced from its own symbols and
// decode, so frame 1 confirms it, frame lock is entered after frame 1's SOF
// and every frame from frame 2 on is delivered without a bit error at 20 dB.
// Run at THRESH = 8 and 12.
constexpr long kLoneSof = kLeadIn;
constexpr long kLoneDetect = kLoneSof + sir::kSofLen - 1;
constexpr long kLoneHeaderLast = kLoneDetect + sir::kHdrLen;
constexpr long kStreamSof = kLoneDetect + 2;
constexpr long kStreamDetect = kStreamSof + sir::kSofLen - 1;
static_assert(kStreamSof > kLoneDetect, "the stream's SOF follows the lone SOF");
static_assert(kStreamDetect > kLoneDetect && kStreamDetect < kLoneHeaderLast,
              "the stream is detected inside the lone header window, before its last symbol");

constexpr int kWindowFrames = 8;
constexpr double kCleanEsN0 = 20;
constexpr int kLoneStream = 99;

std::string run_in_header_window(int threshold, uint64_t seed) {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(1, kRate, kFrequency, 0.03, 1.1, seed));
  params.carriers.push_back(qpsk_stream(kWindowFrames, kRate, kFrequency, 0.001, 0.4, seed + 1));
  CarrierParams &lone = params.carriers[0];
  CarrierParams &stream = params.carriers[1];
  lone.frames[0].fields.stream = kLoneStream;
  lone.frames[0].fields.code = 5;
  lone.number_streams = false;
  stream.frames[0].gap_before = int(kStreamSof);

  // hand over half a symbol ahead of the stream's SOF
  const double handover = symbol_seconds(stream, double(kStreamSof) - 0.5);
  lone.absent.push_back({handover, 1.0});
  stream.absent.push_back({0, handover});
  params.esn0_db = kCleanEsN0;
  params.seed = seed + 2;
  sir::Channel channel(params);

  const std::string name = format("top_replace_in_header_window THRESH %d", threshold);
  const uint64_t clocks = symbol_clock(stream, double(frame_start(stream, kWindowFrames))) + 40000;
  Bench bench(name, kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  CarrierSettings s = settings_for(stream);
  s.sof_threshold = threshold * 16;
  bring_up(bench, s);
  std::printf("  -- THRESH %d: lone SOF %ld to %ld, header to %ld; stream SOF %ld to %ld\n", threshold, kLoneSof,
              kLoneDetect, kLoneHeaderLast, kStreamSof, kStreamDetect);

  StateTrace trace{bench};
  run_polled(bench, clocks - bench.cycle(), std::ref(trace));
  const uint64_t locked = trace.locked;

  expect_frame_at(channel.carrier(0), 0, kLoneSof);
  expect_frame_at(channel.carrier(1), 0, kStreamSof);
  const uint32_t lone_header = channel.carrier(0).frames().front().header;
  for (const OutFrame &f : board.frames(0))
    if (f.first.header == lone_header)
      bench.error(format("a frame with the lone header 0x%05x left at clock %llu", lone_header,
                         (unsigned long long)f.first_cycle));

  size_t required = 0;
  const std::vector<FrameRecord> sent = finished_frames(channel.carrier(1), &required);
  CheckOptions o;
  o.esn0_db = kCleanEsN0;
  o.min_frames = std::max(1, int(required) - 2);
  o.required = required;
  const CarrierResult r = board.check_carrier(0, sent, o);
  if (r.bit_errors) bench.error(format("%ld bit errors in %ld bits at %.0f dB", r.bit_errors, r.bits, kCleanEsN0));

  const int lock_frame = frame_before(channel.carrier(1), kRate, locked);
  const int first = first_delivered(board, sent);
  std::printf("  frame lock read at clock %llu after the SOF of frame %d, first frame delivered %d\n",
              (unsigned long long)locked, lock_frame, first);
  if (!locked) bench.error("never read in frame lock or track");
  else if (lock_frame != 1) bench.error(format("frame lock entered after the SOF of frame %d, not frame 1", lock_frame));
  if (first != 2) bench.error(format("first frame delivered is %d, frame 2 expected", first));
  print_frames(board, sent);
  report(bench, name, r);
  return bench.errors() ? format("THRESH %d: %d errors, first: ", threshold, bench.errors()) + bench.first_error() : "";
}

Register in_header_window("top_replace_in_header_window", [] {
  std::vector<std::string> failures;
  for (int threshold : {8, 12}) {
    const std::string failure = run_in_header_window(threshold, 2101 + uint64_t(threshold));
    if (!failure.empty()) failures.push_back(failure);
  }
  if (!failures.empty()) {
    for (const std::string &f : failures) std::printf("  failure: %s\n", f.c_str());
    throw TestFailure(std::to_string(failures.size()) + " runs failed, first: " + failures.front());
  }
});

// ----------------------------------------------------------------------------
// Replacing header on the late edge of the pending window
// ----------------------------------------------------------------------------
// Frame 0 is found in search and its header stays pending, so its window is
// E - 1 to E + 1 with E the last SOF symbol that its length names. A failed
// header of a false detection leaves it pending, so the carrier must read
// acquire before frame 1's SOF. Frame 0 is
// sent with its last 36 data symbols left off, so frame 1's first data symbol
// is E + 1, the late edge of that window, and frame 1's header decodes in
// acquire and replaces the pending one. The carrier must keep frame 1's
// expectation: it stays in acquire through the window with no SOF_MISS and
// no LOL in STICKY or INT_STATUS, frame 2 confirms, frame lock is entered
// after frame 2's SOF and every frame from frame 3 on is delivered.
constexpr int kEdgeFrames = 9;
constexpr double kEdgeEsN0 = 13;

Register late_edge("top_replace_late_edge", [] {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kEdgeFrames, kRate, kFrequency, 0.001, 0.9, 2201));
  CarrierParams &c = params.carriers[0];
  const long pending_sof = frame_start(c, 0);
  const long expected = pending_sof + kPlainFrame + sir::kSofLen - 1;
  const long late = expected + 1;
  const long replacing_sof = late - kHeaderEnd;
  c.frames[0].trim = int(pending_sof + kPlainFrame - replacing_sof);
  params.esn0_db = kEdgeEsN0;
  params.seed = 2202;
  sir::Channel channel(params);

  const uint64_t clocks = symbol_clock(c, double(frame_start(c, kEdgeFrames))) + 40000;
  Bench bench("top_replace_late_edge", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));
  bench.write(SIR_RF_INT_ENABLE, kMissEvents);
  std::printf("  pending SOF at %ld, window %ld to %ld, replacing SOF at %ld, its first data symbol %ld, trim %d\n",
              pending_sof, expected - 1, late, replacing_sof, late, c.frames[0].trim);

  StateTrace trace{bench};

  // the pending header decoded well before the replacing SOF
  run_polled(bench, symbol_clock(c, double(replacing_sof - 200)) - bench.cycle(), std::ref(trace));
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
  std::printf("  before the replacing SOF: %s, HDR_FAIL %u\n", state_name(trace.last), failed);
  if (trace.last != kAcquire)
    bench.error(format("before the replacing SOF: %s, acquire expected (case not reached)", state_name(trace.last)));

  // acquire throughout the replacement and the window
  const uint64_t after_window = symbol_clock(c, double(late + 400));
  long away = 0;
  uint64_t away_at = 0, irq_at = 0;
  uint32_t away_state = kAcquire;
  while (bench.cycle() < after_window) {
    bench.run(kFinePoll);
    const uint32_t state = state_of(bench, 0);
    trace(state);
    if (state != kAcquire && !away++) {
      away_at = bench.cycle();
      away_state = state;
    }
    if (bench.irq() && !irq_at) irq_at = bench.cycle();
  }
  const uint32_t status = bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_CSTATUS));
  const uint32_t sticky = bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_STICKY));
  const uint32_t cause = bench.read(SIR_RF_INT_STATUS);
  const uint32_t misses = read_counter(bench, 0, Counter::kSofMiss);
  std::printf("  %ld symbols after the window: CSTATUS 0x%02x, STICKY 0x%02x, INT_STATUS 0x%02x, SOF_MISS %u\n", 400L,
              status, sticky, cause, misses);
  if (away)
    bench.error(format("left acquire around the window: %s read at clock %llu, the late edge was on the air at clock %llu",
                       state_name(away_state), (unsigned long long)away_at,
                       (unsigned long long)symbol_clock(c, double(late))));
  if (irq_at) bench.error(format("irq raised at clock %llu with SOF_MISS and LOL enabled", (unsigned long long)irq_at));
  if ((status & SIR_RF_CSTATUS_ACQ_MASK) != kAcquire)
    bench.error(format("CSTATUS.ACQ reads %s after the window, acquire expected", state_name(status)));
  if (sticky & kMissEvents) bench.error(format("STICKY 0x%02x after the window, no SOF_MISS or LOL expected", sticky));
  if (cause & kMissEvents) bench.error(format("INT_STATUS 0x%02x after the window, no SOF_MISS or LOL expected", cause));
  if (misses) bench.error(format("SOF_MISS counted %u after the window", misses));

  run_polled(bench, clocks - bench.cycle(), std::ref(trace));
  expect_frame_at(channel.carrier(0), 1, replacing_sof);
  std::printf("  sent-symbol metric over energy at E - 1, E, E + 1: %.2f %.2f %.2f, replacing SOF %.2f\n",
              sent_metric_ratio(channel.carrier(0), expected - 1), sent_metric_ratio(channel.carrier(0), expected),
              sent_metric_ratio(channel.carrier(0), late), sent_metric_ratio(channel.carrier(0), late - kHeaderEnd + 31));

  size_t required = 0;
  const std::vector<FrameRecord> sent = finished_frames(channel.carrier(0), &required);
  CheckOptions o = link_options(kEdgeEsN0, std::max(1, int(required) - 3));
  o.required = required;
  const CarrierResult r = board.check_carrier(0, sent, o);
  const uint64_t locked = trace.locked;
  const int lock_frame = frame_before(channel.carrier(0), kRate, locked);
  const int first = first_delivered(board, sent);
  std::printf("  frame lock read at clock %llu after the SOF of frame %d, first frame delivered %d\n",
              (unsigned long long)locked, lock_frame, first);
  if (!locked) bench.error("never read in frame lock or track");
  else if (lock_frame != 2) bench.error(format("frame lock entered after the SOF of frame %d, not frame 2", lock_frame));
  if (first != 3) bench.error(format("first frame delivered is %d, frame 3 expected", first));
  print_frames(board, sent);
  report(bench, "top_replace_late_edge", r);
  bench.expect_no_errors();
});

}  // namespace
}  // namespace tb
