// ============================================================================
// tests_loss.cpp : 8PSK implementation loss with one loop widened
// ============================================================================
#include <algorithm>
#include <cmath>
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
  for (int n = 0; n < kFrames; ++n) {
    sir::FrameSpec f;
    f.fields.modulation = sir::k8psk;
    f.fields.code = n & 7;
    f.fields.stream = n & 127;
    c.frames.push_back(f);
  }
  c.default_frame = c.frames.back();
  c.number_streams = true;
  c.frames.front().gap_before = kLeadIn;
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

  double symbols = 0;
  for (const sir::FrameSpec &f : c.frames) symbols += f.gap_before + sir::frame_symbols(f.fields);
  const uint64_t drain = 40000 + uint64_t(200 * sir::kSampleRate / kRate);
  const uint64_t clocks = uint64_t(symbols * sir::kSampleRate / kRate) + drain;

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
  const double margin = double(drain) / 2 * kRate / sir::kSampleRate;
  o.required = 0;
  for (const sir::FrameRecord &f : channel.carrier(0).frames())
    if (double(f.first_symbol + sir::frame_symbols(f.spec.fields)) + margin < channel.carrier(0).symbol_time())
      ++o.required;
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

}  // namespace
}  // namespace tb
