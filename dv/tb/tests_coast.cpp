// ============================================================================
// tests_coast.cpp : coasted headers inside a longer lost frame
// ============================================================================
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <functional>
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
using sir::cplx;
using sir::FrameRecord;

constexpr double kRate = 50e6;
constexpr double kEsN0 = 20;
constexpr double kBurstSeconds = 2125 / sir::kSampleRate;
constexpr uint64_t kStatusPoll = 64;
constexpr int kMissLimit = 3;

// ----------------------------------------------------------------------------
// Stream and positions
// ----------------------------------------------------------------------------
// QPSK and 8PSK frames of one block in turn. Frame H is QPSK with four
// blocks and no pilots, and it follows kLostGap filler symbols. The grid of
// the last decoded length puts H's SOF at the start of the filler, so the
// lost frame spans 4,260 symbols from there, a legal frame of four blocks
// with pilots, and H + 1 starts at its legal end. The flywheel's first window
// after the lost header falls 1,092 symbols after the grid position, on data
// symbols 928 to 995 of H's first block.
constexpr int kFrames = 12;
constexpr int kLost = 6;
constexpr int kLostLength = 3;
constexpr int kLostGap = 32 * kLostLength;
constexpr long kBurstLead = 40;  // burst start before the grid position of frame H

// The coasted SOF sends SOF symbol n inverted for a few n, so that its
// correlation stays far below the threshold while each pass of the
// estimate still sees a positive real correlation at the carrier's phase.
constexpr int kSofSignsLow = 9;    // lag-1 sum of the signs, bounds
constexpr int kSofSignsHigh = 13;
constexpr double kWindowRatio = 6;  // noiseless M / E allowed in the window, threshold 12

struct Coast {
  const char *name;
  int length;           // length field of the planted header
  bool pilots;
  int errors;           // header symbols sent inverted
  uint64_t seed;
};

long grid_start(const CarrierParams &c) { return frame_start(c, kLost) - kLostGap; }
long coast_sof(const CarrierParams &c) { return grid_start(c) + sir::frame_symbols(c.frames[size_t(kLost - 1)].fields); }

int sof_bit(int n) { return int((sir::kSofWord >> (31 - n)) & 1); }

// ----------------------------------------------------------------------------
// Planted SOF and header
// ----------------------------------------------------------------------------
struct Plant {
  uint32_t header = 0;
  uint64_t word = 0;         // 36 bits as sliced, bit i is c_i
  std::vector<int> errors;   // header symbols sent inverted
  uint32_t inverted = 0;     // SOF symbols sent inverted, bit n for symbol n
  int lag_sum = 0;
  std::vector<int> copies;   // sof_copies of frame H
};

struct SofSigns {
  uint32_t inverted = 0;
  int lag_sum = 0;
};

// Sign patterns with at most one inverted symbol in every block of four,
// no three ones in a row among the sent bits, and a lag-1 sum in bounds, so
// that the blocks of 4 and 16 all have positive sums
std::vector<SofSigns> sof_sign_patterns() {
  std::vector<SofSigns> out;
  int choice[8] = {0};
  for (;;) {
    uint32_t inverted = 0;
    for (int k = 0; k < 8; ++k)
      if (choice[k]) inverted |= 1u << (4 * k + choice[k] - 1);
    int lag_sum = 0, run = 0;
    bool fits = true;
    for (int n = 0; n < 32 && fits; ++n) {
      const int a = (inverted >> n) & 1 ? -1 : 1;
      const int before = n ? ((inverted >> (n - 1)) & 1 ? -1 : 1) : 0;
      lag_sum += a * before;
      run = (sof_bit(n) ^ int((inverted >> n) & 1)) ? run + 1 : 0;
      if (run >= 3) fits = false;
    }
    if (fits && lag_sum >= kSofSignsLow && lag_sum <= kSofSignsHigh) out.push_back({inverted, lag_sum});
    int k = 0;
    while (k < 8 && ++choice[k] == 5) choice[k++] = 0;
    if (k == 8) break;
  }
  return out;
}

// Splits bits, which start one symbol before the coasted SOF, into SOF
// copies of one to three symbols (the prefixes 0, 01 and 011 of the SOF
// word), each overwriting the tail of the one before. False when a one has
// no zero ahead of it in reach.
bool split_copies(const std::vector<int> &bits, int first, std::vector<int> *copies) {
  copies->clear();
  size_t p = 0;
  while (p < bits.size()) {
    if (bits[p]) return false;
    size_t length = 1;
    if (p + 1 < bits.size() && bits[p + 1]) length = 2;
    if (length == 2 && p + 2 < bits.size() && bits[p + 2]) length = 3;
    if (length == 3 && p + 3 < bits.size() && bits[p + 3]) return false;
    copies->push_back(first + int(p));
    p += length;
  }
  // single zeros to the end of the block stop the tail of the last copy
  for (int q = first + int(bits.size()); q < sir::kBlockLen; ++q) copies->push_back(q);
  return true;
}

// Error positions tried in turn, spread over the header
const int kErrorPlaces[] = {5, 17, 29, 11, 23, 33, 2, 14, 26, 8, 20, 32};

// The first header never sent (code unlike the low bits of the stream ID)
// with the given length and pilot flag, errors and SOF signs that the copies
// can send
Plant make_plant(const Coast &t, int first_copy) {
  static const std::vector<SofSigns> signs = sof_sign_patterns();
  if (signs.empty()) throw TestFailure("test setup: no SOF sign pattern");
  const int places = int(sizeof kErrorPlaces / sizeof kErrorPlaces[0]);
  for (int modulation : {sir::kQpsk, sir::k8psk})
    for (int stream = 64; stream < 64 + 128; ++stream)
      for (int code = 0; code < 8; ++code) {
        if (code == ((stream & 127) & 7)) continue;
        sir::HeaderFields f;
        f.modulation = modulation;
        f.code = code;
        f.pilots = t.pilots;
        f.length = t.length;
        f.stream = stream & 127;
        const uint32_t header = sir::pack_header(f);
        const uint64_t word = sir::bch_encode(header);
        // error sets in the order of kErrorPlaces, first fit
        std::vector<int> pick(size_t(t.errors));
        for (int k = 0; k < t.errors; ++k) pick[size_t(k)] = k;
        for (;;) {
          uint64_t sent = word;
          for (int k : pick) sent ^= 1ULL << (35 - kErrorPlaces[k]);
          for (const SofSigns &s : signs) {
            std::vector<int> bits(1, 0);
            for (int n = 0; n < 32; ++n) bits.push_back(sof_bit(n) ^ int((s.inverted >> n) & 1));
            for (int n = 0; n < 36; ++n) bits.push_back(int((sent >> (35 - n)) & 1));
            Plant plant;
            if (!split_copies(bits, first_copy, &plant.copies)) continue;
            plant.header = header;
            plant.word = sent;
            for (int k : pick) plant.errors.push_back(kErrorPlaces[k]);
            plant.inverted = s.inverted;
            plant.lag_sum = s.lag_sum;
            return plant;
          }
          // next combination
          int k = t.errors - 1;
          while (k >= 0 && pick[size_t(k)] == places - t.errors + k) --k;
          if (k < 0) break;
          ++pick[size_t(k)];
          for (int j = k + 1; j < t.errors; ++j) pick[size_t(j)] = pick[size_t(j - 1)] + 1;
        }
      }
  throw TestFailure("test setup: no header that the SOF copies can send");
}

// ----------------------------------------------------------------------------
// Checks on the sent symbols
// ----------------------------------------------------------------------------
// Noiseless correlation of section 4 of the frame synchronizer
// specification with its last SOF symbol at peak, as M / E
double sof_ratio(const std::vector<cplx> &y, long peak) {
  cplx sum = 0;
  double energy = 0;
  for (int n = 1; n < 32; ++n) {
    const cplx d = y[size_t(peak - 31 + n)] * std::conj(y[size_t(peak - 32 + n)]);
    const int p = ((n + 1) % 2 ? -1 : 1) * (1 - 2 * sof_bit(n)) * (1 - 2 * sof_bit(n - 1));
    sum += double(p) * d;
    energy += std::norm(d);
  }
  return energy > 0 ? std::norm(sum) / energy : 0;
}

// The symbols of the coasted SOF and header as the channel sends them: the
// header decisions must give the planted word, which the model decodes to
// the planted header, and the window must stay far below the threshold
void check_plant(const CarrierParams &c, const Plant &plant) {
  sir::CarrierSource source(0, c);
  const long sof = coast_sof(c);
  while (long(source.symbols().size()) < sof + 200) source.next();
  const std::vector<cplx> &y = source.symbols();
  uint64_t word = 0;
  for (int n = 0; n < sir::kHdrLen; ++n) {
    int bit = 0;
    sir::slice(sir::kBpsk, y[size_t(sof + sir::kSofLen + n)], sir::kSofLen + n, &bit);
    word |= uint64_t(bit) << (35 - n);
  }
  uint32_t inverted = 0;
  for (int n = 0; n < sir::kSofLen; ++n) {
    int bit = 0;
    sir::slice(sir::kBpsk, y[size_t(sof + n)], n, &bit);
    if (bit != sof_bit(n)) inverted |= 1u << n;
  }
  const sir::HeaderDecode d = sir::bch_decode(word);
  if (word != plant.word || inverted != plant.inverted || !d.ok || d.header_bits != plant.header ||
      d.corrections != int(plant.errors.size()))
    throw TestFailure(format("test setup: coasted header sent as 0x%09llx, SOF signs 0x%08x, planned 0x%09llx and "
                             "0x%08x, decoded %d to 0x%05x with %d corrections",
                             (unsigned long long)word, inverted, (unsigned long long)plant.word, plant.inverted,
                             int(d.ok), d.header_bits, d.corrections));
  const long peak = sof + sir::kSofLen - 1;
  double worst = 0;
  for (long p = peak - 1; p <= peak + 1; ++p) worst = std::max(worst, sof_ratio(y, p));
  std::printf("  coasted SOF at symbol %ld, lag-1 sign sum %d, noiseless M/E in the window %.2f (true SOF %.2f)\n", sof,
              plant.lag_sum, worst, sof_ratio(y, frame_start(c, kLost) + sir::kSofLen - 1));
  if (worst > kWindowRatio)
    throw TestFailure(format("test setup: noiseless M/E %.2f in the coasted window, above %.1f", worst, kWindowRatio));
}

// ----------------------------------------------------------------------------
// Frames after the lost one
// ----------------------------------------------------------------------------
SentFrames frames_from(sir::CarrierSource &source, int first) {
  SentFrames out;
  const double margin = latency_symbols(kRate);
  for (const FrameRecord &r : source.frames()) {
    if (r.index < first) continue;
    out.frames.push_back(r);
    if (double(r.first_symbol + sir::frame_symbols(r.spec.fields)) + margin < source.symbol_time())
      out.finished = out.frames.size();
  }
  return out;
}

// The delivered frames of part on a scoreboard of their own, each finished
// one required and clean
void check_after(Bench &bench, const Scoreboard &all, const SentFrames &part) {
  auto saved = bench.sink().on_beat;
  Scoreboard board(bench);
  bench.sink().on_beat = saved;
  for (const OutFrame &f : all.frames(0))
    for (const FrameRecord &r : part.frames)
      if (f.closed && r.header == f.first.header) {
        for (const Beat &beat : f.beats) board.on_beat(beat);
        break;
      }
  CheckOptions o = link_options(kEsN0, int(part.finished));
  o.required = part.finished;
  o.clean_flags = true;
  for (size_t n = 0; n < part.finished; ++n)
    if (!delivered(all, 0, part.frames[n]))
      bench.error(format("frame %d, at a legal end of the lost frame or after it, was not delivered",
                         part.frames[n].index));
  const CarrierResult r = board.check_carrier(0, part.frames, o);
  std::printf("  frames %d to %d: %d checked, %ld bit errors in %ld bits (bound %ld)\n",
              part.frames.empty() ? -1 : part.frames.front().index, part.frames.empty() ? -1 : part.frames.back().index,
              r.frames_checked, r.bit_errors, r.bits, r.bound);
}

void print_frames(const Scoreboard &board, sir::CarrierSource &source) {
  std::string line;
  for (const OutFrame &f : board.frames(0)) {
    const int n = frame_of(source.frames(), f.first.header);
    line += n < 0 ? format(" 0x%05x", f.first.header) : format(" %d", n);
    line += format("@%llu(%zu%s%s%s)", (unsigned long long)f.first_cycle, f.beats.size(), f.closed ? "" : " open",
                   f.sat ? " sat" : "", f.lock_lost ? " lostlock" : "");
  }
  std::printf("  frames on the stream (index or header@clock(beats)):%s\n", line.empty() ? " none" : line.c_str());
}

// ----------------------------------------------------------------------------
// One run
// ----------------------------------------------------------------------------
struct Watch {
  uint64_t from = 0;        // HDR_STATUS read from this clock on
  uint64_t disturb = 0;     // the carrier must be in track here
  uint64_t end = 0;
};

struct Counts {
  uint32_t failed = 0;  // HDR_FAIL from the burst on
  uint32_t missed = 0;  // SOF_MISS from the burst on
};

// Runs the carrier to the end, reading its state, and its header status
// every kStatusPoll clocks from watch.from. Every failure goes to the bench.
Counts run_watched(Bench &bench, sir::Channel &channel, const CarrierSettings &s, const Watch &watch,
                 const Plant *plant) {
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, s);

  StateLog trail;
  std::set<uint32_t> shown;
  bool wrong = false;
  auto poll = [&](uint64_t until, uint64_t period) {
    while (bench.cycle() < until) {
      bench.run(std::min(period, until - bench.cycle()));
      trail.add(bench.cycle(), state_of(bench, 0));
      if (bench.cycle() < watch.from) continue;
      const HeaderStatus h = read_header_status(bench, 0);
      if (h.result != kResultDecoded) continue;
      if (!shown.count(h.raw)) std::printf("  clock %llu: HDR_STATUS %s\n", (unsigned long long)bench.cycle(), describe(h).c_str());
      shown.insert(h.raw);
      if (frame_of(channel.carrier(0).frames(), h.header) >= 0 || wrong) continue;
      wrong = true;
      const bool planted = plant && h.header == plant->header;
      bench.error(format("HDR_STATUS shows %s, never sent, ",
                         planted ? "the header planted in the lost frame's data" : "a header") +
                  describe(h) + format(" at clock %llu", (unsigned long long)bench.cycle()));
    }
  };
  poll(watch.from, kPollClocks);
  poll(watch.disturb, kStatusPoll);
  if (trail.last() != kTrack) bench.error(format("carrier in %s at the burst, track expected", state_name(trail.last())));
  const uint32_t failed = read_counter(bench, 0, Counter::kHeaderFail);
  const uint32_t missed = read_counter(bench, 0, Counter::kSofMiss);
  poll(watch.end, kStatusPoll);
  Counts counts;
  counts.failed = read_counter(bench, 0, Counter::kHeaderFail) - failed;
  counts.missed = read_counter(bench, 0, Counter::kSofMiss) - missed;
  std::printf("  burst at clock %llu; HDR_FAIL +%u, SOF_MISS +%u\n", (unsigned long long)watch.disturb, counts.failed,
              counts.missed);
  std::printf("  states:%s\n", trail.describe(watch.disturb).c_str());

  const uint32_t left = trail.left_lock(watch.disturb);
  if (left != 8) bench.error(format("the carrier left lock after the burst, read in %s", state_name(left)));
  if (bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_STICKY)) & SIR_RF_EVT_LOL_MASK) bench.error("LOL sticky bit set");
  for (const OutFrame &f : board.frames(0))
    if (frame_of(channel.carrier(0).frames(), f.first.header) < 0)
      bench.error(format("frame with header 0x%05x, never sent, delivered at clock %llu (%zu beats, sat %d)",
                         f.first.header, (unsigned long long)f.first_cycle, f.beats.size(), int(f.sat)));

  print_frames(board, channel.carrier(0));
  const SentFrames after = frames_from(channel.carrier(0), kLost + 1);
  if (after.finished < 3) throw TestFailure("test setup: fewer than three frames finished after the lost one");
  check_after(bench, board, after);
  print_carrier_status(bench, 0);
  return counts;
}

// ----------------------------------------------------------------------------
// Coasted header planted inside a longer lost frame
// ----------------------------------------------------------------------------
// One carrier at 50 Msym/s and 20 dB in track, MISS 3. A burst of 2,125
// full-scale samples with smp_sat on each starts 40 symbols before the grid
// position of frame H and covers its filler, SOF and header, so H's header
// is lost. The data symbols of H where the flywheel's first window and its
// coasted header fall carry an SOF with a few symbols inverted and a valid
// header codeword never sent, with errors or none. Lock and the frame grid
// must survive, no header never sent may be shown or delivered, and H + 1,
// at a legal end of the lost frame, and every later finished frame must be
// delivered clean.
std::string run_coast(const Coast &t) {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kFrames, kRate, 31.25e6, 0.001, 0.7 + 0.37 * double(t.seed % 17), t.seed));
  CarrierParams &c = params.carriers[0];
  for (size_t n = 0; n < c.frames.size(); ++n) c.frames[n].fields.modulation = n % 2 ? sir::k8psk : sir::kQpsk;
  sir::FrameSpec &lost = c.frames[size_t(kLost)];
  lost.fields.length = kLostLength;
  lost.gap_before = kLostGap;
  c.default_frame = c.frames.back();
  const int first_copy = int(coast_sof(c) - data_start(c, kLost)) - 1;
  const Plant plant = make_plant(t, first_copy);
  lost.sof_copies = plant.copies;
  std::string errors;
  for (int n : plant.errors) errors += format(" %d", n);
  std::printf("  planted header 0x%05x (length %d, pilots %d), word 0x%09llx, errors at header symbols:%s\n",
              plant.header, t.length, int(t.pilots), (unsigned long long)plant.word,
              errors.empty() ? " none" : errors.c_str());
  check_plant(c, plant);

  const long burst_symbol = grid_start(c) - kBurstLead;
  params.clips.push_back({symbol_seconds(c, double(burst_symbol)), kBurstSeconds});
  params.clip_flag_all = true;
  params.esn0_db = kEsN0;
  params.seed = t.seed * 7 + 1;
  sir::Channel channel(params);

  Watch watch;
  watch.from = symbol_clock(c, double(frame_start(c, kLost - 1)));
  watch.disturb = symbol_clock(c, double(burst_symbol));
  watch.end = symbol_clock(c, double(frame_start(c, kFrames))) + 20000;
  Bench bench(t.name, kRandSeed, watch.end + 40000);
  CarrierSettings s = settings_for(c);
  s.miss_limit = kMissLimit;
  run_watched(bench, channel, s, watch, &plant);
  expect_frame_at(channel.carrier(0), kLost, frame_start(c, kLost));
  expect_frame_at(channel.carrier(0), kLost + 1, grid_start(c) + 1092 + 1056 * kLostLength);
  bench.expect_no_errors();
  return "pass";
}

// (a) a header of two blocks, unlike the last decoded length
Register false_length("top_coast_false_length", [] {
  run_coast({"top_coast_false_length", 1, false, 0, 5301});
});

Register false_length_errors("top_coast_false_length_errors", [] {
  run_coast({"top_coast_false_length_errors", 1, false, 2, 5302});
});

// (b) a header of the last decoded length and pilot flag
Register same_length("top_coast_same_length", [] {
  run_coast({"top_coast_same_length", 0, false, 0, 5303});
});

Register same_length_errors("top_coast_same_length_errors", [] {
  run_coast({"top_coast_same_length_errors", 0, false, 3, 5304});
});

// Both headers with 0 to 3 errors and four seeds each, in child runs
Register coast_sweep(
    "top_coast_sweep",
    [] {
      std::vector<std::string> names;
      std::vector<std::function<std::string()>> jobs;
      for (int length : {1, 0})
        for (int errors = 0; errors <= 3; ++errors)
          for (uint64_t seed = 5311; seed < 5315; ++seed) {
            names.push_back(format("length %d, %d errors, seed %llu", length, errors, (unsigned long long)seed));
            jobs.push_back([=] { return run_coast({"top_coast_sweep", length, false, errors, seed}); });
          }
      run_cases(names, jobs);
    },
    true);

// ----------------------------------------------------------------------------
// Control: faded SOFs after a lost header in a stream of one length
// ----------------------------------------------------------------------------
// QPSK frames of one block, MISS 3, the burst over frame H's SOF and header
// as above, and the SOFs of H + 1 and H + 2 20 dB down, so that both windows
// miss. The lost frame has the last decoded length, so the coasted headers
// are the true headers of H + 1 and H + 2, and they must be accepted:
// SOF_MISS counts 3, lock is kept, and every finished frame from H + 1 on is
// delivered clean.
constexpr int kControlFaded = 2;
constexpr double kControlFade = -20;
constexpr uint64_t kControlSeed = 5321;

Register control("top_coast_true_header_control", [] {
  ChannelParams params;
  params.carriers.push_back(qpsk_stream(kFrames, kRate, 31.25e6, 0.001, 0.7, kControlSeed));
  CarrierParams &c = params.carriers[0];
  for (int n = kLost + 1; n <= kLost + kControlFaded; ++n)
    c.fades.push_back({symbol_seconds(c, double(frame_start(c, n))), symbol_seconds(c, sir::kSofLen), kControlFade});
  const long disturb_symbol = frame_start(c, kLost) - kBurstLead;
  params.clips.push_back({symbol_seconds(c, double(disturb_symbol)), kBurstSeconds});
  params.clip_flag_all = true;
  params.esn0_db = kEsN0;
  params.seed = kControlSeed * 7 + 1;
  sir::Channel channel(params);

  Watch watch;
  watch.from = symbol_clock(c, double(frame_start(c, kLost - 1)));
  watch.disturb = symbol_clock(c, double(disturb_symbol));
  watch.end = symbol_clock(c, double(frame_start(c, kFrames))) + 20000;
  Bench bench("top_coast_true_header_control", kRandSeed, watch.end + 40000);
  CarrierSettings s = settings_for(c);
  s.miss_limit = kMissLimit;
  const Counts counts = run_watched(bench, channel, s, watch, nullptr);
  if (counts.missed != uint32_t(1 + kControlFaded))
    bench.error(format("SOF_MISS +%u, %d expected: the lost SOF and each faded one", counts.missed, 1 + kControlFaded));
  expect_frame_at(channel.carrier(0), kLost, frame_start(c, kLost));
  bench.expect_no_errors();
});

}  // namespace
}  // namespace tb
