// ============================================================================
// tests_loss.cpp : implementation-loss target and its sources
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "helpers.h"
#include "link.h"
#include "regmap.h"
#include "scoreboard.h"
#include "settings.h"
#include "sir_channel.h"
#include "sir_refmodel.h"
#include "tests.h"

namespace tb {
namespace {

constexpr int kFrames = 30;
constexpr double kRate = 50e6;

struct Variant {
  const char *name;
  std::function<void(CarrierSettings &)> change;
};

// ----------------------------------------------------------------------------
// One run of the top_impl_loss_8psk channel and seeds
// ----------------------------------------------------------------------------
sir::CarrierParams loss_carrier() {
  sir::CarrierParams c;
  c.symbol_rate = kRate;
  c.frequency = 31.25e6;
  c.rolloff = 3;
  c.freq_offset = 0.01 * kRate;
  c.clock_ppm = 100;
  c.seed = 500 + uint64_t(sir::k8psk);
  c.phase = 0.3 + 0.1 * double(c.seed % 17);
  number_frames(c, kFrames, sir::k8psk);
  return c;
}

double run_variant(const Variant &variant) {
  const double esn0 = sir::ber_table().esn0_at(sir::k8psk, 1e-3);
  sir::ChannelParams params;
  params.carriers.push_back(loss_carrier());
  params.esn0_db = esn0;
  params.seed = 501;
  sir::Channel channel(params);
  const sir::CarrierParams &c = params.carriers[0];

  const uint64_t clocks = frame_clocks(c, int(c.frames.size())) + drain_clocks(kRate);

  const std::string name = std::string("top_impl_loss_8psk_sources ") + variant.name;
  Bench bench(name, kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bench.reset(8);
  bench.run(16);
  set_steering(bench, true);
  CarrierPlan plan;
  plan.symbol_rate = c.symbol_rate;
  plan.frequency = c.frequency;
  plan.rolloff = c.rolloff;
  plan.frame_symbols = sir::frame_symbols(c.default_frame.fields);
  CarrierSettings s = compute_settings(plan);
  variant.change(s);
  if (!configure_carrier(bench, 0, s)) bench.error("carrier plan refused");
  bench.run(clocks);

  CheckOptions o;
  o.esn0_db = esn0;
  o.loss_db = 1.0;
  o.min_frames = kFrames - 3;
  // frames still in flight at the end are not required
  o.required = finished_frames(channel.carrier(0), kRate);
  CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  bench.expect_no_errors();
  if (r.bit_errors == 0) throw TestFailure(name + ": no bit errors, loss not measurable");
  const double ber = double(r.bit_errors) / double(r.bits);
  const double loss = esn0 - sir::ber_table().esn0_at(sir::k8psk, ber);
  std::printf("  %-28s %ld bit errors in %ld bits, BER %.3e, loss %.2f dB\n", variant.name, r.bit_errors, r.bits, ber,
              loss);
  return loss;
}

// ----------------------------------------------------------------------------
// Each loop widened alone. A loop whose noise bandwidth is doubled adds
// about as much loss as it costs at the default setting.
// ----------------------------------------------------------------------------
Register loss_sources(
    "top_impl_loss_8psk_sources",
    [] {
      const std::vector<Variant> variants = {
          {"default", [](CarrierSettings &) {}},
          {"equalizer step doubled", [](CarrierSettings &s) { s.eq_lms -= 1; }},
          {"equalizer step 2^-7", [](CarrierSettings &s) { s.eq_lms = 7; }},
          {"equalizer leakage halved", [](CarrierSettings &s) { s.eq_leak += 1; }},
          {"carrier loop doubled",
           [](CarrierSettings &s) {
             s.pll_kpt -= 1;
             s.pll_kit -= 2;
           }},
          {"timing loop doubled",
           [](CarrierSettings &s) {
             s.tim_kpa -= 1;
             s.tim_kia -= 2;
             s.tim_kpt -= 1;
             s.tim_kit -= 2;
           }},
          {"demapper gain halved", [](CarrierSettings &s) { s.demap_gain /= 2; }},
      };
      std::vector<double> loss;
      for (const Variant &v : variants) loss.push_back(run_variant(v));
      for (size_t k = 1; k < variants.size(); ++k)
        std::printf("  %-28s %+.2f dB against the default\n", variants[k].name, loss[k] - loss[0]);
    },
    true);

// ----------------------------------------------------------------------------
// Implementation-loss target
// ----------------------------------------------------------------------------
// Each point runs kTargetSeeds seeds as child runs and pools their bits, so
// that it holds about 10^6 bits. A point misses the target when its loss or
// the upper end of its 95% interval exceeds 0.4 dB.
constexpr int kTargetSeeds = 6;
constexpr double kTargetLoss = 0.4;
constexpr double kTargetZ = 1.96;
constexpr int kTargetQpskFrames = 86;
constexpr int kTarget8pskFrames = 58;

struct LossPoint {
  const char *name;
  int modulation;
  int rolloff;
  double total_rms;
  uint64_t seed;
};

const char *rolloff_text(int code) {
  static const char *names[4] = {"0.05", "0.10", "0.20", "0.35"};
  return names[code & 3];
}

sir::ChannelParams target_channel(const LossPoint &point, int run) {
  const int frames = point.modulation == sir::k8psk ? kTarget8pskFrames : kTargetQpskFrames;
  sir::CarrierParams c;
  c.symbol_rate = kRate;
  c.frequency = 31.25e6;
  c.rolloff = point.rolloff;
  c.freq_offset = 0.01 * kRate;
  c.clock_ppm = 100;
  c.seed = point.seed + uint64_t(run);
  c.phase = 0.3 + 0.1 * double(c.seed % 17);
  number_frames(c, frames, point.modulation);
  sir::ChannelParams params;
  params.carriers.push_back(c);
  params.esn0_db = sir::ber_table().esn0_at(point.modulation, 1e-3);
  params.total_rms = point.total_rms;
  params.seed = c.seed * 31 + 7;
  return params;
}

// One seed: returns "bits errors" of every checked frame, one frame a line
std::string target_run(const LossPoint &point, int run) {
  const sir::ChannelParams params = target_channel(point, run);
  sir::Channel channel(params);
  const sir::CarrierParams &c = params.carriers[0];
  const uint64_t clocks = frame_clocks(c, int(c.frames.size())) + drain_clocks(kRate);

  Bench bench(format("%s seed %ld", point.name, run), kRandSeed, clocks + clocks / 4 + 20000);
  Scoreboard board(bench);
  bench.set_channel(&channel);
  bring_up(bench, settings_for(c));
  bench.run(clocks - bench.cycle());

  // the link allowance here, the target on the pooled bits
  CheckOptions o = link_options(params.esn0_db, int(c.frames.size()) - 3);
  o.required = finished_frames(channel.carrier(0), kRate);
  const CarrierResult r = board.check_carrier(0, channel.carrier(0).frames(), o);
  report(bench, format("%s seed %ld", point.name, run), r);
  bench.expect_no_errors();
  std::string text;
  for (size_t k = 0; k < r.frame_bits.size(); ++k) text += format("%ld %ld\n", r.frame_bits[k], r.frame_errors[k]);
  return text;
}

void run_target(const LossPoint &point) {
  std::vector<std::function<std::string()>> jobs;
  for (int run = 0; run < kTargetSeeds; ++run) jobs.push_back([point, run] { return target_run(point, run); });
  const std::vector<ChildResult> children = run_children(jobs);

  const double esn0 = sir::ber_table().esn0_at(point.modulation, 1e-3);
  std::vector<long> bits, errors;
  std::vector<std::string> failures;
  for (size_t run = 0; run < children.size(); ++run) {
    std::printf("  -- seed %zu\n%s", run, children[run].log.c_str());
    const std::string &text = children[run].result;
    if (!children[run].ok || text.rfind("FAIL ", 0) == 0) {
      failures.push_back(format("seed %ld: %s", long(run), text.rfind("FAIL ", 0) == 0 ? text.substr(5) : "child run failed"));
      continue;
    }
    std::vector<long> seed_bits, seed_errors;
    size_t at = 0;
    while (at < text.size()) {
      size_t end = text.find('\n', at);
      if (end == std::string::npos) end = text.size();
      long b = 0, e = 0;
      if (std::sscanf(text.c_str() + at, "%ld %ld", &b, &e) != 2) {
        failures.push_back(format("seed %ld: unparsed frame line", long(run)));
        break;
      }
      seed_bits.push_back(b);
      seed_errors.push_back(e);
      at = end + 1;
    }
    const sir::LossEstimate seed = sir::estimate_loss(point.modulation, esn0, seed_bits, seed_errors, kTargetZ);
    std::printf("  seed %zu: %ld frames, %ld errors in %ld bits, BER %.3e, loss %.2f dB\n", run, seed.frames,
                seed.errors, seed.bits, seed.ber, seed.loss_db);
    bits.insert(bits.end(), seed_bits.begin(), seed_bits.end());
    errors.insert(errors.end(), seed_errors.begin(), seed_errors.end());
  }
  if (!failures.empty()) {
    for (const std::string &f : failures) std::printf("  failure: %s\n", f.c_str());
    throw TestFailure(format("%ld of %ld seeds failed, first: %s", long(failures.size()), long(kTargetSeeds),
                             failures.front()));
  }

  const sir::LossEstimate e = sir::estimate_loss(point.modulation, esn0, bits, errors, kTargetZ);
  if (e.errors == 0) throw TestFailure(format("no bit error in %ld bits, so no loss can be measured", e.bits));
  const bool met = e.loss_db <= kTargetLoss && e.loss_high_db <= kTargetLoss;
  std::printf("  result: %s, %s at roll-off %s, rms %.0f LSB: loss %.2f dB (95%% interval %.2f to %.2f dB, sigma "
              "%.3f dB), BER %.3e at Es/N0 %.2f dB, %ld errors in %ld bits, %ld frames, %ld seeds, target %s\n",
              point.name, point.modulation == sir::k8psk ? "8PSK" : "QPSK", rolloff_text(point.rolloff),
              point.total_rms, e.loss_db, e.loss_low_db, e.loss_high_db, e.sigma_db, e.ber, esn0, e.errors, e.bits,
              e.frames, long(kTargetSeeds), met ? "met" : "missed");
  if (!met)
    throw TestFailure(format("implementation loss %.2f dB, upper bound %.2f dB, target at most %.1f dB", e.loss_db,
                             e.loss_high_db, kTargetLoss));
}

struct TargetRegistrar {
  TargetRegistrar() {
    const LossPoint points[] = {
        {"top_impl_loss_target_qpsk", sir::kQpsk, 3, 500, 3700},
        {"top_impl_loss_target_8psk", sir::k8psk, 3, 500, 3710},
        {"top_impl_loss_target_qpsk_rolloff_0p05", sir::kQpsk, 0, 500, 3720},
        {"top_impl_loss_target_8psk_rolloff_0p05", sir::k8psk, 0, 500, 3730},
        {"top_impl_loss_target_8psk_rms125", sir::k8psk, 3, 125, 3740},
        {"top_impl_loss_target_8psk_rms250", sir::k8psk, 3, 250, 3750},
    };
    for (const LossPoint &point : points) Register(point.name, [point] { run_target(point); }, true);
  }
} target_registrar;

}  // namespace
}  // namespace tb
