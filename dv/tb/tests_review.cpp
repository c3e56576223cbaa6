// ============================================================================
// tests_review.cpp : directed tests of the second design review
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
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

// ----------------------------------------------------------------------------
// One carrier
// ----------------------------------------------------------------------------
struct Link {
  double rate = 50e6;
  double frequency = 31.25e6;
  int modulation = sir::kQpsk;
  int rolloff = 3;
  double offset = 0.001;  // share of the symbol rate
  int frames = 8;
  uint64_t seed = 1;
};

CarrierParams carrier_for(const Link &link) {
  CarrierParams c;
  c.symbol_rate = link.rate;
  c.frequency = link.frequency;
  c.rolloff = link.rolloff;
  c.freq_offset = link.offset * link.rate;
  c.phase = 0.4 + 0.23 * double(link.seed % 11);
  c.seed = link.seed;
  for (int n = 0; n < link.frames; ++n) {
    FrameSpec f;
    f.fields.modulation = link.modulation;
    f.fields.code = n & 7;
    f.fields.stream = n & 127;
    c.frames.push_back(f);
  }
  c.default_frame = c.frames.back();
  c.default_frame.fields.stream = 127;
  return c;
}

// Frames sent between two symbol positions. A frame whose last symbol is less
// than margin symbols old may still be in flight, so it is listed for a full
// check if delivered but is not required.
SentFrames frames_between(sir::CarrierSource &source, double from_symbol, double to_symbol, double margin) {
  SentFrames out;
  for (const FrameRecord &r : source.frames()) {
    const double end = double(r.first_symbol + sir::frame_symbols(r.spec.fields));
    if (double(r.first_symbol) < from_symbol || end > to_symbol) continue;
    out.frames.push_back(r);
    if (end + margin < source.symbol_time()) out.finished = out.frames.size();
  }
  return out;
}

// Frames still in flight are checked if delivered but do not count towards the minimum
void expect_finished_delivered(Bench &bench, const Scoreboard &board, const std::vector<FrameRecord> &sent,
                               size_t finished, int minimum) {
  size_t next = 0;
  long count = 0;
  for (const OutFrame &out : board.frames(0)) {
    if (!out.closed) continue;
    size_t match = next;
    while (match < sent.size() && sent[match].header != out.first.header) ++match;
    if (match == sent.size()) continue;
    next = match + 1;
    count += match < finished;
  }
  if (count < minimum)
    bench.error(format("%ld of the %ld finished frames delivered, at least %ld expected", count, long(finished), minimum));
}

// Hard-decision errors of every delivered frame, matched in order
void print_frames(const Scoreboard &board, const std::vector<FrameRecord> &sent) {
  size_t next = 0;
  for (const OutFrame &out : board.frames(0)) {
    if (!out.closed) continue;
    size_t match = next;
    while (match < sent.size() && sent[match].header != out.first.header) ++match;
    if (match == sent.size()) {
      std::printf("  delivered header 0x%05x at clock %llu, no sent frame\n", out.first.header,
                  (unsigned long long)out.first_cycle);
      continue;
    }
    next = match + 1;
    const FrameRecord &r = sent[match];
    const sir::ExpectedFrame e = sir::predict(r);
    const int per_symbol = sir::bits_per_symbol(e.fields.modulation);
    long errors = 0, first = -1, last = -1, compared = 0;
    if (e.bits) {
      compared = std::min<long>(long(out.llrs.size()), long(e.bits->size()));
      for (long n = 0; n < compared; ++n) {
        if (sir::llr_bit(out.llrs[n]) == (*e.bits)[n]) continue;
        ++errors;
        if (first < 0) first = n / per_symbol;
        last = n / per_symbol;
      }
    }
    std::printf("  frame %d from symbol %ld, header 0x%05x, clock %llu: %ld bit errors in %ld", r.index,
                long(r.first_symbol), r.header, (unsigned long long)out.first_cycle, errors, compared);
    if (errors) std::printf(", data symbols %ld to %ld", first, last);
    std::printf("%s%s%s\n", out.sat ? ", sat" : "", out.slip ? ", slip" : "", out.lock_lost ? ", lostlock" : "");
  }
}

// ----------------------------------------------------------------------------
// S2: clipping burst over the SOF and header of a longer frame
// ----------------------------------------------------------------------------
// Frame 5 is twice as long as frame 4, and a 5 us burst covers its SOF, its
// header and 180 data symbols, so the flywheel cannot know where frame 6
// starts. The carrier must stay locked and deliver frame 6 onwards.
Register s2("top_review_s2_clip_over_sof", [] {
  Link link;
  link.frames = 10;
  link.seed = 821;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  CarrierParams &c = params.carriers[0];
  c.frames[5].fields.length = 1;
  const int hit = 5;
  const long hit_symbol = frame_start(c, hit);
  params.esn0_db = 13;
  params.seed = 822;
  params.clips.push_back({symbol_seconds(c, hit_symbol - 2), 5e-6});
  sir::Channel channel(params);

  const uint64_t burst = symbol_clock(c, double(hit_symbol));
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, link.frames))) + 12000;
  Bench bench("top_review_s2_clip_over_sof", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));

  // lock before the burst, kept through it
  uint32_t before = kSearch;
  run_polled(bench, burst - bench.cycle(), [&](uint32_t state) { before = state; });
  if (before != kTrack) bench.error(std::string("carrier in ") + state_name(before) + " at the burst, track not reached");
  std::vector<uint32_t> lost;
  run_polled(bench, clocks - bench.cycle(), [&](uint32_t state) {
    if (state == kSearch || state == kAcquire || state == kReacquire) lost.push_back(state);
  });
  if (!lost.empty())
    bench.error(format("carrier left lock after the burst, first seen in state %ld (%ld polls)", lost.front(),
                       long(lost.size())));
  const uint32_t sticky = bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_STICKY));
  if (sticky & SIR_RF_EVT_LOL_MASK) bench.error(format("LOL sticky bit set (STICKY 0x%02lx)", sticky));

  // the hit frame may be lost, every other frame is checked
  const SentFrames all = frames_between(channel.carrier(0), 0, 1e12, latency_symbols(link.rate));
  std::vector<FrameRecord> sent;
  size_t finished = 0;
  bool hit_delivered = false;
  for (size_t n = 0; n < all.frames.size(); ++n) {
    const FrameRecord &r = all.frames[n];
    for (const OutFrame &f : board.frames(0)) hit_delivered |= r.index == hit && f.first.header == r.header;
    if (r.index != hit || hit_delivered) sent.push_back(r);
    if (n < all.finished) finished = sent.size();
  }
  CheckOptions o;
  o.esn0_db = params.esn0_db;
  o.min_frames = 5;
  o.clean_flags = false;
  o.required = finished;
  CarrierResult r = board.check_carrier(0, sent, o);
  expect_finished_delivered(bench, board, sent, finished, o.min_frames);
  for (const OutFrame &f : board.frames(0))
    for (const FrameRecord &s : sent)
      if (f.first.header == s.header && s.index != hit && s.index != hit - 1 && (f.sat || f.lock_lost))
        bench.error(format("frame %ld away from the burst carries sat %ld lost-lock %ld", s.index, f.sat, f.lock_lost));
  expect_frame_at(channel.carrier(0), hit, hit_symbol);
  std::printf("  burst at clock %llu, frame %d %s\n", (unsigned long long)burst, hit,
              hit_delivered ? "delivered" : "lost");
  print_frames(board, sent);
  report(bench, "top_review_s2_clip_over_sof", r);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// S3: carrier gone for a long time in search
// ----------------------------------------------------------------------------
// The carrier at a 3% offset vanishes after frame 4 and stays away through
// loss of lock, reacquire and four dwells of search on noise, then returns
// mid-frame with a new phase. It must be delivered again from the fourth
// frame after its return, because the pending and the confirming frame of
// the reacquisition are not delivered.
Register s3("top_review_s3_vanish_in_search", [] {
  Link link;
  link.offset = 0.03;
  link.frames = 40;
  link.seed = 831;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  CarrierParams &c = params.carriers[0];
  CarrierSettings s = settings_for(c);
  s.lock_loss_timer = 1500;
  s.reacquire_timer = 1200;
  // one frame more before the carrier vanishes for the discarded confirming frame
  const long gone_symbol = frame_start(c, 5);
  const double away = double(s.lock_loss_timer + s.reacquire_timer + 4 * s.settle_timeout);
  const double back_symbol = double(gone_symbol) + away;
  c.absent.push_back({symbol_seconds(c, double(gone_symbol)), symbol_seconds(c, away)});
  params.esn0_db = 13;
  params.seed = 832;
  sir::Channel channel(params);

  const int after_frames = 7;
  const uint64_t back = symbol_clock(c, back_symbol);
  const uint64_t clocks = back + symbol_clock(c, double(after_frames * sir::frame_symbols(c.frames[0].fields))) + 12000;
  Bench bench("top_review_s3_vanish_in_search", kRandSeed, clocks + 40000);
  Scoreboard before_board(bench);
  Scoreboard after_board(bench);
  bool late_frame = false;
  bench.sink().on_beat = [&](const Beat &beat) {
    if (sir::unpack_tuser(beat.user).sof) late_frame = beat.cycle > back;
    if (late_frame) after_board.on_beat(beat);
    else before_board.on_beat(beat);
  };
  bench.set_channel(&channel);
  bring_up(bench, s);

  auto print_loop = [&](const char *when) {
    const LoopStatus loop = read_loop_status(bench, 0);
    std::printf("  %s, clock %llu: steering %+.0f Hz, rate %+.1f ppm, NOISE_VAR %u\n", when,
                (unsigned long long)bench.cycle(), double(int32_t(loop.freq_offset)) * sir::kSampleRate / 4294967296.0,
                1e6 * double(int32_t(loop.rate_corr)) / double(s.timing_step), loop.noise_var & 0xFFFF);
  };

  long searching = 0;
  uint32_t at_gone = kSearch;
  run_polled(bench, symbol_clock(c, double(gone_symbol)) - bench.cycle(), [&](uint32_t state) { at_gone = state; });
  print_loop("gone");
  run_polled(bench, back - bench.cycle(), [&](uint32_t state) { searching += state == kSearch || state == kAcquire; });
  print_loop("back");
  print_carrier_status(bench, 0);
  if (at_gone != kTrack) bench.error(std::string("carrier in ") + state_name(at_gone) + " when it vanished, not track");
  const long polls = long(symbol_clock(c, away) / kPollClocks);
  std::printf("  away %.0f symbols, in search at %ld of %ld polls\n", away, searching, polls);
  if (searching * 4 < polls) bench.error(format("carrier in search at only %ld of %ld polls while away", searching, polls));
  StateTrace trace{bench};
  long polls_after = 0;
  run_polled(bench, clocks - bench.cycle(), [&](uint32_t state) {
    trace(state);
    if (++polls_after % 20 == 0) print_loop("after the return");
  });

  expect_frame_at(channel.carrier(0), 5, gone_symbol);
  const double margin = latency_symbols(link.rate);
  CheckOptions o;
  o.esn0_db = params.esn0_db;
  o.min_frames = 2;
  const SentFrames early = frames_between(channel.carrier(0), 0, double(gone_symbol), margin);
  o.required = early.finished;
  CarrierResult r = before_board.check_carrier(0, early.frames, o);
  expect_finished_delivered(bench, before_board, early.frames, early.finished, o.min_frames);
  report(bench, "before", r);
  const SentFrames late = frames_between(channel.carrier(0), back_symbol, 1e12, margin);
  o.min_frames = std::max(1, int(late.finished) - 3);
  o.required = late.finished;
  r = after_board.check_carrier(0, late.frames, o);
  expect_finished_delivered(bench, after_board, late.frames, late.finished, o.min_frames);
  std::printf("  %zu frames finished after the return, first at symbol %ld\n", late.finished,
              late.frames.empty() ? -1L : long(late.frames.front().first_symbol));
  print_frames(after_board, late.frames);
  report(bench, "after the return", r);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// S4: isolated clipped samples on a slow carrier
// ----------------------------------------------------------------------------
// One clipped sample every 650 to 750 samples puts at most four flagged pairs
// in the 80-pair span at R = 16, below SATTH = 16 (six pairs). No symbol may
// be flagged, so the carrier must acquire and deliver clean frames. The run
// is one frame longer than the two delivered frames need, for the discarded
// confirming frame.
Register s4("top_review_s4_isolated_clips", [] {
  Link link;
  link.rate = 6.5e6;
  link.frames = 6;
  link.seed = 841;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  CarrierParams &c = params.carriers[0];
  params.esn0_db = 13;
  params.seed = 842;
  const uint64_t clocks = symbol_clock(c, 5.6 * sir::frame_symbols(c.frames[0].fields)) + 12000;
  std::mt19937_64 rng(843);
  for (uint64_t n = 700; n < clocks; n += 650 + rng() % 101)
    params.clips.push_back({(double(n) - 0.5) / sir::kSampleRate, 1.0 / sir::kSampleRate});
  sir::Channel channel(params);

  CarrierSettings s = settings_for(c);
  if (s.ratio != 16 || s.sat_threshold != 16) throw TestFailure("settings differ from the R = 16, SATTH = 16 case");
  Bench bench("top_review_s4_isolated_clips", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);
  long holds = 0;
  run_polled(bench, clocks - bench.cycle(), [&](uint32_t state) { holds += state == kHold; });
  std::printf("  %zu isolated clipped samples\n", params.clips.size());
  if (holds) bench.error(format("carrier seen in hold at %ld polls", holds));

  const SentFrames sent = frames_between(channel.carrier(0), 0, 1e12, latency_symbols(link.rate));
  CheckOptions o;
  o.esn0_db = params.esn0_db;
  o.min_frames = std::max(1, int(sent.finished) - 3);
  o.required = sent.finished;
  CarrierResult r = board.check_carrier(0, sent.frames, o);
  expect_finished_delivered(bench, board, sent.frames, sent.finished, o.min_frames);
  const uint32_t skips = read_counter(bench, 0, Counter::kSkip);
  if (skips) bench.error(format("SKIP counter %ld, data-aided updates were gated", skips));
  report(bench, "top_review_s4_isolated_clips", r);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// S5: weak carrier next to a neighbour 20 dB stronger
// ----------------------------------------------------------------------------
// The neighbour's band starts where the weak carrier's band ends, so the
// wide search filter admits part of it. Only the weak carrier is configured.
Register s5("top_review_s5_strong_neighbour", [] {
  Link weak;
  weak.frequency = -40e6;
  weak.offset = 0.01;
  weak.frames = 11;
  weak.seed = 851;
  Link strong = weak;
  strong.frequency = weak.frequency + (1 + sir::rolloff_value(weak.rolloff)) * weak.rate;
  strong.offset = 0;
  strong.modulation = sir::k8psk;
  strong.seed = 852;
  ChannelParams params;
  params.carriers.push_back(carrier_for(weak));
  params.carriers.push_back(carrier_for(strong));
  params.carriers[1].level_db = 20;
  params.reference = 0;
  params.esn0_db = 13;
  params.seed = 853;
  sir::Channel channel(params);

  const CarrierParams &c = params.carriers[0];
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, 10))) + 12000;
  Bench bench("top_review_s5_strong_neighbour", kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));
  bench.run(clocks - bench.cycle());

  // Search starts on the matched filter, which rejects the neighbour, so the
  // acquisition bound holds: every frame from the fourth on is delivered. The
  // run is one frame longer than the bound needs, because the confirming
  // frame's data is discarded.
  const int first_required = 3;
  const SentFrames sent = frames_between(channel.carrier(0), 0, 1e12, latency_symbols(weak.rate));
  CheckOptions o;
  o.esn0_db = params.esn0_db;
  o.min_frames = std::max(1, int(sent.finished) - first_required);
  o.required = sent.finished;
  CarrierResult r = board.check_carrier(0, sent.frames, o);
  expect_finished_delivered(bench, board, sent.frames, sent.finished, o.min_frames);
  std::printf("  neighbour at %+.2f MHz, %zu frames finished, delivery required from frame %d\n",
              strong.frequency / 1e6, sent.finished, first_required);
  print_frames(board, sent.frames);
  report(bench, "top_review_s5_strong_neighbour", r);
  bench.expect_no_errors();
});


// ----------------------------------------------------------------------------
// R17 and R18: a lone decodable header ahead of the true stream
// ----------------------------------------------------------------------------
// A lone SOF and header at one offset, whose header decodes and names the
// longest frame (length field 31), is followed a quarter frame after its
// header by a regular frame stream at another offset, on the same slot with
// steering on. The lone frame's filler runs from the start, so that the
// loops settle on it as on any lead-in, and its data goes on for half of the
// gap, so that its last header symbols have their neighbours in the filters.
// The stream's filler starts in the other half. The carrier must be in acquire
// with no failed header once the lone header has been decoded, or the case
// was not reached. The lone header must not hold the carrier away from the
// stream. The stream's header decodes by its second frame, so the first frame
// delivered is frame 3 at the latest, every frame after it is delivered, no
// frame carries the lone header, and the steering ends at the stream's offset.
constexpr int kFalseLength = 31;
constexpr int kFalseStream = 99;
constexpr int kStreamFrames = 8;

void run_false_header(const std::string &name, double lone_offset, double stream_offset, uint64_t seed) {
  Link lone;
  lone.offset = lone_offset;
  lone.frames = 1;
  lone.seed = seed;
  Link stream;
  stream.offset = stream_offset;
  stream.frames = kStreamFrames;
  stream.seed = seed + 1;
  ChannelParams params;
  params.carriers.push_back(carrier_for(lone));
  params.carriers.push_back(carrier_for(stream));
  CarrierParams &a = params.carriers[0];
  CarrierParams &b = params.carriers[1];
  a.frames[0].fields.length = kFalseLength;
  a.frames[0].fields.stream = kFalseStream;
  a.frames[0].fields.code = 5;
  a.frames[0].gap_before = kLeadIn;
  const double lone_end = kLeadIn + sir::kSofLen + sir::kHdrLen;
  const double stream_start = lone_end + (sir::kSofLen + sir::kHdrLen + sir::kBlockLen) / 4;
  const double handover = (lone_end + stream_start) / 2;
  a.absent.push_back({symbol_seconds(a, handover), 1.0});
  b.frames[0].gap_before = int(stream_start);
  b.number_streams = true;
  b.absent.push_back({0, symbol_seconds(b, handover)});
  params.esn0_db = 13;
  params.seed = seed + 2;
  sir::Channel channel(params);

  const uint64_t clocks = symbol_clock(b, double(frame_start(b, kStreamFrames))) + 40000;
  Bench bench(name, kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(b));
  StateTrace trace{bench};

  // the lone header decoded: acquire and no failure before the stream's first SOF has passed
  const uint64_t decoded = symbol_clock(a, handover);
  run_polled(bench, decoded - bench.cycle(), std::ref(trace));
  const uint32_t state = state_of(bench, 0);
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
  std::printf("  clock %llu, after the lone header: %s, HDR_FAIL %u\n", (unsigned long long)bench.cycle(),
              state_name(state), failed);
  if (state != kAcquire || failed)
    bench.error(format("the lone header was not held as decoded: state %ld, HDR_FAIL %ld at clock %ld", state, failed,
                       long(bench.cycle())));
  run_polled(bench, clocks - bench.cycle(), std::ref(trace));

  const uint32_t lone_header = channel.carrier(0).frames().front().header;
  for (const OutFrame &f : board.frames(0))
    if (f.first.header == lone_header) bench.error(format("a frame with the lone header 0x%05lx left at clock %ld",
                                                          long(lone_header), long(f.first_cycle)));
  const SentFrames sent = frames_between(channel.carrier(1), 0, 1e12, latency_symbols(stream.rate));
  CheckOptions o;
  o.esn0_db = params.esn0_db;
  o.min_frames = std::max(1, int(sent.finished) - 3);
  o.required = sent.finished;
  CarrierResult r = board.check_carrier(0, sent.frames, o);
  expect_finished_delivered(bench, board, sent.frames, sent.finished, o.min_frames);
  int first = -1;
  for (const OutFrame &f : board.frames(0))
    for (const FrameRecord &s : sent.frames)
      if (first < 0 && f.closed && f.first.header == s.header) first = s.index;
  if (first < 0 || first > 3) bench.error(format("first frame of the stream delivered is %ld, frame 3 at the latest", first));

  const double steering = double(int32_t(bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_FREQ_OFFSET)))) * sir::kSampleRate /
                          4294967296.0 / stream.rate;
  std::printf("  lone header 0x%05x at %+.3f from symbol %d, stream at %+.3f from symbol %.0f, first delivered frame %d\n",
              lone_header, lone_offset, kLeadIn, stream_offset, stream_start, first);
  std::printf("  FREQ_OFFSET at the end %+.4f of the symbol rate, stream at %+.4f\n", steering, stream_offset);
  if (std::fabs(steering - stream_offset) > 0.005)
    bench.error(tb::format("FREQ_OFFSET %+.4f of the symbol rate at the end, the stream is at %+.4f", steering,
                           stream_offset));
  print_frames(board, sent.frames);
  report(bench, name, r);
  bench.expect_no_errors();
}

Register r18("top_review_r18_false_header_far",
             [] { run_false_header("top_review_r18_false_header_far", -0.07, 0.08, 1801); });
Register r17("top_review_r17_false_header_near",
             [] { run_false_header("top_review_r17_false_header_near", 0.05, 0.02, 1701); });

}  // namespace
}  // namespace tb
