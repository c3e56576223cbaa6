// ============================================================================
// settings.cpp : per-carrier register values from rate and frequency
// ============================================================================
#include "settings.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <string>

#include "bench.h"
#include "sir_channel.h"

namespace tb {

namespace {
uint32_t field(long value, int width) { return uint32_t(value) & ((width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1)); }

// threshold option
constexpr int kNoScope = -1;
int scoped_threshold = kNoScope;

int threshold_code(double times, const std::string &what) {
  if (!(times >= 0) || std::lround(times * 16) > 255)
    throw TestFailure(what + " is no THRESH value (0 to 15.9375)");
  return int(std::lround(times * 16));
}

int threshold_code(const std::string &text, const char *source) {
  char *end = nullptr;
  const double times = std::strtod(text.c_str(), &end);
  if (end == text.c_str() || *end != 0) throw TestFailure(std::string(source) + " " + text + " is no number");
  return threshold_code(times, std::string(source) + " " + text);
}

int run_threshold() {
  static const std::string kPlusarg = "+sir_thresh=";
  for (const std::string &arg : runner_settings().plusargs)
    if (arg.rfind(kPlusarg, 0) == 0) return threshold_code(arg.substr(kPlusarg.size()), "+sir_thresh");
  const char *variable = std::getenv("SIR_THRESH");
  if (variable && *variable) return threshold_code(variable, "SIR_THRESH");
  return kDefaultThreshold;
}
}  // namespace

int sof_threshold() { return scoped_threshold != kNoScope ? scoped_threshold : run_threshold(); }

ThresholdScope::ThresholdScope(double times) : saved_(scoped_threshold) {
  scoped_threshold = threshold_code(times, "ThresholdScope " + std::to_string(times));
}

ThresholdScope::~ThresholdScope() { scoped_threshold = saved_; }

std::array<uint32_t, kCfgWords> CarrierSettings::words() const {
  std::array<uint32_t, kCfgWords> w{};
  w[0] = field(enable, 1) | field(rolloff, 2) << 1 | field(ratio, 8) << 3 | field(shift, 5) << 11 |
         field(sps_frac, 8) << 16 | field(credit, 8) << 24;
  w[1] = nco_freq;
  w[2] = field(timing_step, 26);
  w[3] = field(tim_kpa, 4) | field(tim_kia, 4) << 4 | field(eq_cma, 4) << 8 | field(eq_lms, 4) << 12 |
         field(eq_leak, 4) << 16 | field(pll_kpa, 4) << 20 | field(pll_kia, 4) << 24 | field(pll_kpt, 4) << 28;
  w[4] = field(pll_kit, 4) | field(offload, 4) << 4 | field(demap_gain, 8) << 8 | field(sof_threshold, 8) << 16 |
         field(miss_limit, 4) << 24 | field(track_headers, 4) << 28;
  w[5] = field(header_timeout, 16) | field(settle_timeout, 16) << 16;
  w[6] = field(lock_loss_timer, 16) | field(hold_timer, 16) << 16;
  w[7] = field(reacquire_timer, 16) | field(sat_threshold, 8) << 16;
  w[8] = field(steer_scale, 24);
  w[9] = field(tim_kpt, 4) | field(tim_kit, 4) << 4;
  return w;
}

CarrierSettings compute_settings(const CarrierPlan &plan) {
  const double fs = sir::kSampleRate;
  CarrierSettings s;
  s.enable = plan.enable;
  s.rolloff = plan.rolloff;

  // CIC ratio: the plan's, or the largest R that keeps 2 or more samples per symbol after the half-band
  s.ratio = plan.ratio ? plan.ratio : std::clamp(int(std::floor(fs / (4 * plan.symbol_rate))), 2, 128);
  s.sps = fs / (2.0 * s.ratio * plan.symbol_rate);
  s.sps_frac = std::clamp(int(std::lround((s.sps - 2) * 256)), 0, 255);
  s.timing_step = uint32_t(std::lround(2.0 / s.sps * (1 << 24)));

  // CIC growth is R^4, and the shift brings the 12-bit input to the 16-bit output scale
  const double growth = 4 * std::log2(double(s.ratio));
  s.shift = std::clamp(int(std::ceil(growth)) - 4, 0, 31);

  // NCO word moves the carrier to zero
  double word = std::fmod(plan.frequency / fs, 1.0);
  if (word < 0) word += 1;
  s.nco_freq = uint32_t(std::llround(word * 4294967296.0) & 0xFFFFFFFFLL);

  // NCO units per 2^-20 cycle per symbol, U10.14
  s.steer_scale = uint32_t(std::lround(4096.0 * plan.symbol_rate / fs * 16384));

  // loop gains as shifts
  s.tim_kpa = 7;
  s.tim_kia = 14;
  s.tim_kpt = 6;
  s.tim_kit = 14;
  s.eq_cma = 7;
  s.eq_lms = 9;
  s.eq_leak = 13;
  s.pll_kpa = 7;
  s.pll_kia = 8;
  s.pll_kpt = 8;
  s.pll_kit = 11;
  s.offload = 4;
  s.demap_gain = 16;
  s.sof_threshold = sof_threshold();
  s.miss_limit = 3;
  s.track_headers = 2;
  s.header_timeout = plan.header_timeout ? plan.header_timeout : 256;
  // Search dwells in each filter for two frames, so that it always sees an
  // SOF. Lock is lost after three frames without a good header.
  const int frame = std::max(plan.frame_symbols, 1092);
  s.settle_timeout = std::min(2 * frame + 256, 65535);
  s.lock_loss_timer = std::min(3 * frame + 256, 65535);
  s.hold_timer = 1000;
  s.reacquire_timer = std::min(4 * frame, 65535);
  s.sat_threshold = 16;
  s.credit = std::max(1, 64 / std::max(1, plan.carriers));
  return s;
}

}  // namespace tb
