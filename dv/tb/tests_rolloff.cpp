// ============================================================================
// tests_rolloff.cpp : timing loop and equalizer at roll-off 0.05
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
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

constexpr int kNarrow = 0;  // roll-off code of 0.05

// ----------------------------------------------------------------------------
// One carrier
// ----------------------------------------------------------------------------
struct Narrow {
  double rate = 50e6;
  double frequency = 31.25e6;
  int modulation = sir::kQpsk;
  double offset = 0.001;  // share of the symbol rate
  double clock_ppm = 0;
  double level_db = 0;
  std::vector<int> lengths = {0, 0, 0, 0, 0};  // length field of each frame
  uint64_t seed = 1;
};

CarrierParams carrier_for(const Narrow &n) {
  CarrierParams c;
  c.symbol_rate = n.rate;
  c.frequency = n.frequency;
  c.rolloff = kNarrow;
  c.level_db = n.level_db;
  c.freq_offset = n.offset * n.rate;
  c.clock_ppm = n.clock_ppm;
  c.phase = 0.3 + 0.1 * double(n.seed % 17);
  c.seed = n.seed;
  for (size_t k = 0; k < n.lengths.size(); ++k) {
    FrameSpec f;
    f.fields.modulation = n.modulation;
    f.fields.length = n.lengths[k];
    f.fields.code = int(k & 7);
    f.fields.stream = int(k & 127);
    c.frames.push_back(f);
  }
  c.default_frame = c.frames.back();
  c.default_frame.fields.length = 0;
  c.number_streams = true;
  c.frames.front().gap_before = kLeadIn;
  return c;
}

// ----------------------------------------------------------------------------
// R16: gear shift of the timing loop, alone and beside a fast carrier
// ----------------------------------------------------------------------------
// Carrier 0 (10 Msym/s, roll-off 0.05) runs once alone and once beside
// carrier 1 (50 Msym/s) on the same feed with steering off. The tracking gear
// is set one proportional and two integral shifts narrower than the
// acquisition gear, so the entry to frame lock changes the loop. The alone
// stream must be a bit-exact prefix of the shared one and must reach past
// that entry by several frames.
constexpr const char *kGearTest = "top_review_r16_gear_isolation";
constexpr int kGearFrames = 8;
constexpr int kGearLockedFrames = 4;  // delivered frames that must follow the entry to frame lock

ChannelParams gear_channel() {
  Narrow subject;
  subject.rate = 10e6;
  subject.frequency = -60e6;
  subject.lengths.assign(kGearFrames, 0);
  subject.seed = 1601;
  Narrow fast;
  fast.rate = 50e6;
  fast.frequency = 80e6;
  fast.modulation = sir::k8psk;
  fast.lengths.assign(kGearFrames * 5 + 2, 0);
  fast.level_db = 7;  // same Es/N0 as the subject
  fast.seed = 1602;
  ChannelParams params;
  params.carriers = {carrier_for(subject), carrier_for(fast)};
  params.carriers[1].rolloff = 3;
  params.reference = 0;
  params.esn0_db = 13;
  params.seed = 1603;
  return params;
}

std::vector<CarrierSettings> gear_settings(const ChannelParams &params) {
  std::vector<CarrierSettings> all = settings_for(params);
  for (CarrierSettings &s : all) {
    s.tim_kpt = std::min(15, s.tim_kpa + 1);
    s.tim_kit = std::min(15, s.tim_kia + 2);
  }
  return all;
}

std::string gear_run(bool shared, uint64_t clocks) {
  const ChannelParams params = gear_channel();
  sir::Channel channel(params);
  std::vector<CarrierSettings> all = gear_settings(params);
  all[1].enable = shared;
  std::vector<Beat> beats[kCarriers];
  Bench bench(std::string(kGearTest) + (shared ? " shared run" : " alone run"), kRandSeed, clocks + 40000);
  Scoreboard board(bench);
  bench.sink().on_beat = [&](const Beat &beat) {
    beats[beat.dest & 15].push_back(beat);
    board.on_beat(beat);
  };
  bench.set_channel(&channel);
  bring_up(bench, all, false);

  StateTrace trace{bench, kSearch};
  run_polled(bench, clocks - bench.cycle(), std::ref(trace));
  const uint64_t locked = trace.locked;

  std::vector<std::string> problems;
  CheckOptions o = link_options(params.esn0_db, kGearLockedFrames);
  o.required = finished_frames(channel.carrier(0), params.carriers[0].symbol_rate);
  CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, shared ? "carrier 0 shared" : "carrier 0 alone", r);
  if (!locked) problems.push_back("carrier 0 never read in frame lock or track");
  long after = 0;
  for (const OutFrame &f : board.frames(0)) after += f.closed && f.first_cycle > locked;
  std::printf("  frame lock read at clock %llu, %ld frames started after it\n", (unsigned long long)locked, after);
  if (locked && after < kGearLockedFrames)
    problems.push_back(format("%ld frames of carrier 0 after its entry to frame lock, %ld needed", after,
                              kGearLockedFrames));
  if (!shared)
    for (int k = 1; k < kCarriers; ++k)
      if (!beats[k].empty()) problems.push_back("beats on disabled carrier " + std::to_string(k));
  for (const std::string &p : problems) std::printf("  error: %s\n", p.c_str());
  return pack_beats(bench, problems, beats, {0});
}

Register gear_isolation(kGearTest, [] {
  const ChannelParams params = gear_channel();
  const uint64_t alone = frame_clocks(params.carriers[0], kGearFrames - 1) + 30000;
  const uint64_t shared = alone + 20000;
  std::printf("  alone run %llu clocks, shared run %llu clocks\n", (unsigned long long)alone,
              (unsigned long long)shared);
  std::fflush(stdout);
  const std::vector<ChildResult> children =
      run_children({[shared] { return gear_run(true, shared); }, [alone] { return gear_run(false, alone); }});

  std::vector<std::string> failures;
  std::vector<Beat> runs[2][kCarriers];
  const char *names[2] = {"shared run", "alone run"};
  for (int n = 0; n < 2; ++n) {
    std::printf("  -- %s\n%s", names[n], children[n].log.c_str());
    const std::string failure = unpack_beats(children[n], runs[n]);
    if (!failure.empty()) failures.push_back(std::string(names[n]) + ": " + failure);
  }

  // every beat of the alone run against the shared run
  const std::vector<Beat> &mine = runs[1][0], &theirs = runs[0][0];
  long frame = -1, beat = 0;
  size_t same = 0;
  for (; same < mine.size() && same < theirs.size(); ++same) {
    const Beat &a = mine[same], &b = theirs[same];
    if (sir::unpack_tuser(a.user).sof) {
      ++frame;
      beat = 0;
    }
    if (a.data != b.data || a.user != b.user || a.last != b.last) {
      char line[320];
      std::snprintf(line, sizeof line,
                    "carrier 0 beat %zu (frame %ld of the stream, beat %ld) differs, alone/shared: data %016llx/%016llx "
                    "tuser %08x/%08x tlast %d/%d at clocks %llu/%llu",
                    same, frame, beat, (unsigned long long)a.data, (unsigned long long)b.data, a.user, b.user,
                    int(a.last), int(b.last), (unsigned long long)a.cycle, (unsigned long long)b.cycle);
      failures.push_back(line);
      break;
    }
    ++beat;
  }
  std::printf("  carrier 0: %zu beats alone, %zu shared, %zu equal\n", mine.size(), theirs.size(), same);
  if (mine.empty()) failures.push_back("alone run delivered no beat, so nothing was compared");
  else if (same == mine.size() && theirs.size() < mine.size())
    failures.push_back(format("shared run delivered %ld beats of carrier 0, fewer than the %ld of the alone run",
                              long(theirs.size()), long(mine.size())));
  fail_on(failures);
});

// ----------------------------------------------------------------------------
// Long frame at roll-off 0.05
// ----------------------------------------------------------------------------
// Three short frames for acquisition, then one frame of 32 blocks (length
// field 31), then short frames again. The long frame must be delivered whole
// within the link bound, and the equalizer's main tap must still be the
// centre one at the end.
constexpr int kLongLength = 31;
constexpr int kLongIndex = 3;

Register long_frame("top_link_50m_long_frame_rolloff_0p05", [] {
  const std::string name = "top_link_50m_long_frame_rolloff_0p05";
  Narrow n;
  n.clock_ppm = 100;
  n.lengths = {0, 0, 0, kLongLength, 0, 0};
  n.seed = 1611;
  ChannelParams params;
  params.carriers.push_back(carrier_for(n));
  params.esn0_db = 13;
  params.seed = 1612;
  sir::Channel channel(params);
  const CarrierParams &c = params.carriers[0];
  const uint64_t clocks = frame_clocks(c, int(n.lengths.size())) + drain_clocks(n.rate);
  Bench bench(name, kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));

  // main tap and state every 16 polls, for the log
  uint32_t state = kSearch;
  long polls = 0;
  run_polled(bench, clocks - bench.cycle(), [&](uint32_t seen) {
    state = seen;
    if (++polls % 16) return;
    bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_FREQ_OFFSET));
    std::printf("  clock %llu: %s, EQ_MAIN %u\n", (unsigned long long)bench.cycle(), state_name(seen),
                bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_EQ_MAIN)));
  });

  CheckOptions o = link_options(params.esn0_db, 2);
  o.required = finished_frames(channel.carrier(0), n.rate);
  CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, name, r);

  uint32_t long_header = 0;
  for (const FrameRecord &f : channel.carrier(0).frames())
    if (f.index == kLongIndex) long_header = f.header;
  bool delivered = false;
  for (const OutFrame &f : board.frames(0))
    delivered |= f.closed && !f.truncated && f.first.header == long_header;
  if (!delivered) bench.error(format("the frame of length field %ld (frame %ld) was not delivered whole", kLongLength, kLongIndex));
  if (o.required <= size_t(kLongIndex)) bench.error("test setup: the long frame had not finished when the run ended");

  bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_FREQ_OFFSET));
  const uint32_t main_tap = bench.read(SIR_RF_LOOP_ADDR(0u, SIR_RF_EQ_MAIN));
  std::printf("  end of the run in %s: EQ_MAIN %u\n", state_name(state), main_tap);
  if (state != kFrameLock && state != kTrack) bench.error(std::string("carrier in ") + state_name(state) + " at the end");
  if (main_tap != 3) bench.error(format("EQ_MAIN reads %ld at the end, the centre tap is 3", main_tap));
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Implementation loss at roll-off 0.05
// ----------------------------------------------------------------------------
// The smoke check of top_impl_loss_qpsk and top_impl_loss_8psk (50 Msym/s,
// 1% offset, +100 ppm, Es/N0 at BER 1e-3), with the narrowest roll-off.
void run_loss(const std::string &name, int modulation, int frames) {
  Narrow n;
  n.modulation = modulation;
  n.offset = 0.01;
  n.clock_ppm = 100;
  n.lengths.assign(size_t(frames), 0);
  n.seed = 1620 + uint64_t(modulation);
  const double esn0 = sir::ber_table().esn0_at(modulation, 1e-3);
  ChannelParams params;
  params.carriers.push_back(carrier_for(n));
  params.esn0_db = esn0;
  params.seed = 1623;
  sir::Channel channel(params);
  const CarrierParams &c = params.carriers[0];
  const uint64_t clocks = frame_clocks(c, frames) + drain_clocks(n.rate);
  Bench bench(name, kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));
  bench.run(clocks - bench.cycle());

  CheckOptions o = link_options(esn0, frames - 3);
  o.loss_db = 0.4;
  o.required = finished_frames(channel.carrier(0), n.rate);
  CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, name, r);
  if (r.bits > 0 && r.bit_errors > 0) {
    // missed only when even the BER two standard deviations low shows more loss
    const double ber = double(r.bit_errors) / double(r.bits);
    const double low = ber * std::max(0.0, 1 - 2 / std::sqrt(double(r.bit_errors)));
    const double loss = esn0 - sir::ber_table().esn0_at(modulation, ber);
    const double least = esn0 - sir::ber_table().esn0_at(modulation, std::max(low, 1e-9));
    std::printf("  result: BER %.3e at Es/N0 %.2f dB, loss %.2f dB, at least %.2f dB\n", ber, esn0, loss, least);
    const sir::LossEstimate e = sir::estimate_loss(modulation, esn0, r.frame_bits, r.frame_errors, 1.96);
    std::printf("  smoke check on one seed: %ld errors in %ld bits, sigma %.3f dB\n", e.errors, e.bits, e.sigma_db);
    if (least > 0.4) bench.error(format("implementation loss above 0.4 dB: %.2f dB measured", loss));
  } else if (r.bits > 0) {
    bench.error("no bit error in " + std::to_string(r.bits) + " bits, so no loss can be measured");
  }
  bench.expect_no_errors();
}

Register loss_qpsk("top_impl_loss_qpsk_rolloff_0p05",
                   [] { run_loss("top_impl_loss_qpsk_rolloff_0p05", sir::kQpsk, 40); });
Register loss_8psk("top_impl_loss_8psk_rolloff_0p05",
                   [] { run_loss("top_impl_loss_8psk_rolloff_0p05", sir::k8psk, 30); });

}  // namespace
}  // namespace tb
