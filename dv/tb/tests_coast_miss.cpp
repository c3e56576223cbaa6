// ============================================================================
// tests_coast_miss.cpp : frames coasted over a missed SOF
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <random>
#include <set>
#include <sstream>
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
constexpr uint64_t kStatusPoll = 64;

// ----------------------------------------------------------------------------
// Streams of random frames
// ----------------------------------------------------------------------------
// Numbered frames at roll-off 0.35, each with a modulation drawn from
// modulations and a length field of 0 or 1 with or without pilots
CarrierParams random_stream(int frames, uint64_t seed, const std::vector<int> &modulations) {
  CarrierParams c = qpsk_stream(frames, kRate, 31.25e6, 0.001, 0.3 + 0.41 * double(seed % 13), seed);
  std::mt19937_64 draw(seed * 977 + 5);
  for (sir::FrameSpec &f : c.frames) {
    f.fields.modulation = modulations[size_t(draw() % modulations.size())];
    f.fields.length = int(draw() % 2);
    f.fields.pilots = draw() % 2 != 0;
  }
  c.default_frame = c.frames.back();
  return c;
}

const char *modulation_name(int modulation) {
  return modulation == sir::k8psk ? "8PSK" : modulation == sir::kQpsk ? "QPSK" : "pi/2-BPSK";
}

std::string frame_name(const sir::HeaderFields &f) {
  return format("%s L %d%s", modulation_name(f.modulation), f.length, f.pilots ? " with pilots" : "");
}

const FrameRecord *sent_frame(sir::CarrierSource &source, int index) {
  for (const FrameRecord &r : source.frames())
    if (r.index == index) return &r;
  return nullptr;
}

std::string frames_line(const Scoreboard &board, sir::CarrierSource &source) {
  std::string line;
  for (const OutFrame &f : board.frames(0)) {
    const int n = frame_of(source.frames(), f.first.header);
    line += n < 0 ? format(" 0x%05x", f.first.header) : format(" %d", n);
    line += format("@%llu(%zu%s%s%s%s)", (unsigned long long)f.first_cycle, f.beats.size(), f.closed ? "" : " open",
                   f.slip ? " slip" : "", f.lock_lost ? " lostlock" : "", f.sat ? " sat" : "");
  }
  return line.empty() ? " none" : line;
}

// Wrong LLR signs of one delivered frame against the model, with the first
// and last data symbol that carries one
struct Signs {
  long bits = 0;
  long wrong = 0;
  long bound = 0;
  long first = -1;
  long last = -1;
};

// Up to data symbol symbols, or over the whole frame when it is negative
Signs compare_signs(const FrameRecord &sent, const OutFrame &frame, long symbols = -1) {
  Signs s;
  const sir::ExpectedFrame e = sir::predict(sent);
  if (!e.bits) return s;
  const long per_symbol = sir::bits_per_symbol(e.fields.modulation);
  s.bits = std::min<long>(long(frame.llrs.size()), long(e.bits->size()));
  if (symbols >= 0) s.bits = std::min(s.bits, symbols * per_symbol);
  for (long i = 0; i < s.bits; ++i)
    if (sir::llr_bit(frame.llrs[size_t(i)]) != (*e.bits)[size_t(i)]) {
      ++s.wrong;
      if (s.first < 0) s.first = i / per_symbol;
      s.last = i / per_symbol;
    }
  s.bound = sir::error_bound(e.fields.modulation, kEsN0, kLinkLoss, s.bits);
  return s;
}

// Every frame of part that has finished must be delivered with its data
// right. The first of them may carry the slip and lost-lock flags of the
// disturbance before it, and no other flag is allowed. A frame listed in cut
// is compared only up to data symbol cut_at, where the next disturbance
// starts, and its flags are not checked.
void check_after(Bench &bench, const Scoreboard &board, const SentFrames &part, const std::string &where,
                 const std::set<int> &cut = {}, long cut_at = 0) {
  SentFrames whole;
  for (size_t n = 0; n < part.frames.size(); ++n)
    if (!cut.count(part.frames[n].index)) {
      whole.frames.push_back(part.frames[n]);
      if (n < part.finished) whole.finished = whole.frames.size();
    }
  CheckOptions o = link_options(kEsN0, 0);
  o.clean_flags = false;
  if (!whole.frames.empty()) check_delivered(bench, board, 0, whole, o);
  for (size_t n = 0; n < part.frames.size(); ++n) {
    const FrameRecord &r = part.frames[n];
    const OutFrame *f = delivered(board, 0, r);
    if (!f) {
      if (n < part.finished)
        bench.error(format("frame %d (%s), %s, was not delivered", r.index, frame_name(r.spec.fields).c_str(),
                           where.c_str()));
      continue;
    }
    const bool cut_here = cut.count(r.index) != 0;
    const Signs s = compare_signs(r, *f, cut_here ? cut_at : -1);
    if (s.wrong > s.bound)
      bench.error(format("frame %d (%s), %s, delivered with %ld of %ld LLR signs wrong (bound %ld), data symbols %ld "
                         "to %ld",
                         r.index, frame_name(r.spec.fields).c_str(), where.c_str(), s.wrong, s.bits, s.bound, s.first,
                         s.last));
    if (!cut_here && (f->sat || f->eq_range || (n > 0 && (f->slip || f->lock_lost))))
      bench.error(format("frame %d, %s, carries sat %d, slip %d, lost lock %d, equalizer range %d", r.index,
                         where.c_str(), int(f->sat), int(f->slip), int(f->lock_lost), int(f->eq_range)));
  }
}

// frames with index in [first, last]
SentFrames frames_between(sir::CarrierSource &source, int first, int last) {
  SentFrames out;
  const double margin = latency_symbols(kRate);
  for (const FrameRecord &r : source.frames()) {
    if (r.index < first || r.index > last) continue;
    out.frames.push_back(r);
    if (double(r.first_symbol + sir::frame_symbols(r.spec.fields)) + margin < source.symbol_time())
      out.finished = out.frames.size();
  }
  return out;
}

// ----------------------------------------------------------------------------
// Watched run
// ----------------------------------------------------------------------------
// Runs the carrier to the end, reading its state every kPollClocks up to
// the first disturbance and, with status, its state and header status every
// kStatusPoll from there. The carrier must be in track at each disturbance and never
// leave lock after the first. A confirmed header that was never sent and a
// delivered frame that was never sent are errors.
struct Watched {
  StateLog trail;
  std::vector<uint32_t> missed;  // SOF_MISS over each disturbance, to the next one or the end
  std::vector<uint32_t> failed;  // HDR_FAIL in the same spans
};

Watched run_watched(Bench &bench, sir::Channel &channel, const Scoreboard &board, const CarrierSettings &s,
                    const std::vector<uint64_t> &disturbances, uint64_t end, bool status) {
  Watched w;
  bench.set_channel(&channel);
  bring_up(bench, s);
  std::set<uint32_t> shown;
  bool wrong = false;
  auto poll = [&](uint64_t until, uint64_t period, bool status) {
    while (bench.cycle() < until) {
      bench.run(std::min(period, until - bench.cycle()));
      w.trail.add(bench.cycle(), state_of(bench, 0));
      if (!status) continue;
      const HeaderStatus h = read_header_status(bench, 0);
      if (h.result != kResultDecoded || shown.count(h.raw)) continue;
      shown.insert(h.raw);
      if (frame_of(channel.carrier(0).frames(), h.header) >= 0) continue;
      std::printf("  clock %llu: HDR_STATUS %s, never sent\n", (unsigned long long)bench.cycle(), describe(h).c_str());
      if (!h.confirmed || wrong) continue;
      wrong = true;
      bench.error(format("HDR_STATUS shows a header never sent as confirmed, ") + describe(h) +
                  format(" at clock %llu", (unsigned long long)bench.cycle()));
    }
  };

  uint32_t missed = 0, failed = 0;
  for (size_t n = 0; n < disturbances.size(); ++n) {
    poll(disturbances[n], n && status ? kStatusPoll : kPollClocks, n && status);
    if (w.trail.last() != kTrack)
      bench.error(format("carrier in %s at disturbance %zu (clock %llu), track expected", state_name(w.trail.last()), n,
                         (unsigned long long)disturbances[n]));
    const uint32_t m = read_counter(bench, 0, Counter::kSofMiss), f = read_counter(bench, 0, Counter::kHeaderFail);
    if (n) {
      w.missed.push_back(m - missed);
      w.failed.push_back(f - failed);
    }
    missed = m;
    failed = f;
  }
  poll(end, status ? kStatusPoll : kPollClocks, status);
  w.missed.push_back(read_counter(bench, 0, Counter::kSofMiss) - missed);
  w.failed.push_back(read_counter(bench, 0, Counter::kHeaderFail) - failed);

  const uint64_t from = disturbances.front();
  std::printf("  states:%s\n", w.trail.describe(from).c_str());
  const uint32_t left = w.trail.left_lock(from);
  if (left != 8)
    bench.error(format("the carrier left lock after the first disturbance, read in %s at clock %llu", state_name(left),
                       (unsigned long long)w.trail.first(left, from)));
  if (bench.read(SIR_RF_CAR_ADDR(0u, SIR_RF_STICKY)) & SIR_RF_EVT_LOL_MASK) bench.error("LOL sticky bit set");
  for (const OutFrame &f : board.frames(0))
    if (frame_of(channel.carrier(0).frames(), f.first.header) < 0)
      bench.error(format("frame with header 0x%05x, never sent, delivered at clock %llu (%zu beats%s)", f.first.header,
                         (unsigned long long)f.first_cycle, f.beats.size(), f.closed ? "" : ", open"));
  std::printf("  frames on the stream (index or header@clock(beats)):%s\n",
              frames_line(board, channel.carrier(0)).c_str());
  return w;
}

// ============================================================================
// Header coasted over an absent carrier
// ============================================================================
// One carrier at 50 Msym/s, 20 dB, random pi/2-BPSK, QPSK and 8PSK frames,
// the timers of the test plan, in track. Every outage removes the
// signal for 352 symbols from data symbol 801 of a frame of L 0, over the SOF
// and header of the next frame (L 1 with pilots), and the signal comes back
// with a new phase. The missed SOF is coasted with a header sliced from noise,
// which must never become a frame. Lock must be kept, and every frame from
// the one after the outage frame on must be delivered right.
constexpr int kFirstOutage = 8;
constexpr int kOutageSpacing = 3;
constexpr int kOutageData = 801;
constexpr long kOutageSymbols = 352;

struct AbsentCase {
  uint64_t seed = 0;
  int outages = 0;
};

std::vector<int> outage_frames(const AbsentCase &t) {
  std::vector<int> frames;
  for (int n = 0; n < t.outages; ++n) frames.push_back(kFirstOutage + kOutageSpacing * n);
  return frames;
}

std::string run_absent(const AbsentCase &t) {
  const std::vector<int> outages = outage_frames(t);
  const int frames = outages.back() + kOutageSpacing + 1;
  ChannelParams params;
  params.carriers.push_back(random_stream(frames, t.seed, {sir::kBpsk, sir::kQpsk, sir::k8psk}));
  CarrierParams &c = params.carriers[0];
  for (int n : outages) {
    c.frames[size_t(n - 1)].fields.length = 0;
    c.frames[size_t(n)].fields.length = 1;
    c.frames[size_t(n)].fields.pilots = true;
  }
  c.default_frame = c.frames.back();
  std::vector<uint64_t> gone;
  for (int n : outages) {
    const long symbol = data_start(c, n - 1) + kOutageData;
    c.absent.push_back({symbol_seconds(c, double(symbol)), symbol_seconds(c, double(kOutageSymbols))});
    gone.push_back(symbol_clock(c, double(symbol)));
    std::printf("  outage over frame %d (%s) after frame %d (%s), symbols %ld to %ld, back %ld symbols after its SOF\n",
                n, frame_name(c.frames[size_t(n)].fields).c_str(), n - 1,
                frame_name(c.frames[size_t(n - 1)].fields).c_str(), symbol, symbol + kOutageSymbols - 1,
                symbol + kOutageSymbols - frame_start(c, n));
  }
  params.esn0_db = kEsN0;
  params.seed = t.seed * 11 + 3;
  sir::Channel channel(params);

  const uint64_t end = symbol_clock(c, double(frame_start(c, frames))) + 20000;
  Bench bench(format("top_coast_absent_carrier seed %llu", (unsigned long long)t.seed), kRandSeed, end + 40000);
  Scoreboard board(bench);
  const Watched w = run_watched(bench, channel, board, settings_for(c), gone, end, true);
  for (size_t n = 0; n < outages.size(); ++n) {
    std::printf("  outage over frame %d: SOF_MISS +%u, HDR_FAIL +%u\n", outages[n], w.missed[n], w.failed[n]);
    if (!w.missed[n]) bench.error(format("no SOF_MISS over the outage at frame %d", outages[n]));
  }

  std::set<int> cut;
  for (int n : outages) cut.insert(n - 1);
  for (size_t n = 0; n < outages.size(); ++n) {
    const int last = n + 1 < outages.size() ? outages[n + 1] - 1 : 1 << 20;
    check_after(bench, board, frames_between(channel.carrier(0), outages[n] + 1, last),
                format("after the outage over frame %d", outages[n]), cut, kOutageData);
  }
  for (int n : outages) expect_frame_at(channel.carrier(0), n, data_start(c, n - 1) + sir::kBlockLen);
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
  return "pass";
}

// Seeds whose header coasted over the absent carrier decoded on the design
// named in the file, one line each: seed, outages and a note
std::vector<AbsentCase> absent_cases() {
  const char *root = std::getenv("SIR_ROOT");
  const std::string path = std::string(root ? root : ".") + "/dv/tests/cases/coast_absent_carrier_seeds.txt";
  std::ifstream file(path);
  if (!file) throw TestFailure("test setup: no case file " + path);
  std::vector<AbsentCase> cases;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    AbsentCase t;
    if (!(fields >> t.seed >> t.outages) || t.outages < 1)
      throw TestFailure("test setup: unparsed line in " + path + ": " + line);
    cases.push_back(t);
  }
  if (cases.empty()) throw TestFailure("test setup: no case in " + path);
  return cases;
}

void run_absent_cases(const std::vector<AbsentCase> &cases) {
  std::vector<std::string> names;
  std::vector<std::function<std::string()>> jobs;
  for (const AbsentCase &t : cases) {
    names.push_back(format("seed %llu, %d outage%s", (unsigned long long)t.seed, t.outages, t.outages > 1 ? "s" : ""));
    jobs.push_back([t] { return run_absent(t); });
  }
  run_cases(names, jobs);
}

Register absent_carrier("top_coast_absent_carrier", [] { run_absent_cases(absent_cases()); });

constexpr uint64_t kSweepSeed = 6101;
constexpr int kSweepSeeds = 40;
constexpr int kSweepOutages = 5;

Register absent_carrier_sweep(
    "top_coast_absent_carrier_sweep",
    [] {
      std::vector<AbsentCase> cases;
      for (int n = 0; n < kSweepSeeds; ++n) cases.push_back({kSweepSeed + uint64_t(n), kSweepOutages});
      run_absent_cases(cases);
    },
    true);

// ============================================================================
// 8PSK frames coasted behind faded SOFs
// ============================================================================
// One carrier at 50 Msym/s, 20 dB and 200 LSB rms, random 8PSK frames, in
// track. The 32 SOF symbols of five frames, three frames apart, are 25 dB
// down, and their headers and data keep their level. A coasted frame must be
// delivered with the data that was sent or not be delivered, and every other
// frame from the first faded one on must be delivered right.
constexpr int kFirstFade = 5;
constexpr int kFadeSpacing = 3;
constexpr int kFades = 5;
constexpr double kFadeDb = -25;
constexpr double kFadeRms = 200;

std::string run_faded(uint64_t seed) {
  const int frames = kFirstFade + kFadeSpacing * kFades;
  ChannelParams params;
  params.carriers.push_back(random_stream(frames, seed, {sir::k8psk}));
  CarrierParams &c = params.carriers[0];
  std::vector<int> faded;
  for (int n = 0; n < kFades; ++n) {
    const int frame = kFirstFade + kFadeSpacing * n;
    faded.push_back(frame);
    c.fades.push_back({symbol_seconds(c, double(frame_start(c, frame))), symbol_seconds(c, sir::kSofLen), kFadeDb});
  }
  params.esn0_db = kEsN0;
  params.total_rms = kFadeRms;
  params.seed = seed * 13 + 7;
  sir::Channel channel(params);

  std::vector<uint64_t> fades;
  for (int n : faded) fades.push_back(symbol_clock(c, double(frame_start(c, n))));
  const uint64_t end = symbol_clock(c, double(frame_start(c, frames))) + 20000;
  Bench bench(format("top_coast_faded_sof_8psk seed %llu", (unsigned long long)seed), kRandSeed, end + 40000);
  Scoreboard board(bench);
  const Watched w = run_watched(bench, channel, board, settings_for(c), fades, end, false);
  uint32_t missed = 0;
  for (uint32_t m : w.missed) missed += m;
  std::printf("  SOF_MISS +%u over the %d faded SOFs\n", missed, kFades);
  if (!missed) throw TestFailure("test setup: no faded SOF was missed, no frame was coasted");

  // coasted frames right or not delivered
  for (int n : faded) {
    const FrameRecord *r = sent_frame(channel.carrier(0), n);
    if (!r) throw TestFailure(format("test setup: frame %d never sent", n));
    const OutFrame *f = delivered(board, 0, *r);
    if (!f) {
      std::printf("  frame %d (%s) behind a faded SOF: not delivered\n", n, frame_name(r->spec.fields).c_str());
      continue;
    }
    const Signs s = compare_signs(*r, *f);
    std::printf("  frame %d (%s) behind a faded SOF: %ld of %ld LLR signs wrong (bound %ld)%s%s\n", n,
                frame_name(r->spec.fields).c_str(), s.wrong, s.bits, s.bound, f->slip ? ", slip" : "",
                f->lock_lost ? ", lostlock" : "");
    if (s.wrong > s.bound)
      bench.error(format("frame %d (%s) coasted behind a faded SOF delivered with %ld of %ld LLR signs wrong (bound "
                         "%ld), data symbols %ld to %ld, slip %d, lostlock %d",
                         n, frame_name(r->spec.fields).c_str(), s.wrong, s.bits, s.bound, s.first, s.last,
                         int(f->slip), int(f->lock_lost)));
  }

  // the frames between them delivered right
  for (size_t k = 0; k < faded.size(); ++k) {
    const int last = k + 1 < faded.size() ? faded[k + 1] - 1 : 1 << 20;
    check_after(bench, board, frames_between(channel.carrier(0), faded[k] + 1, last),
                format("after the faded SOF of frame %d", faded[k]));
  }
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
  return "pass";
}

void run_faded_seeds(uint64_t first, int count) {
  std::vector<std::string> names;
  std::vector<std::function<std::string()>> jobs;
  for (int n = 0; n < count; ++n) {
    const uint64_t seed = first + uint64_t(n);
    names.push_back(format("seed %llu", (unsigned long long)seed));
    jobs.push_back([seed] { return run_faded(seed); });
  }
  run_cases(names, jobs);
}

constexpr uint64_t kFadedSeed = 6201;
constexpr int kFadedSeeds = 8;

Register faded_sof_8psk("top_coast_faded_sof_8psk", [] { run_faded_seeds(kFadedSeed, kFadedSeeds); });

// ============================================================================
// Short outage over an SOF, back with a new phase
// ============================================================================
// One carrier at 50 Msym/s, 20 dB, random QPSK and 8PSK frames, the timers
// of the test plan, in track. Every third frame from frame 5 loses its SOF to
// an outage that starts 10 to 40 symbols ahead of it and ends between the
// SOF's last symbol and header symbol 3, and the carrier returns with a phase
// step of 180 degrees, 25 to 45 degrees, 90 degrees or none, in that order.
// The frame behind the outage and the one ahead of it share their length and
// pilot flag, so the coasted header can pass the rule of a coasted frame. A
// coasted frame must be delivered with the data that was sent or not be
// delivered. Lock must be kept, and every frame after it must be delivered
// right.
constexpr int kFirstShort = 5;
constexpr int kShortSpacing = 3;
constexpr int kShortOutages = 8;
constexpr long kCutMargin = 8;  // data symbols kept clear of the outage's filter span
constexpr double kRadian = 3.14159265358979323846 / 180;

struct ShortOutage {
  int frame = 0;
  long before = 0;  // outage symbols ahead of the SOF
  long header = 0;  // header symbols lost
  double step = 0;  // degrees
};

std::string run_short(uint64_t seed) {
  const int frames = kFirstShort + kShortSpacing * kShortOutages;
  ChannelParams params;
  params.carriers.push_back(random_stream(frames, seed, {sir::kQpsk, sir::k8psk}));
  CarrierParams &c = params.carriers[0];
  std::mt19937_64 draw(seed * 389 + 17);
  std::vector<ShortOutage> outages;
  for (int k = 0; k < kShortOutages; ++k) {
    ShortOutage o;
    o.frame = kFirstShort + kShortSpacing * k;
    o.before = 10 + long(draw() % 31);
    o.header = long(draw() % 4);
    const double steps[] = {180, 25 + double(draw() % 21), 90, 0};
    o.step = steps[k % 4];
    outages.push_back(o);

    // same grid on both sides of the outage
    sir::HeaderFields &ahead = c.frames[size_t(o.frame - 1)].fields;
    sir::HeaderFields &behind = c.frames[size_t(o.frame)].fields;
    ahead.length = k % 2;
    ahead.pilots = k % 4 == 3;
    behind.length = ahead.length;
    behind.pilots = ahead.pilots;
  }
  c.default_frame = c.frames.back();

  std::vector<uint64_t> starts;
  for (const ShortOutage &o : outages) {
    const long first = frame_start(c, o.frame) - o.before;
    const long symbols = o.before + sir::kSofLen + o.header;
    c.absent.push_back({symbol_seconds(c, double(first)), symbol_seconds(c, double(symbols))});
    c.return_phase.push_back(o.step * kRadian);
    starts.push_back(symbol_clock(c, double(first)));
    std::printf("  outage over the SOF of frame %d (%s), symbols %ld to %ld, %ld header symbols lost, phase step %.0f "
                "degrees\n",
                o.frame, frame_name(c.frames[size_t(o.frame)].fields).c_str(), first, first + symbols - 1, o.header,
                o.step);
  }
  params.esn0_db = kEsN0;
  params.seed = seed * 7 + 29;
  sir::Channel channel(params);

  const uint64_t end = symbol_clock(c, double(frame_start(c, frames))) + 20000;
  Bench bench(format("top_coast_short_outage_new_phase seed %llu", (unsigned long long)seed), kRandSeed,
              end + 40000);
  Scoreboard board(bench);
  const Watched w = run_watched(bench, channel, board, settings_for(c), starts, end, true);
  for (size_t k = 0; k < outages.size(); ++k)
    std::printf("  outage over frame %d: SOF_MISS +%u, HDR_FAIL +%u\n", outages[k].frame, w.missed[k], w.failed[k]);

  // coasted frames right or not delivered
  for (const ShortOutage &o : outages) {
    const FrameRecord *r = sent_frame(channel.carrier(0), o.frame);
    if (!r) throw TestFailure(format("test setup: frame %d never sent", o.frame));
    const OutFrame *f = delivered(board, 0, *r);
    if (!f) {
      std::printf("  frame %d (%s), phase step %.0f degrees: not delivered\n", o.frame,
                  frame_name(r->spec.fields).c_str(), o.step);
      continue;
    }
    const Signs s = compare_signs(*r, *f);
    std::printf("  frame %d (%s), phase step %.0f degrees: %ld of %ld LLR signs wrong (bound %ld)%s%s\n", o.frame,
                frame_name(r->spec.fields).c_str(), o.step, s.wrong, s.bits, s.bound, f->slip ? ", slip" : "",
                f->lock_lost ? ", lostlock" : "");
    if (s.wrong > s.bound)
      bench.error(format("frame %d (%s) coasted over a short outage, back with a phase step of %.0f degrees, "
                         "delivered with %ld of %ld LLR signs wrong (bound %ld), data symbols %ld to %ld, slip %d",
                         o.frame, frame_name(r->spec.fields).c_str(), o.step, s.wrong, s.bits, s.bound, s.first,
                         s.last, int(f->slip)));
  }

  // later frames right up to the next outage
  for (size_t k = 0; k < outages.size(); ++k) {
    const bool next = k + 1 < outages.size();
    const int last = next ? outages[k + 1].frame - 1 : 1 << 20;
    std::set<int> cut;
    long cut_at = 0;
    if (next) {
      const sir::HeaderFields &f = c.frames[size_t(last)].fields;
      cut.insert(last);
      cut_at = (f.length + 1) * long(sir::kBlockLen) - outages[k + 1].before - kCutMargin;
    }
    check_after(bench, board, frames_between(channel.carrier(0), outages[k].frame + 1, last),
                format("after the outage over frame %d (phase step %.0f degrees)", outages[k].frame, outages[k].step),
                cut, cut_at);
  }
  for (const ShortOutage &o : outages) expect_frame_at(channel.carrier(0), o.frame, frame_start(c, o.frame));
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
  return "pass";
}

void run_short_seeds(uint64_t first, int count) {
  std::vector<std::string> names;
  std::vector<std::function<std::string()>> jobs;
  for (int n = 0; n < count; ++n) {
    const uint64_t seed = first + uint64_t(n);
    names.push_back(format("seed %llu", (unsigned long long)seed));
    jobs.push_back([seed] { return run_short(seed); });
  }
  run_cases(names, jobs);
}

constexpr uint64_t kShortSeed = 6301;
constexpr int kShortSeeds = 3;

Register short_outage_new_phase("top_coast_short_outage_new_phase", [] { run_short_seeds(kShortSeed, kShortSeeds); });

}  // namespace
}  // namespace tb
