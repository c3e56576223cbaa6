// ============================================================================
// sir_loops.h : floating-point models of the receiver loops
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "sir_frame.h"

namespace sir {

// ----------------------------------------------------------------------------
// SOF frequency and phase estimator
// ----------------------------------------------------------------------------
struct FreqEstimate {
  double coarse = 0;   // cycles per symbol
  double fine1 = 0;
  double fine2 = 0;    // SOF result
  double phase = 0;    // rad at the SOF centre, against the SOF constellation
  double refined = 0;  // after the header pass
  double refined_phase = 0;  // rad at the first data symbol
  uint64_t header_bits = 0;  // 36 decisions, bit 35 - n for header symbol n
};

// Known point of SOF or pilot symbol n, unit amplitude
cplx known_point(int kind, int index);

// sof holds the 32 SOF symbols at the symbol instants
FreqEstimate estimate_sof(const std::vector<cplx> &sof);

// frame holds the 32 SOF and 36 header symbols, the estimate its SOF result
void refine_with_header(const std::vector<cplx> &frame, FreqEstimate *estimate);

// Cramer-Rao bound of a frequency estimate over n symbols, cycles per symbol
double frequency_crb(double esn0_db, int n);

// ----------------------------------------------------------------------------
// Timing loop: NCO, cubic interpolator, Gardner detector, PI filter
// ----------------------------------------------------------------------------
struct TimingOutput {
  cplx value;
  bool ontime = false;
  double when = 0;  // strobe position in input samples
};

// Detector per roll-off (0.05, 0.10, 0.20, 0.35): Gardner or the modulus form
struct TimingRolloff {
  bool modulus;
};
TimingRolloff timing_rolloff(int rolloff);
// detector scale of a roll-off at a normalizing average
double timing_scale(int rolloff, double average);

// warm-up and pull-in gear after a restart, in on-time samples, and how
// far the pull-in gear lowers the proportional shift of the modulus form
constexpr long kTimingWarm = 64;
constexpr long kTimingPullSymbols = 160;
constexpr int kTimingPullModulus = 4;

class TimingLoopModel {
 public:
  // step is 2 / sps, the gains are the shifts of the acquisition gear
  // (TIM_KPA, TIM_KIA) and of the tracking gear (TIM_KPT, TIM_KIT)
  TimingLoopModel(double step, int kp, int ki, int rolloff = 3, int kpt = 15, int kit = 15);
  // one engine sample in the RTL scale (16-bit rails)
  void push(cplx x, bool sat, std::vector<TimingOutput> *out);
  // gear of the detector updates from on-time sample index on
  void set_gear(bool track, long index) {
    gear_track_ = track;
    gear_index_ = index;
  }
  // return to search from on-time sample index on, which repeats the warm-up
  // and the pull-in gear
  void set_search(long index) { search_index_ = index; }
  void set_bounded(bool bounded) { bounded_ = bounded; }
  // pull-in gear: on-time samples after the warm-up, and how much lower its
  // proportional shift is than that of the acquisition gear
  void set_pull_in(long symbols, int kp_less) {
    pull_symbols_ = symbols;
    pull_kp_less_ = kp_less;
  }
  bool pulling() const;
  double integrator() const { return integrator_; }  // 2^-24 of the step
  double step() const { return step_; }
  double bound() const;  // integrator bound, 2^-24 of the step
  long ontime_count() const { return ontime_count_; }
  bool tracking() const { return track_; }

 private:
  void strobe(double mu, bool sat, std::vector<TimingOutput> *out);
  void detect(const cplx &y, bool sat);

  double nominal_;
  double step_;
  int kp_, ki_, kpt_, kit_;
  TimingRolloff rolloff_;
  int rolloff_index_;
  bool bounded_ = true;
  bool track_ = false;
  bool gear_track_ = false;
  long gear_index_ = -1;
  long pull_symbols_;
  int pull_kp_less_;
  double residue_ = 0;
  long inputs_ = 0;
  cplx history_[4];
  bool ontime_next_ = false;
  cplx previous_on_, midpoint_, older_midpoint_;
  bool previous_sat_ = true, midpoint_sat_ = true, older_sat_ = true;
  double previous_power_ = 0;
  long ontime_count_ = 0;
  long warm_start_ = 0;
  long search_index_ = -1;
  double power_ = 0;
  double integrator_ = 0;
  std::deque<double> ring_;  // corrections of the last 10 symbols
};

// Output level steps: level average of the on-time samples and the step G
// that it sets, with the fast weight over the warm-up
class TimingLevelModel {
 public:
  explicit TimingLevelModel(bool fast = true) : fast_(fast) {}
  // one on-time sample before the step, returns it scaled by 2^G
  cplx push(cplx y, bool sat);
  // return to search: the next sample starts another fast warm-up
  void restart_fast() { warm_start_ = count_; }
  int step() const { return step_; }
  double level() const { return level_; }

 private:
  bool fast_;
  double level_ = 8388608;  // 2^23, an on-time rms of 4096
  int step_ = 0;
  int pending_ = 0;
  long count_ = 0;
  long warm_start_ = 0;
};

// ----------------------------------------------------------------------------
// Carrier loop: second-order DD PLL with block estimates
// ----------------------------------------------------------------------------
class CarrierLoopModel {
 public:
  CarrierLoopModel(int kp, int ki) : kp_(kp), ki_(ki) {}
  void set_gains(int kp, int ki) {
    kp_ = kp;
    ki_ = ki;
  }
  // Derotates one symbol of kind SymbolKind with its index in the part.
  // A first data symbol loads the loop with phase (cycles) and frequency.
  cplx process(cplx y, int kind, int index, int modulation, bool load = false, double load_phase = 0,
               double load_freq = 0, bool sat = false);
  double frequency() const { return f_; }  // cycles per symbol
  double phase() const { return theta_; }  // cycles
  long slips() const { return slips_; }
  bool locked() const { return locked_; }

 private:
  int kp_, ki_;
  double theta_ = 0, f_ = 0;
  double e_prev_ = 0;
  cplx block_ = 0;
  bool block_sat_ = false;
  int block_modulation_ = kBpsk;
  int frame_modulation_ = kBpsk;
  double pending_ = 0;
  int pending_wait_ = -1;
  long slips_ = 0;
  double level_ = 4096;
  bool locked_ = false;
  bool active_ = false;
};

// decision of a derotated symbol as a multiple of pi/4
int decide_octant(cplx z, int modulation, int parity);

// ----------------------------------------------------------------------------
// SNR estimator: noise variance relative to the unit symbol
// ----------------------------------------------------------------------------
class SnrModel {
 public:
  void header_variance(double value) {
    header_ = value;
    pending_ = true;
  }
  void process(cplx z, int kind, int index, int modulation, bool first, bool sat);
  double variance() const { return nv_; }

 private:
  double nv_ = 0.25;
  double header_ = 0;
  bool pending_ = false;
};

}  // namespace sir
