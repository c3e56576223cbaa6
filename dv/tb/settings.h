// ============================================================================
// settings.h : per-carrier register values from rate and frequency
// ============================================================================
#pragma once

#include <array>
#include <cstdint>

namespace tb {

constexpr int kCfgWords = 10;

struct CarrierPlan {
  bool enable = true;
  double symbol_rate = 10e6;
  double frequency = 0;  // Hz in the feed
  int rolloff = 3;
  int carriers = 1;      // enabled carriers sharing the output buffer
  int header_timeout = 0;  // clocks, 0 for the default
  int frame_symbols = 2200;  // longest frame expected, sets the timers
  int ratio = 0;             // CIC ratio, 0 for the largest that keeps 2 samples per symbol
};

struct CarrierSettings {
  bool enable = false;
  int rolloff = 0;
  int ratio = 2;
  int shift = 0;
  int sps_frac = 0;
  int credit = 0;
  uint32_t nco_freq = 0;
  uint32_t timing_step = 0;
  int tim_kpa = 0, tim_kia = 0, tim_kpt = 0, tim_kit = 0, eq_cma = 0, eq_lms = 0, eq_leak = 0;
  int pll_kpa = 0, pll_kia = 0, pll_kpt = 0, pll_kit = 0;
  int offload = 0;
  int demap_gain = 16;
  int sof_threshold = 0;
  int miss_limit = 0;
  int track_headers = 0;
  int header_timeout = 0;
  int settle_timeout = 0;
  int lock_loss_timer = 0;
  int hold_timer = 0;
  int reacquire_timer = 0;
  int sat_threshold = 0;
  uint32_t steer_scale = 0;

  double sps = 0;  // engine samples per symbol that follow from ratio
  std::array<uint32_t, kCfgWords> words() const;
};

CarrierSettings compute_settings(const CarrierPlan &plan);

// ----------------------------------------------------------------------------
// SOF threshold of compute_settings
// ----------------------------------------------------------------------------
// THRESH in U4.4, times the noise estimate. The default is 12.0, changed for
// a whole run by +sir_thresh=<value> or SIR_THRESH=<value> (the plusarg wins)
// and for one test body by a ThresholdScope.
constexpr int kDefaultThreshold = 12 * 16;
int sof_threshold();

class ThresholdScope {
 public:
  explicit ThresholdScope(double times);
  ~ThresholdScope();
  ThresholdScope(const ThresholdScope &) = delete;
  ThresholdScope &operator=(const ThresholdScope &) = delete;

 private:
  int saved_;
};

}  // namespace tb
