// ============================================================================
// tests.cpp : top-level tests
// ============================================================================
#include "tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>

#include "bench.h"
#include "header_status.h"
#include "link.h"
#include "regmap.h"
#include "scoreboard.h"
#include "settings.h"
#include "sir_channel.h"
#include "sir_demod_regs.h"
#include "sir_refmodel.h"

namespace tb {

std::vector<TestCase> &registry() {
  static std::vector<TestCase> tests;
  return tests;
}

namespace {

using sir::ChannelParams;
using sir::CarrierParams;
using sir::FrameRecord;
using sir::FrameSpec;

constexpr double kSlipPhaseNoise = 0.01;  // rad rms per symbol, set by the test plan

// ----------------------------------------------------------------------------
// Scenario helpers
// ----------------------------------------------------------------------------
struct Link {
  double rate = 50e6;
  double frequency = 31.25e6;
  int modulation = sir::kQpsk;
  bool pilots = false;
  bool alternate_pilots = false;  // odd frames have pilots and two blocks
  int length = 0;
  int rolloff = 3;
  double esn0_db = 13;
  double offset = 0.001;  // share of the symbol rate
  double clock_ppm = 0;
  int frames = 5;
  int min_frames = 3;
  uint64_t seed = 1;
};

double default_esn0(int modulation) { return modulation == sir::k8psk ? 18 : modulation == sir::kQpsk ? 13 : 10; }

CarrierParams carrier_for(const Link &link) {
  CarrierParams c;
  c.symbol_rate = link.rate;
  c.frequency = link.frequency;
  c.rolloff = link.rolloff;
  c.freq_offset = link.offset * link.rate;
  c.clock_ppm = link.clock_ppm;
  c.phase = 0.3 + 0.1 * double(link.seed % 17);
  c.seed = link.seed;
  for (int n = 0; n < link.frames; ++n) {
    FrameSpec f;
    f.fields.modulation = link.modulation;
    f.fields.pilots = link.alternate_pilots ? (n & 1) : link.pilots;
    f.fields.length = link.alternate_pilots ? (n & 1) : link.length;
    f.fields.code = n & 7;
    f.fields.stream = n & 127;
    c.frames.push_back(f);
  }
  c.default_frame = c.frames.back();
  c.number_streams = true;  // every header differs, so frames are matched unambiguously

  // The correlator arms 128 symbols after the restart, so the first SOF
  // follows filler long enough for the plan to be loaded and the filters to fill.
  c.frames.front().gap_before = kLeadIn;
  return c;
}

void start(Bench &bench, sir::Channel &channel, const ChannelParams &params) {
  bench.set_channel(&channel);
  bring_up(bench, settings_for(params), true);
}

void report(Bench &bench, const char *name, int carrier, const CarrierResult &r) {
  print_carrier_status(bench, carrier);
  std::printf("  %s carrier %d: %d frames, %ld bit errors in %ld bits (bound %ld)\n", name, carrier, r.frames_checked,
              r.bit_errors, r.bits, r.bound);
}

// FRAMES counts frames whose last beat left without truncation
void check_frame_counter(Bench &bench, Scoreboard &board, int carrier) {
  long closed = 0;
  uint64_t last_close = 0;
  for (const OutFrame &f : board.frames(carrier))
    if (f.closed && !f.truncated) {
      ++closed;
      last_close = std::max(last_close, f.last_cycle);
    }
  const uint64_t start = bench.cycle();
  uint32_t counted = read_counter(bench, carrier, Counter::kFrames);
  if (last_close + 8 >= start) return;  // a frame closed while the counter was read
  if (long(counted) != closed)
    bench.error("carrier " + std::to_string(carrier) + ": FRAMES counter " + std::to_string(counted) + ", stream closed " +
                std::to_string(closed) + " frames");
}

void expect_quiet_carriers(Bench &bench, Scoreboard &board, int used) {
  for (int k = used; k < kCarriers; ++k)
    if (!board.frames(k).empty()) bench.error("frames on disabled carrier " + std::to_string(k));
}

// ----------------------------------------------------------------------------
// One carrier end to end
// ----------------------------------------------------------------------------
void run_link(const std::string &name, const Link &link) {
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  params.esn0_db = link.esn0_db;
  params.seed = link.seed * 31 + 7;
  sir::Channel channel(params);

  const uint64_t clocks = frame_clocks(params.carriers[0], link.frames) + drain_clocks(link.rate);
  Bench bench(name, kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  start(bench, channel, params);
  bench.run(clocks);

  CheckOptions o = link_options(link.esn0_db, link.min_frames);
  o.required = finished_frames(channel.carrier(0), link.rate);
  CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, name.c_str(), 0, r);
  check_frame_counter(bench, board, 0);
  expect_quiet_carriers(bench, board, 1);
  bench.expect_no_errors();
}

// At 1 Msym/s a frame takes half a million clocks, so the three modulations
// run at once on three carriers, and the pilot flag changes frame by frame.
// Each carrier is checked on its own against the model. The run is four
// frames long because the confirming frame of acquisition is discarded.
Register link_1m("top_link_1m_all_mods_mixed_pilots", [] {
  ChannelParams params;
  const double frequencies[3] = {-61e6, 12.5e6, 97e6};
  for (int m = 0; m < 3; ++m) {
    Link link;
    link.rate = 1e6;
    link.frequency = frequencies[m];
    link.modulation = m;
    link.alternate_pilots = true;
    link.frames = 4;
    link.seed = uint64_t(200 + m);
    params.carriers.push_back(carrier_for(link));
    params.carriers.back().level_db = default_esn0(m) - default_esn0(sir::kBpsk);
  }
  params.esn0_db = default_esn0(sir::kBpsk);
  params.seed = 203;
  sir::Channel channel(params);
  const uint64_t clocks = frame_clocks(params.carriers[2], 4) + drain_clocks(1e6);
  Bench bench("top_link_1m_all_mods_mixed_pilots", kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  start(bench, channel, params);
  bench.run(clocks);
  for (int m = 0; m < 3; ++m) {
    CheckOptions o = link_options(default_esn0(m), 2);
    o.required = finished_frames(channel.carrier(m), 1e6);
    CarrierResult r = board.check_carrier(m, channel.carrier(m).frames(), o);
    report(bench, "top_link_1m_all_mods_mixed_pilots", m, r);
    check_frame_counter(bench, board, m);
  }
  expect_quiet_carriers(bench, board, 3);
  bench.expect_no_errors();
});

const char *mod_name(int m) { return m == sir::k8psk ? "8psk" : m == sir::kQpsk ? "qpsk" : "bpsk"; }

struct LinkRegistrar {
  LinkRegistrar() {
    const double rates[2] = {50e6, 10e6};
    const char *rate_names[2] = {"50m", "10m"};
    for (int r = 0; r < 2; ++r)
      for (int m = 0; m < 3; ++m) {
        {
          for (int pilots = 0; pilots < 2; ++pilots) {
            Link link;
            link.rate = rates[r];
            link.modulation = m;
            link.pilots = pilots;
            link.length = pilots ? 1 : 0;  // a pilot block needs two data blocks
            link.esn0_db = default_esn0(m);
            link.seed = uint64_t(100 + 10 * r + 2 * m + pilots);
            // A pilot frame at 10 Msym/s is too long for the drain to cover
            // the discarded confirming frame, so it gets one frame more.
            if (r == 1) {
              link.frames = pilots ? 4 : 3;
              link.min_frames = 2;
            }
            std::string name = std::string("top_link_") + rate_names[r] + "_" + mod_name(m) + (pilots ? "_pilots" : "_nopilots");
            Register(name, [name, link] { run_link(name, link); });
          }
        }
      }
  }
} link_registrar;

// The narrowest roll-off at the fastest rate, as carrier 0 of the full plan
// (QPSK at 50 Msym/s, roll-off 0.05, offset 0.1% of the symbol rate) but alone.
Register link_50m_rolloff("top_link_50m_qpsk_rolloff_0p05", [] {
  Link link;
  link.rolloff = 0;
  link.frames = 6;
  link.min_frames = 4;
  link.seed = 131;
  run_link("top_link_50m_qpsk_rolloff_0p05", link);
});

// ----------------------------------------------------------------------------
// Header barrier, header errors and header-wait timeout
// ----------------------------------------------------------------------------
// Frames follow each other with no gap and change modulation, pilots and
// length every frame, so every frame waits at the barrier for its own header.
Register back_to_back("top_header_back_to_back", [] {
  Link link;
  link.frames = 10;
  link.min_frames = 8;
  link.esn0_db = 18;
  link.seed = 301;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  auto &frames = params.carriers[0].frames;
  for (size_t n = 0; n < frames.size(); ++n) {
    frames[n].fields.modulation = int(n % 3);
    frames[n].fields.pilots = (n / 3) & 1;
    frames[n].fields.length = int(n % 2);
  }
  params.esn0_db = link.esn0_db;
  params.seed = 302;
  sir::Channel channel(params);
  const uint64_t clocks = frame_clocks(params.carriers[0], link.frames) + drain_clocks(link.rate);
  Bench bench("top_header_back_to_back", kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  start(bench, channel, params);
  bench.run(clocks);
  CheckOptions o = link_options(link.esn0_db, link.min_frames);
  o.required = finished_frames(channel.carrier(0), link.rate);
  CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, "top_header_back_to_back", 0, r);
  bench.expect_no_errors();
});

// a 4-error pattern that the bounded-distance decoder must refuse
uint64_t failing_pattern(uint32_t header) {
  uint64_t word = sir::bch_encode(header);
  for (int a = 0; a < 36; ++a)
    for (int b = a + 1; b < 36; ++b) {
      uint64_t flip = (1ULL << a) | (1ULL << b) | (1ULL << ((a + 11) % 36)) | (1ULL << ((b + 23) % 36));
      if (__builtin_popcountll(flip) == 4 && !sir::bch_decode(word ^ flip).ok) return flip;
    }
  return 0xF;
}

Register header_errors("top_header_three_and_four_errors", [] {
  Link link;
  link.frames = 10;
  link.esn0_db = 16;
  link.seed = 311;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  auto &frames = params.carriers[0].frames;
  frames[3].header_flip = (1ULL << 35) | (1ULL << 20) | (1ULL << 2);  // two header bits, one parity bit
  frames[5].header_flip = failing_pattern(sir::pack_header(frames[5].fields));
  frames[6].fields.modulation = sir::kReserved;
  frames[7].header_flip = (1ULL << 17) | (1ULL << 18) | (1ULL << 0);
  params.esn0_db = link.esn0_db;
  params.seed = 312;
  sir::Channel channel(params);
  const uint64_t clocks = frame_clocks(params.carriers[0], link.frames) + drain_clocks(link.rate);
  Bench bench("top_header_three_and_four_errors", kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  start(bench, channel, params);
  bench.run(clocks);
  CheckOptions o = link_options(link.esn0_db, 5);
  o.required = finished_frames(channel.carrier(0), link.rate);
  CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, "top_header_three_and_four_errors", 0, r);

  int threes = 0;
  for (const OutFrame &f : board.frames(0)) threes += f.first.corrections == 3;
  if (threes < 2) bench.error("expected two frames with three corrections, saw " + std::to_string(threes));
  uint32_t failures = read_counter(bench, 0, Counter::kHeaderFail);
  if (failures < 2) bench.error("header failure counter is " + std::to_string(failures) + ", expected 2 or more");
  uint32_t corrected = read_counter(bench, 0, Counter::kHeaderCorr);
  if (corrected != 6) bench.error("HDR_CORR counter is " + std::to_string(corrected) + ", two headers of 3 errors give 6");
  bench.expect_no_errors();
});

// The header-wait timeout is set far below the header path latency, so every
// header times out: no frame may leave and every timeout is counted.
Register header_timeout("top_header_wait_timeout", [] {
  Link link;
  link.frames = 6;
  link.seed = 321;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  params.esn0_db = 16;
  params.seed = 322;
  sir::Channel channel(params);
  const uint64_t clocks = frame_clocks(params.carriers[0], link.frames) + drain_clocks(link.rate);
  Bench bench("top_header_wait_timeout", kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bench.reset(8);
  bench.run(16);
  CarrierPlan plan = plan_for(params.carriers[0], 1);
  plan.header_timeout = 2;
  if (!configure_carrier(bench, 0, compute_settings(plan))) bench.error("carrier plan refused");
  bench.run(clocks);
  if (!board.frames(0).empty())
    bench.error(std::to_string(board.frames(0).size()) + " frames delivered although every header timed out");
  uint32_t failures = read_counter(bench, 0, Counter::kHeaderFail);
  if (failures < uint32_t(link.frames - 2))
    bench.error("header failure counter is " + std::to_string(failures) + ", timeouts not counted");
  uint32_t state = state_of(bench, 0);
  if (state != 0 && state != 1) bench.error("carrier reached state " + std::to_string(state) + " with no decoded header");
  print_carrier_status(bench, 0);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Reset in mid-traffic
// ----------------------------------------------------------------------------
Register reset_mid_traffic("top_reset_mid_traffic", [] {
  Link link;
  link.frames = 14;
  link.seed = 331;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  params.esn0_db = 16;
  params.seed = 332;
  sir::Channel channel(params);
  const uint64_t budget = frame_clocks(params.carriers[0], link.frames) + 3 * drain_clocks(link.rate);
  Bench bench("top_reset_mid_traffic", kRandSeed, budget);
  auto board = std::make_unique<Scoreboard>(bench);
  start(bench, channel, params);

  // wait until a frame is half out, with a register access in flight
  try {
    bench.run_until([&] { return board->open_frames() > 0 && board->frames(0).back().beats.size() > 20; },
                    frame_clocks(params.carriers[0], 6), "a frame on the stream");
  } catch (const TestFailure &) {
    print_carrier_status(bench, 0);
    throw;
  }
  ApbMaster::Request pending;
  pending.addr = id_addr();
  bench.apb().push(pending);
  bench.run(1);

  // reset held: TVALID and PREADY stay low (checked every clock by the bench)
  bench.set_reset(true);
  bench.run(37);

  // release, then a register access and a sample in the very first clock
  const uint64_t released = bench.cycle();
  bench.set_reset(false);
  ApbResult id;
  bool done = false;
  ApbMaster::Request probe;
  probe.addr = id_addr();
  probe.done = [&](const ApbResult &r) {
    id = r;
    done = true;
  };
  bench.apb().push(probe);
  bench.run_until([&] { return done; }, 10, "the first APB access after reset");
  if (id.data != id_value() || id.slverr) bench.error("ID register read wrong right after reset");
  std::printf("  first access after reset completed %llu clocks after release, %llu wait states\n",
              (unsigned long long)(bench.cycle() - released), (unsigned long long)id.waits);

  // the block starts from scratch: configure again and expect clean frames
  board = std::make_unique<Scoreboard>(bench);
  const double resumed = channel.carrier(0).symbol_time();
  CarrierSettings s = settings_for(params.carriers[0]);
  if (!configure_carrier(bench, 0, s)) bench.error("carrier plan refused after reset");
  bench.run(frame_clocks(params.carriers[0], 6) + drain_clocks(link.rate));

  std::vector<FrameRecord> after;
  const size_t finished = finished_frames(channel.carrier(0), link.rate);
  size_t required = 0;
  for (size_t n = 0; n < channel.carrier(0).frames().size(); ++n) {
    const FrameRecord &r = channel.carrier(0).frames()[n];
    if (double(r.first_symbol) <= resumed) continue;
    after.push_back(r);
    if (n < finished) ++required;
  }
  CheckOptions o = link_options(params.esn0_db, 3);
  o.required = required;
  CarrierResult r = board->check_carrier(0, after, o);
  report(bench, "top_reset_mid_traffic", 0, r);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Random initial state
// ----------------------------------------------------------------------------
Register random_init("top_random_initial_state", [] {
  std::vector<Beat> runs[2];
  const uint64_t seeds[2] = {1, 977};
  for (int run = 0; run < 2; ++run) {
    Link link;
    link.frames = 4;
    link.seed = 341;
    ChannelParams params;
    params.carriers.push_back(carrier_for(link));
    params.esn0_db = 14;
    params.seed = 342;
    sir::Channel channel(params);
    const uint64_t clocks = frame_clocks(params.carriers[0], link.frames) + drain_clocks(link.rate);
    Bench bench("top_random_initial_state", seeds[run], clocks + 20000);
    bench.sink().on_beat = [&](const Beat &b) { runs[run].push_back(b); };
    bench.set_channel(&channel);
    bench.reset(8);
    bench.run(16);
    if (!configure_carrier(bench, 0, settings_for(params.carriers[0])))
      bench.error("carrier plan refused");
    bench.run(clocks);
    bench.expect_no_errors();
  }
  if (runs[0].empty()) throw TestFailure("no output beats");
  size_t n = std::min(runs[0].size(), runs[1].size());
  for (size_t k = 0; k < n; ++k) {
    const Beat &a = runs[0][k], &b = runs[1][k];
    if (a.cycle != b.cycle || a.data != b.data || a.user != b.user || a.dest != b.dest || a.last != b.last) {
      char text[200];
      std::snprintf(text, sizeof text, "beat %zu differs: cycle %llu/%llu data %016llx/%016llx", k,
                    (unsigned long long)a.cycle, (unsigned long long)b.cycle, (unsigned long long)a.data,
                    (unsigned long long)b.data);
      throw TestFailure(text);
    }
  }
  if (runs[0].size() != runs[1].size())
    throw TestFailure("beat counts differ: " + std::to_string(runs[0].size()) + " and " + std::to_string(runs[1].size()));
  std::printf("  %zu beats identical under two random initial states\n", n);
});

// ----------------------------------------------------------------------------
// Output backpressure
// ----------------------------------------------------------------------------
ChannelParams three_carriers(uint64_t seed) {
  ChannelParams params;
  Link a, b, c;
  a.rate = 50e6;
  a.frequency = -120e6;
  a.frames = 12;
  a.seed = seed;
  b.rate = 10e6;
  b.frequency = -40e6;
  b.modulation = sir::k8psk;
  b.frames = 4;
  b.seed = seed + 1;
  c.rate = 25e6;
  c.frequency = 70e6;
  c.modulation = sir::kBpsk;
  c.rolloff = 1;
  c.frames = 6;
  c.seed = seed + 2;
  params.carriers = {carrier_for(a), carrier_for(b), carrier_for(c)};
  params.reference = 1;
  params.esn0_db = 18;  // 8PSK carrier, the others are at the same power
  params.seed = seed + 3;
  return params;
}

void run_backpressure(const std::string &name, const ReadyPattern &pattern, bool expect_truncation) {
  ChannelParams params = three_carriers(pattern.seed * 10 + 400);
  sir::Channel channel(params);
  uint64_t clocks = 0;
  for (const CarrierParams &c : params.carriers)
    clocks = std::max(clocks, frame_clocks(c, int(c.frames.size())) + drain_clocks(c.symbol_rate));
  Bench bench(name, kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  bench.sink().set_pattern(pattern);
  start(bench, channel, params);
  bench.run(clocks);

  // the stream must drain with TREADY high
  bench.sink().set_pattern(ReadyPattern());
  bench.run(20000);

  long truncated = 0;
  for (int k = 0; k < 3; ++k) {
    const double es = params.esn0_db + 10 * std::log10(params.carriers[1].symbol_rate / params.carriers[k].symbol_rate);
    CheckOptions o = link_options(es, expect_truncation ? 1 : 2);
    o.allow_truncation = expect_truncation;
    o.required = finished_frames(channel.carrier(k), params.carriers[k].symbol_rate);
    CarrierResult r = board.check_carrier(k, channel.carrier(k).frames(), o);
    report(bench, name.c_str(), k, r);
    // frames keep arriving, so only a frame that started long ago must be closed
    const uint64_t longest = 2 * frame_clocks(params.carriers[k], 1) + drain_clocks(params.carriers[k].symbol_rate);
    for (const OutFrame &f : board.frames(k)) {
      truncated += f.truncated;
      if (!f.closed && f.first_cycle + longest < bench.cycle())
        bench.error("carrier " + std::to_string(k) + ": frame left open after the stream drained");
    }
  }
  expect_quiet_carriers(bench, board, 3);
  if (expect_truncation) {
    // frames dropped whole are counted but never seen
    long counted = 0;
    for (int k = 0; k < 3; ++k) counted += read_counter(bench, k, Counter::kTrunc);
    if (truncated == 0) bench.error("long stalls truncated no frame");
    if (counted < truncated)
      bench.error("truncation counters hold " + std::to_string(counted) + ", stream showed " + std::to_string(truncated));
  } else if (truncated) {
    bench.error(std::to_string(truncated) + " frames truncated although the sink kept up on average");
  }
  bench.expect_no_errors();
}

Register backpressure_random("top_backpressure_random", [] {
  ReadyPattern p;
  p.kind = ReadyPattern::kRandom;
  p.probability = 0.3;
  p.seed = 5;
  run_backpressure("top_backpressure_random", p, false);
});

Register backpressure_stalls("top_backpressure_long_stalls", [] {
  ReadyPattern p;
  p.kind = ReadyPattern::kStalls;
  p.stall_length = 120000;
  p.stall_period = 200000;
  p.seed = 6;
  run_backpressure("top_backpressure_long_stalls", p, true);
});

// ----------------------------------------------------------------------------
// Implementation loss at BER 1e-3, smoke check
// ----------------------------------------------------------------------------
// One seed, so the spread is too wide for the target, which make impl-loss
// measures (tests_loss.cpp).
void run_loss(const std::string &name, int modulation, int frames) {
  Link link;
  link.modulation = modulation;
  link.frames = frames;
  link.min_frames = frames - 3;
  link.offset = 0.01;
  link.clock_ppm = 100;
  link.esn0_db = sir::ber_table().esn0_at(modulation, 1e-3);
  link.seed = 500 + uint64_t(modulation);
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  params.esn0_db = link.esn0_db;
  params.seed = 501;
  sir::Channel channel(params);
  const uint64_t clocks = frame_clocks(params.carriers[0], link.frames) + drain_clocks(link.rate);
  Bench bench(name, kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  start(bench, channel, params);
  bench.run(clocks);
  CheckOptions o = link_options(link.esn0_db, link.min_frames);
  o.loss_db = 0.4;
  o.required = finished_frames(channel.carrier(0), link.rate);
  CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, name.c_str(), 0, r);
  if (r.bits > 0 && r.bit_errors > 0) {
    // the target is missed only when even the BER two standard deviations low shows more loss
    double ber = double(r.bit_errors) / double(r.bits);
    double low = ber * std::max(0.0, 1 - 2 / std::sqrt(double(r.bit_errors)));
    double loss = link.esn0_db - sir::ber_table().esn0_at(modulation, ber);
    double least = link.esn0_db - sir::ber_table().esn0_at(modulation, std::max(low, 1e-9));
    std::printf("  BER %.3e at Es/N0 %.2f dB, loss %.2f dB, at least %.2f dB\n", ber, link.esn0_db, loss, least);
    const sir::LossEstimate e = sir::estimate_loss(modulation, link.esn0_db, r.frame_bits, r.frame_errors, 1.96);
    std::printf("  smoke check on one seed: %ld errors in %ld bits, sigma %.3f dB\n", e.errors, e.bits, e.sigma_db);
    if (least > 0.4) bench.error("implementation loss above 0.4 dB: " + std::to_string(loss) + " dB measured");
  }
  bench.expect_no_errors();
}

Register loss_qpsk("top_impl_loss_qpsk", [] { run_loss("top_impl_loss_qpsk", sir::kQpsk, 40); });
Register loss_8psk("top_impl_loss_8psk", [] { run_loss("top_impl_loss_8psk", sir::k8psk, 30); });

// ----------------------------------------------------------------------------
// Register map, plan check and interrupt
// ----------------------------------------------------------------------------
// SPSFRAC 255 carries the most filtered rate per symbol
uint32_t plan_word0(int ratio, int credit) {
  CarrierSettings s;
  s.enable = true;
  s.rolloff = 3;
  s.ratio = ratio;
  s.shift = 0;
  s.sps_frac = 255;
  s.credit = credit;
  return s.words()[0];
}

void expect_value(Bench &bench, const char *what, uint32_t seen, uint32_t expected) {
  if (seen != expected) {
    char text[160];
    std::snprintf(text, sizeof text, "%s reads 0x%08x, expected 0x%08x", what, seen, expected);
    bench.error(text);
  }
}

ApbResult restart(Bench &bench, int carrier) {
  return bench.access(true, SIR_RF_RESTART, uint32_t(carrier) | SIR_RF_RESTART_GO_MASK);
}

Register register_map("top_register_map", [] {
  Bench bench("top_register_map", kRandSeed, 300000);
  bench.reset(8);
  bench.run(4);

  // reset values
  expect_value(bench, "ID", bench.read(SIR_RF_ID), SIR_RF_ID_VALUE);
  expect_value(bench, "CTRL", bench.read(SIR_RF_CTRL), 1);
  expect_value(bench, "STATUS", bench.read(SIR_RF_STATUS), 0);
  expect_value(bench, "GEN", bench.read(SIR_RF_GEN), 0);
  expect_value(bench, "INT_STATUS", bench.read(SIR_RF_INT_STATUS), 0);
  if (bench.irq()) bench.error("irq high after reset");
  for (int k = 0; k < kCarriers; ++k) {
    LoopStatus loop = read_loop_status(bench, k);
    const std::string name = " of carrier " + std::to_string(k) + " after reset";
    expect_value(bench, ("FREQ_OFFSET" + name).c_str(), loop.freq_offset, 0);
    expect_value(bench, ("RATE_CORR" + name).c_str(), loop.rate_corr, 0);
    expect_value(bench, ("NOISE_VAR" + name).c_str(), loop.noise_var, SIR_RF_NOISE_VAR_RESET);
    expect_value(bench, ("HDR_STATUS" + name).c_str(),
                 bench.read(SIR_RF_LOOP_ADDR(uint32_t(k), SIR_RF_HDR_STATUS)), 0);
  }

  // unmapped addresses and read-only registers
  ApbResult r = bench.access(false, 0x080, 0);
  if (!r.slverr || r.data != 0) bench.error("read of unmapped 0x080 without PSLVERR or with data");
  r = bench.access(false, SIR_RF_LOOP_ADDR(2u, 0x014u), 0);
  if (!r.slverr || r.data != 0) bench.error("read of the unmapped loop status offset 0x014 without PSLVERR or with data");
  r = bench.access(false, SIR_RF_LOOP_ADDR(16u, 0u), 0);
  if (!r.slverr || r.data != 0) bench.error("read of unmapped 0x300 without PSLVERR or with data");
  r = bench.access(false, SIR_RF_CAR_ADDR(2u, SIR_RF_EQ_RANGE), 0);
  if (r.slverr || r.data != 0) bench.error("EQ_RANGE of carrier 2 after reset");
  r = bench.access(true, SIR_RF_CAR_ADDR(2u, SIR_RF_EQ_RANGE), 1);
  if (!r.slverr) bench.error("write to EQ_RANGE without PSLVERR");
  r = bench.access(true, SIR_RF_LOOP_ADDR(4u, SIR_RF_HDR_STATUS), 0);
  if (!r.slverr) bench.error("write to HDR_STATUS without PSLVERR");
  r = bench.access(true, SIR_RF_ID, 0x12345678);
  if (!r.slverr) bench.error("write to ID without PSLVERR");
  r = bench.access(false, SIR_RF_LOOP_ADDR(4u, SIR_RF_EQ_MAIN), 0);
  if (r.slverr || r.data != SIR_RF_EQ_MAIN_RESET) bench.error("EQ_MAIN of carrier 4 after reset");
  r = bench.access(true, SIR_RF_LOOP_ADDR(4u, SIR_RF_EQ_MAIN), 0);
  if (!r.slverr) bench.error("write to EQ_MAIN without PSLVERR");
  r = bench.access(true, SIR_RF_LOOP_ADDR(4u, SIR_RF_NOISE_VAR), 0);
  if (!r.slverr) bench.error("write to NOISE_VAR without PSLVERR");
  expect_value(bench, "NOISE_VAR after a write", bench.read(SIR_RF_LOOP_ADDR(4u, SIR_RF_NOISE_VAR)),
               SIR_RF_NOISE_VAR_RESET);
  expect_value(bench, "ID after a write", bench.read(SIR_RF_ID), SIR_RF_ID_VALUE);

  // byte strobes and field masks
  const uint32_t cfg0 = SIR_RF_CAR_ADDR(3u, SIR_RF_CFG);
  bench.write(cfg0, 0xFFFFFFFF, 0x5);
  expect_value(bench, "CFG0 after strobes 0101", bench.read(cfg0), 0x00FF00FF);
  bench.write(cfg0 + 8, 0xFFFFFFFF);
  expect_value(bench, "CFG2", bench.read(cfg0 + 8), SIR_RF_CFG_MASK2);
  bench.write(cfg0 + 36, 0xFFFFFFFF);
  expect_value(bench, "CFG9", bench.read(cfg0 + 36), SIR_RF_CFG_MASK9);
  expect_value(bench, "CNT_CLR", bench.read(SIR_RF_CAR_ADDR(3u, SIR_RF_CNT_CLR)), 0);

  // a plan near both rate limits (377.95 MS/s, 126.15 Msym/s) with the whole buffer is accepted
  for (int k = 0; k < 16; ++k) {
    bench.write(SIR_RF_CAR_ADDR(uint32_t(k), SIR_RF_CFG), plan_word0(k < 3 ? 2 : k == 15 ? 35 : 48, 4));
    if (restart(bench, k).slverr) bench.error("restart of carrier " + std::to_string(k) + " refused in a 377.95 MS/s plan");
  }
  expect_value(bench, "GEN after one restart each", bench.read(SIR_RF_GEN), 0x55555555);
  expect_value(bench, "ACT0 of carrier 15", bench.read(SIR_RF_CAR_ADDR(15u, SIR_RF_ACT)), plan_word0(35, 4));

  // refusals: rate, credit and range
  bench.write(SIR_RF_INT_ENABLE, SIR_RF_EVT_REFUSED_MASK);
  struct Refusal {
    uint32_t word;
    uint32_t reason;
    const char *name;
  } refusals[] = {{plan_word0(7, 4), SIR_RF_STATUS_REFUSED_RATE_MASK, "rate 402.23 MS/s"},
                  {plan_word0(35, 5), SIR_RF_STATUS_REFUSED_CREDIT_MASK, "credits 65"},
                  {plan_word0(1, 4), SIR_RF_STATUS_REFUSED_RANGE_MASK, "ratio 1"},
                  {plan_word0(35, 0), SIR_RF_STATUS_REFUSED_RANGE_MASK, "credit 0"}};
  for (const Refusal &refusal : refusals) {
    bench.run(1100);  // past the restart guard of carrier 15
    bench.write(SIR_RF_CAR_ADDR(15u, SIR_RF_CFG), refusal.word);
    if (!restart(bench, 15).slverr) bench.error(std::string("restart accepted with ") + refusal.name);
    uint32_t status = bench.read(SIR_RF_STATUS);
    if (!(status & refusal.reason) || ((status & SIR_RF_STATUS_REFUSED_CAR_MASK) >> SIR_RF_STATUS_REFUSED_CAR_LSB) != 15)
      bench.error(std::string("STATUS does not record the refusal of ") + refusal.name);
    bench.run(2);
    if (!bench.irq()) bench.error(std::string("irq low after the refusal of ") + refusal.name);
    bench.write(SIR_RF_INT_STATUS, SIR_RF_EVT_REFUSED_MASK);
    bench.run(2);
    if (bench.irq()) bench.error("irq still high after INT_STATUS was cleared");
  }
  expect_value(bench, "GEN after refusals", bench.read(SIR_RF_GEN), 0x55555555);
  expect_value(bench, "ACT0 of carrier 15 after refusals", bench.read(SIR_RF_CAR_ADDR(15u, SIR_RF_ACT)),
               plan_word0(35, 4));
  if (!(bench.read(SIR_RF_CAR_ADDR(15u, SIR_RF_STICKY)) & SIR_RF_EVT_REFUSED_MASK))
    bench.error("STICKY of carrier 15 does not hold the refusal");

  // a second restart within 1024 clocks is held until the guard runs out
  bench.write(SIR_RF_CAR_ADDR(15u, SIR_RF_CFG), plan_word0(35, 4));
  bench.run(1100);
  const uint64_t first = bench.cycle();
  if (restart(bench, 15).slverr) bench.error("restart of carrier 15 refused");
  if (!(bench.read(SIR_RF_CAR_ADDR(15u, SIR_RF_CSTATUS)) & SIR_RF_CSTATUS_GUARD_MASK))
    bench.error("CSTATUS.GUARD clear right after a restart");
  ApbResult held = restart(bench, 15);
  const uint64_t gap = bench.cycle() - first;
  if (held.slverr || gap < 1024) bench.error("second restart completed after " + std::to_string(gap) + " clocks, guard is 1024");
  expect_value(bench, "GEN of carrier 15 after two restarts", (bench.read(SIR_RF_GEN) >> 30) & 3, 3);

  // Loop status of a running carrier leaves its reset values once the frame
  // synchronizer has retuned, the timing loop has run and symbols have been
  // demapped. The carriers left idle keep theirs.
  Link link;
  link.offset = 0.01;
  link.clock_ppm = 100;
  link.frames = 3;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  params.esn0_db = link.esn0_db;
  params.seed = 911;
  sir::Channel channel(params);
  start(bench, channel, params);
  bench.run(frame_clocks(params.carriers[0], link.frames));
  LoopStatus loop = read_loop_status(bench, 0);
  std::printf("  carrier 0: FREQ_OFFSET 0x%08x, RATE_CORR 0x%08x, NOISE_VAR 0x%08x\n", loop.freq_offset,
              loop.rate_corr, loop.noise_var);
  if (loop.freq_offset == 0) bench.error("FREQ_OFFSET of the running carrier is still zero");
  if (loop.rate_corr == 0) bench.error("RATE_CORR of the running carrier is still zero");
  if (loop.noise_var == SIR_RF_NOISE_VAR_RESET) bench.error("NOISE_VAR of the running carrier is still at reset");
  for (int k = 1; k < kCarriers; ++k) {
    LoopStatus idle = read_loop_status(bench, k);
    if (idle.freq_offset != 0 || idle.rate_corr != 0 || idle.noise_var != SIR_RF_NOISE_VAR_RESET)
      bench.error("loop status of idle carrier " + std::to_string(k) + " left its reset values");
  }

  // The running carrier's last header is one that was sent, decoded in a
  // confirmed frame. The idle carriers have seen no header.
  const HeaderStatus header = read_header_status(bench, 0);
  std::printf("  carrier 0: HDR_STATUS 0x%08x\n", header.raw);
  bool sent = false;
  for (const FrameRecord &f : channel.carrier(0).frames()) sent = sent || f.header == header.header;
  if (header.result != kResultDecoded || !header.confirmed || header.pending || !sent)
    bench.error("HDR_STATUS of the running carrier is not a sent header of a confirmed frame");
  for (int k = 1; k < kCarriers; ++k)
    expect_value(bench, ("HDR_STATUS of idle carrier " + std::to_string(k)).c_str(),
                 read_header_status(bench, k).raw, 0);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Reset and restart without traffic
// ----------------------------------------------------------------------------
// Block reset on an idle block: two carriers configured and restarted, the
// interrupt enabled and a loop snapshot taken, then no samples. A read issued
// in the first clock after the release is accepted, and every register of the
// global page and of the two carriers reads its reset value afterwards.
Register reset_idle("top_reset_idle", [] {
  Bench bench("top_reset_idle", kRandSeed, 200000);
  std::vector<Beat> beats;
  bench.sink().on_beat = [&](const Beat &b) { beats.push_back(b); };
  bench.set_sample_enable(false);
  bench.reset(8);
  bench.run(16);
  Link link;
  link.rate = 10e6;
  const CarrierSettings s = settings_for(carrier_for(link), 2);
  const int used[2] = {0, 5};
  for (int k : used)
    if (!configure_carrier(bench, k, s)) bench.error("carrier plan refused");
  bench.write(SIR_RF_CTRL, 0);
  bench.write(SIR_RF_INT_ENABLE, 0x7F);
  bench.read(SIR_RF_LOOP_ADDR(5u, SIR_RF_FREQ_OFFSET));
  bench.run(2000);

  bench.set_reset(true);
  bench.run(5);
  const uint64_t released = bench.cycle();
  bench.set_reset(false);
  ApbResult first;
  bool done = false;
  ApbMaster::Request probe;
  probe.addr = SIR_RF_GEN;
  probe.done = [&](const ApbResult &r) {
    first = r;
    done = true;
  };
  bench.apb().push(probe);
  bench.run_until([&] { return done; }, 12, "the first APB access after reset");
  std::printf("  first access after reset completed %llu clocks after release, %llu wait states\n",
              (unsigned long long)(bench.cycle() - released), (unsigned long long)first.waits);
  if (first.slverr || first.data != 0) bench.error("GEN read in the first clock after reset is not 0");

  expect_value(bench, "ID", bench.read(SIR_RF_ID), SIR_RF_ID_VALUE);
  expect_value(bench, "CTRL", bench.read(SIR_RF_CTRL), 1);
  expect_value(bench, "STATUS", bench.read(SIR_RF_STATUS), 0);
  expect_value(bench, "INT_STATUS", bench.read(SIR_RF_INT_STATUS), 0);
  expect_value(bench, "INT_ENABLE", bench.read(SIR_RF_INT_ENABLE), 0);
  expect_value(bench, "RESTART", bench.read(SIR_RF_RESTART), 0);
  for (int k : used) {
    const std::string of = " of carrier " + std::to_string(k);
    for (int w = 0; w < kCfgWords; ++w) {
      // THRESH is the only settings field that does not reset to 0
      const uint32_t reset =
          w == int(SIR_RF_CFG_THRESH_WORD) ? uint32_t(SIR_RF_THRESH_RESET) << SIR_RF_CFG_THRESH_LSB : 0;
      expect_value(bench, ("CFG" + std::to_string(w) + of).c_str(), bench.read(carrier_word_addr(k, w)), reset);
      expect_value(bench, ("ACT" + std::to_string(w) + of).c_str(),
                   bench.read(SIR_RF_CAR_ADDR(uint32_t(k), SIR_RF_ACT + 4u * w)), reset);
    }
    expect_value(bench, ("CSTATUS" + of).c_str(), bench.read(SIR_RF_CAR_ADDR(uint32_t(k), SIR_RF_CSTATUS)), 0);
    expect_value(bench, ("STICKY" + of).c_str(), bench.read(SIR_RF_CAR_ADDR(uint32_t(k), SIR_RF_STICKY)), 0);
    for (uint32_t i = 0; i < SIR_RF_CNT_NUM; ++i)
      expect_value(bench, ("CNT" + std::to_string(i) + of).c_str(),
                   bench.read(SIR_RF_CAR_ADDR(uint32_t(k), SIR_RF_CNT + 4 * i)), 0);
    // the snapshot of carrier 5 was taken before the reset and must not survive it
    expect_value(bench, ("RATE_CORR" + of).c_str(), bench.read(SIR_RF_LOOP_ADDR(uint32_t(k), SIR_RF_RATE_CORR)), 0);
    expect_value(bench, ("NOISE_VAR" + of).c_str(), bench.read(SIR_RF_LOOP_ADDR(uint32_t(k), SIR_RF_NOISE_VAR)),
                 SIR_RF_NOISE_VAR_RESET);
    expect_value(bench, ("EQ_MAIN" + of).c_str(), bench.read(SIR_RF_LOOP_ADDR(uint32_t(k), SIR_RF_EQ_MAIN)),
                 SIR_RF_EQ_MAIN_RESET);
    expect_value(bench, ("HDR_STATUS" + of).c_str(), bench.read(SIR_RF_LOOP_ADDR(uint32_t(k), SIR_RF_HDR_STATUS)),
                 0);
    expect_value(bench, ("EQ_RANGE" + of).c_str(), bench.read(SIR_RF_CAR_ADDR(uint32_t(k), SIR_RF_EQ_RANGE)), 0);
  }
  if (bench.irq()) bench.error("irq high after reset");
  if (!beats.empty()) bench.error(std::to_string(beats.size()) + " beats left an idle block");
  bench.expect_no_errors();
});

// A carrier restart of an idle carrier, with the next transfers queued behind
// it, so the first starts in the clock after the restart's last wait state.
// They see the new generation and active set, the running guard, and a shadow
// write that does not reach the active set.
Register restart_first_access("top_restart_first_access", [] {
  Bench bench("top_restart_first_access", kRandSeed, 100000);
  bench.set_sample_enable(false);
  bench.reset(8);
  bench.run(16);
  Link link;
  link.rate = 10e6;
  const CarrierSettings s = settings_for(carrier_for(link));
  const auto words = s.words();
  const int k = 3;
  for (int w = 0; w < kCfgWords; ++w) bench.write(carrier_word_addr(k, w), words[w]);
  bench.run(8);

  struct Step {
    bool write;
    uint32_t addr;
    uint32_t data;
    ApbResult result;
    uint64_t done_at = 0;
  };
  CarrierSettings next = s;
  next.credit = s.credit / 2;
  const uint32_t cfg0 = carrier_word_addr(k, 0);
  const uint32_t act0 = SIR_RF_CAR_ADDR(uint32_t(k), SIR_RF_ACT);
  std::vector<Step> steps = {{true, SIR_RF_RESTART, uint32_t(k) | SIR_RF_RESTART_GO_MASK, {}},
                             {false, SIR_RF_GEN, 0, {}},
                             {false, act0, 0, {}},
                             {false, SIR_RF_CAR_ADDR(uint32_t(k), SIR_RF_CSTATUS), 0, {}},
                             {true, cfg0, next.words()[0], {}},
                             {false, act0, 0, {}},
                             {false, cfg0, 0, {}}};
  size_t finished = 0;
  for (Step &step : steps) {
    ApbMaster::Request request;
    request.write = step.write;
    request.addr = step.addr;
    request.data = step.data;
    request.done = [&step, &finished, &bench](const ApbResult &r) {
      step.result = r;
      step.done_at = bench.cycle();
      ++finished;
    };
    bench.apb().push(request);
  }
  bench.run_until([&] { return finished == steps.size(); }, 2000, "the transfers after the restart");

  const uint64_t gap = steps[1].done_at - steps[0].done_at;
  std::printf("  restart done at clock %llu, GEN read done %llu clocks later\n", (unsigned long long)steps[0].done_at,
              (unsigned long long)gap);
  if (steps[0].result.slverr) bench.error("restart refused");
  if (gap > 2 + kApbWaits + 1) bench.error("the read after the restart did not start in the next clock");
  for (size_t n = 1; n < steps.size(); ++n)
    if (steps[n].result.slverr) bench.error("PSLVERR on transfer " + std::to_string(n) + " after the restart");
  expect_value(bench, "GEN right after the restart", (steps[1].result.data >> (2 * k)) & 3, 1);
  expect_value(bench, "ACT0 right after the restart", steps[2].result.data, words[0]);
  const uint32_t cstatus = steps[3].result.data;
  expect_value(bench, "CSTATUS.GEN right after the restart",
               (cstatus & SIR_RF_CSTATUS_GEN_MASK) >> SIR_RF_CSTATUS_GEN_LSB, 1);
  if (!(cstatus & SIR_RF_CSTATUS_GUARD_MASK)) bench.error("CSTATUS.GUARD clear right after the restart");
  expect_value(bench, "ACT0 after a shadow write", steps[5].result.data, words[0]);
  expect_value(bench, "CFG0 after a shadow write", steps[6].result.data, next.words()[0]);
  bench.expect_no_errors();
});

// ----------------------------------------------------------------------------
// Cycle slips under phase noise
// ----------------------------------------------------------------------------
// A slip shows in the delivered LLRs as a run of data symbols whose decided
// 8PSK sector is off the sent one by the same nonzero step. Windows of 32
// symbols, aligned to the pilot blocks, are marked with their majority
// rotation, which noise alone cannot produce at 12 dB.
constexpr int kSlipWindow = 32;
constexpr int kSector[8] = {1, 0, 4, 5, 2, 7, 3, 6};  // Gray label b0 b1 b2 to multiple of pi/4

struct SlipRun {
  int frame = 0;
  long first = 0;  // data symbols
  long last = 0;
  int rotation = 0;
  bool repaired = false;
  std::string reason;
};

struct SlipSummary {
  long symbols = 0;
  long frames = 0;
  long flagged = 0;
  std::vector<SlipRun> runs;
  long uncorrected() const {
    long n = 0;
    for (const SlipRun &r : runs) n += !r.repaired;
    return n;
  }
};

bool beat_flags_slip(const OutFrame &f, long llr) {
  const size_t beat = size_t(llr / sir::kLlrPerBeat);
  return beat < f.beats.size() && sir::unpack_tuser(f.beats[beat].user).slip;
}

// Rotation of every window of one delivered frame against the sent bits
std::vector<int> window_rotations(const OutFrame &out, const FrameRecord &sent) {
  const long symbols = long(std::min(out.llrs.size(), sent.bits.size()) / 3);
  std::vector<int> windows;
  for (long w = 0; w * kSlipWindow < symbols; ++w) {
    int count[8] = {};
    const long end = std::min(symbols, (w + 1) * kSlipWindow);
    for (long s = w * kSlipWindow; s < end; ++s) {
      int decided = 0, truth = 0;
      for (int b = 0; b < 3; ++b) {
        decided = 2 * decided + sir::llr_bit(out.llrs[size_t(3 * s + b)]);
        truth = 2 * truth + sent.bits[size_t(3 * s + b)];
      }
      ++count[(kSector[decided] - kSector[truth] + 8) & 7];
    }
    int rotation = 0;
    for (int k = 1; k < 8; ++k)
      if (2 * count[k] > end - w * kSlipWindow) rotation = k;
    windows.push_back(rotation);
  }
  return windows;
}

// A run is repaired when it ends at the end of a data block, the next block
// (or the next frame) starts unrotated, and the slip flag is set from the
// repair on: in the same frame after a pilot block, in the next frame after
// the last block.
SlipSummary find_slips(const std::vector<OutFrame> &delivered, const std::vector<FrameRecord> &sent) {
  SlipSummary summary;
  std::vector<std::pair<const OutFrame *, const FrameRecord *>> pairs;
  for (const OutFrame &f : delivered) {
    if (!f.closed || f.truncated) continue;
    for (const FrameRecord &r : sent)
      if (r.header == f.first.header && sir::predict(r).delivered) pairs.push_back({&f, &r});
  }
  const int per_block = sir::kBlockLen / kSlipWindow;
  std::vector<std::vector<int>> rotations;
  for (const auto &p : pairs) rotations.push_back(window_rotations(*p.first, *p.second));

  for (size_t n = 0; n < pairs.size(); ++n) {
    const OutFrame &out = *pairs[n].first;
    const std::vector<int> &w = rotations[n];
    summary.frames += 1;
    summary.flagged += out.slip;
    summary.symbols += long(w.size()) * kSlipWindow;
    for (size_t a = 0; a < w.size();) {
      if (w[a] == 0) {
        ++a;
        continue;
      }
      size_t b = a;
      while (b + 1 < w.size() && w[b + 1] == w[a]) ++b;
      SlipRun run;
      run.frame = pairs[n].second->index;
      run.first = long(a) * kSlipWindow;
      run.last = long(b + 1) * kSlipWindow - 1;
      run.rotation = w[a];
      const bool block_end = (b + 1) % per_block == 0 || b + 1 == w.size();
      const bool frame_end = b + 1 == w.size();
      const bool same_block = a / per_block == b / per_block;
      const bool next_frame = n + 1 < pairs.size() && pairs[n + 1].second->index == run.frame + 1;
      if (!same_block) {
        run.reason = "rotation kept across a pilot block";
      } else if (!block_end) {
        run.reason = "rotation ended inside a data block";
      } else if (frame_end) {
        if (next_frame && !rotations[n + 1].empty() && rotations[n + 1][0] == run.rotation)
          run.reason = "rotation kept across the next SOF";
        else if (next_frame && !pairs[n + 1].first->slip)
          run.reason = "next frame not flagged";
        else
          run.repaired = true;
      } else if (!beat_flags_slip(out, 3 * (run.last + 3))) {
        run.reason = "not flagged after the pilot block";
      } else {
        run.repaired = true;
      }
      summary.runs.push_back(run);
      a = b + 1;
    }
  }
  return summary;
}

// 8PSK at Es/N0 = 12 dB under the test plan's Wiener phase noise. Every frame
// must decode, every rotated run must be repaired at the next known block,
// and the slip counter must cover the repaired runs.
void run_slips(const std::string &name, uint64_t seed, long symbols) {
  const int data_symbols = 8 * sir::kBlockLen;
  Link link;
  link.modulation = sir::k8psk;
  link.pilots = true;
  link.length = 7;
  link.esn0_db = 12;
  link.seed = seed;
  link.frames = int((symbols + data_symbols - 1) / data_symbols) + 3;
  link.min_frames = link.frames - 3;
  ChannelParams params;
  params.carriers.push_back(carrier_for(link));
  params.carriers[0].phase_noise = kSlipPhaseNoise;
  params.esn0_db = link.esn0_db;
  params.seed = seed + 1;
  sir::Channel channel(params);
  channel.carrier(0).keep_symbols(false);
  const uint64_t clocks = frame_clocks(params.carriers[0], link.frames) + drain_clocks(link.rate);
  Bench bench(name, kRandSeed, clocks + clocks / 8 + 20000);
  Scoreboard board(bench);
  start(bench, channel, params);
  bench.run(clocks);
  CheckOptions o = link_options(link.esn0_db, link.min_frames);
  o.clean_flags = false;  // repaired slips are flagged
  o.required = finished_frames(channel.carrier(0), link.rate);
  CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, name.c_str(), 0, r);

  SlipSummary slips = find_slips(board.frames(0), channel.carrier(0).frames());
  const uint32_t counted = read_counter(bench, 0, Counter::kSlip);
  long repaired = 0;
  for (const SlipRun &run : slips.runs) {
    repaired += run.repaired;
    std::printf("  slip in frame %d, data symbols %ld to %ld, rotation %d x pi/4: %s\n", run.frame, run.first, run.last,
                run.rotation, run.repaired ? "repaired" : run.reason.c_str());
  }
  std::printf("  %ld data symbols in %ld frames, %ld rotated runs, %ld repaired, %ld uncorrected\n", slips.symbols,
              slips.frames, long(slips.runs.size()), repaired, slips.uncorrected());
  std::printf("  %ld frames flagged with a slip, slip counter %u\n", slips.flagged, counted);
  for (const SlipRun &run : slips.runs)
    if (!run.repaired) {
      char text[200];
      std::snprintf(text, sizeof text, "uncorrected slip in frame %d at data symbol %ld (rotation %d x pi/4, %s)",
                    run.frame, run.first, run.rotation, run.reason.c_str());
      bench.error(text);
    }
  if (slips.symbols < symbols)
    bench.error("only " + std::to_string(slips.symbols) + " data symbols checked, the run needs " + std::to_string(symbols));
  if (long(counted) < repaired)
    bench.error("slip counter " + std::to_string(counted) + " below the " + std::to_string(repaired) + " repaired runs");
  bench.expect_no_errors();
}

// The target counts 10^6 checked data symbols. Three frames more than that
// are sent to cover acquisition and the frames still in flight at the end.
constexpr long kSlipSymbols = 1000000;

Register slip_8psk("top_cycle_slip_8psk", [] { run_slips("top_cycle_slip_8psk", 601, kSlipSymbols); }, true);

}  // namespace
}  // namespace tb
