// ============================================================================
// tests_lost_header.cpp : lost headers in lock, longer lost frames
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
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
constexpr double kEsN0 = 20;
constexpr double kBurstSeconds = 2125 / sir::kSampleRate;
constexpr uint64_t kStatusPoll = 64;

// ----------------------------------------------------------------------------
// Frames after the disturbance
// ----------------------------------------------------------------------------
// The delivered frames of part on a scoreboard of their own, each finished
// one required and clean
CarrierResult check_after(Bench &bench, const Scoreboard &all, const SentFrames &part) {
  CheckOptions o = link_options(kEsN0, int(part.finished));
  o.clean_flags = true;
  CarrierResult r = check_delivered(bench, all, 0, part, o);
  for (size_t n = 0; n < part.finished; ++n)
    if (!delivered(all, 0, part.frames[n]))
      bench.error(format("frame %d, finished after the lost header, was not delivered", part.frames[n].index));
  std::printf("  frames %d to %d: %d checked, %ld bit errors in %ld bits (bound %ld)\n",
              part.frames.empty() ? -1 : part.frames.front().index, part.frames.empty() ? -1 : part.frames.back().index,
              r.frames_checked, r.bit_errors, r.bits, r.bound);
  return r;
}

void print_frames(const Scoreboard &board, sir::CarrierSource &source) {
  std::string line;
  for (const OutFrame &f : board.frames(0))
    line += format(" %d@%llu(%zu%s%s%s)", frame_of(source.frames(), f.first.header), (unsigned long long)f.first_cycle,
                   f.beats.size(), f.closed ? "" : " open", f.sat ? " sat" : "", f.lock_lost ? " lostlock" : "");
  std::printf("  frames on the stream (index@clock(beats)):%s\n", line.empty() ? " none" : line.c_str());
}

// ----------------------------------------------------------------------------
// Burst over the SOF and header of a frame longer than the last decoded one
// ----------------------------------------------------------------------------
// One carrier at 50 Msym/s and 20 dB in track, QPSK and 8PSK frames of one
// block in turn. A burst of 2,125 full-scale samples with smp_sat on each
// starts lead symbols before the SOF of frame H, so frame H's SOF is missed
// and its header is lost. Frame H is longer than frame H - 1, the last one
// decoded. Lock and the frame grid must survive: the carrier is never read
// outside frame lock, track and hold and LOL stays clear, HDR_STATUS never
// shows as decoded a header that was not sent, no such header is delivered,
// and every finished frame from H + 1 on is delivered clean.
struct LongerLost {
  const char *name;
  int lost;               // frame H
  int frames;
  int before_length;      // length field of frame H - 1
  bool before_pilots;
  int lost_length;        // length field of frame H
  bool lost_pilots;
  long lead;              // burst start, symbols before frame H's SOF
  uint64_t seed;
};

void run_longer_lost(const LongerLost &t) {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(t.frames, kRate, 31.25e6, 0.001, 0.7, t.seed));
  CarrierParams &c = params.carriers[0];
  for (size_t n = 0; n < c.frames.size(); ++n) c.frames[n].fields.modulation = n % 2 ? sir::k8psk : sir::kQpsk;
  c.frames[size_t(t.lost - 1)].fields.length = t.before_length;
  c.frames[size_t(t.lost - 1)].fields.pilots = t.before_pilots;
  c.frames[size_t(t.lost)].fields.length = t.lost_length;
  c.frames[size_t(t.lost)].fields.pilots = t.lost_pilots;
  c.default_frame = c.frames.back();
  const long burst_symbol = frame_start(c, t.lost) - t.lead;
  params.clips.push_back({symbol_seconds(c, double(burst_symbol)), kBurstSeconds});
  params.clip_flag_all = true;
  params.esn0_db = kEsN0;
  params.seed = t.seed * 7 + 1;
  sir::Channel channel(params);

  const uint64_t burst = symbol_clock(c, double(burst_symbol));
  const uint64_t clocks = symbol_clock(c, double(frame_start(c, t.frames))) + 20000;
  Bench bench(t.name, kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));

  StateLog trail;
  std::set<uint32_t> shown;
  bool wrong = false;
  const uint64_t watch_from = symbol_clock(c, double(frame_start(c, t.lost - 1)));
  auto poll = [&](uint64_t until, uint64_t period) {
    while (bench.cycle() < until) {
      bench.run(std::min(period, until - bench.cycle()));
      trail.add(bench.cycle(), state_of(bench, 0));
      if (bench.cycle() < watch_from) continue;
      const HeaderStatus h = read_header_status(bench, 0);
      if (h.result != kResultDecoded) continue;
      if (!shown.count(h.raw)) std::printf("  clock %llu: HDR_STATUS %s\n", (unsigned long long)bench.cycle(), describe(h).c_str());
      shown.insert(h.raw);
      if (frame_of(channel.carrier(0).frames(), h.header) < 0 && !wrong) {
        wrong = true;
        bench.error(format("clock %llu: HDR_STATUS shows a header never sent, ", (unsigned long long)bench.cycle()) +
                    describe(h));
      }
    }
  };
  poll(watch_from, kPollClocks);
  poll(burst, kStatusPoll);
  if (trail.last() != kTrack) bench.error(format("carrier in %s at the burst, track expected", state_name(trail.last())));
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
  const uint32_t missed = read_counter(bench, 0, Counter::kSofMiss);
  poll(clocks, kStatusPoll);
  std::printf("  burst at clock %llu, %ld symbols before frame %d's SOF; HDR_FAIL +%u, SOF_MISS +%u\n",
              (unsigned long long)burst, t.lead, t.lost, read_counter(bench, 0, Counter::kHeaderFail) - failed,
              read_counter(bench, 0, Counter::kSofMiss) - missed);
  std::printf("  states:%s\n", trail.describe(burst).c_str());

  const uint32_t left = trail.left_lock(burst);
  if (left != 8) bench.error(format("the carrier left lock after the burst, read in %s", state_name(left)));
  if (bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_STICKY)) & SIR_RF_EVT_LOL_MASK) bench.error("LOL sticky bit set");
  for (const OutFrame &f : board.frames(0))
    if (frame_of(channel.carrier(0).frames(), f.first.header) < 0)
      bench.error(format("frame with header 0x%05x, never sent, delivered at clock %llu (%zu beats, sat %d)",
                         f.first.header, (unsigned long long)f.first_cycle, f.beats.size(), int(f.sat)));

  print_frames(board, channel.carrier(0));
  expect_frame_at(channel.carrier(0), t.lost, frame_start(c, t.lost));
  const SentFrames after = sent_from(channel.carrier(0), t.lost + 1, kRate);
  if (after.finished < 3) throw TestFailure("test setup: fewer than three frames finished after the lost one");
  check_after(bench, board, after);
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
}

// Frame H - 1 has two blocks without pilots (2,116 symbols) and frame H two
// blocks with pilots (2,148), so the window of the last decoded length
// falls 32 symbols before frame H + 1's SOF.
Register longer_pilots("top_lost_header_longer_pilots", [] {
  run_longer_lost({"top_lost_header_longer_pilots", 7, 12, 1, false, 1, true, 130, 5101});
});

// Frame H has eight blocks (8,260 symbols) among frames of one block, so the
// window of the last decoded length falls inside frame H's data.
Register longer_eight_blocks("top_lost_header_longer_eight_blocks", [] {
  run_longer_lost({"top_lost_header_longer_eight_blocks", 6, 11, 0, false, 7, false, 130, 5201});
});

}  // namespace
}  // namespace tb
