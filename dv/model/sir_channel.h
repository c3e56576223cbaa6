// ============================================================================
// sir_channel.h : channel generator for the sample bus
// ============================================================================
#pragma once

#include <complex>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <vector>

#include "sir_frame.h"

namespace sir {

constexpr double kSampleRate = 425e6;
constexpr int kShapeSps = 4;     // symbols are shaped at 4 samples per symbol
constexpr int kInterpTaps = 24;  // resampler length in shaped samples
constexpr int kInterpPhases = 512;
constexpr int kAdcMax = 2047;

double rolloff_value(int code);
int rrc_span(int code);  // RRC half length in symbols

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
struct Interval {
  double start = 0;  // seconds
  double length = 0;
};

// carrier power lowered by gain_db (negative) over an interval, phase kept
struct Fade {
  double start = 0;  // seconds
  double length = 0;
  double gain_db = 0;
};

struct CarrierParams {
  double symbol_rate = 10e6;
  double frequency = 0;       // placement in the feed, Hz
  int rolloff = 3;            // code 0..3
  double level_db = 0;        // power relative to the reference carrier
  double freq_offset = 0;     // Hz
  double freq_drift = 0;      // Hz per second
  double phase = 0;           // rad at time zero
  double phase_noise = 0;     // Wiener, rad rms per symbol
  double clock_ppm = 0;       // symbol-clock error
  double clock_drift = 0;     // ppm per second
  double timing_offset = 0;   // symbols
  double echo_delay = 0;      // second ray, symbols
  cplx echo_gain = 0;
  std::vector<Interval> absent;  // carrier off, returns with a new phase
  std::vector<double> return_phase;  // phase step at each return, rad, random past its end
  double return_timing = 0;      // symbols ahead at each return, -1 to 1
  std::vector<Fade> fades;
  uint64_t seed = 1;
  // frames in order, then default_frame forever
  std::vector<FrameSpec> frames;
  FrameSpec default_frame;
  bool number_streams = false;  // later frames carry their frame number as stream ID
};

struct ChannelParams {
  std::vector<CarrierParams> carriers;
  int reference = 0;            // carrier whose Es/N0 sets the noise
  double esn0_db = 20;
  bool noise = true;
  double total_rms = 500;       // LSB, whole input, noise included
  std::vector<Interval> clips;  // full-scale bursts
  double clip_rms = 8 * kAdcMax;
  bool clip_flag_all = false;   // saturation flag on every burst sample
  uint64_t seed = 1;
};

struct Sample {
  int i = 0;
  int q = 0;
  bool sat = false;
};

// ----------------------------------------------------------------------------
// One carrier, shaped, resampled and placed
// ----------------------------------------------------------------------------
class CarrierSource {
 public:
  CarrierSource(int index, const CarrierParams &params);
  cplx next();                  // one sample at the feed rate, unit power
  const std::vector<FrameRecord> &frames() const { return records_; }
  double time() const { return double(sample_) / kSampleRate; }
  double symbol_time() const { return tau_ / kShapeSps; }  // symbols sent so far
  // true symbols, for the genie receiver
  const std::vector<cplx> &symbols() const { return symbols_; }
  const std::vector<uint8_t> &kinds() const { return kinds_; }
  double phase() const { return phase_; }
  void keep_symbols(bool keep) { keep_ = keep; }

 private:
  void refill(long needed);
  cplx interpolate(double tau);

  int index_;
  CarrierParams p_;
  FrameBuilder builder_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  std::vector<FrameRecord> records_;
  std::vector<cplx> symbols_;
  std::vector<uint8_t> kinds_;
  std::deque<cplx> pending_;   // symbols not yet shaped
  std::vector<cplx> shaped_;   // ring of shaped samples
  long shaped_base_ = 0;       // index of shaped_[0]
  long symbols_made_ = 0;
  size_t next_frame_ = 0;
  std::vector<double> rrc_;
  int span_ = 0;
  std::vector<cplx> history_;  // symbol history for the shaping filter
  long sample_ = 0;
  double tau_ = 0;             // time in shaped samples
  double phase_ = 0;           // carrier phase, rad
  double noise_phase_ = 0;
  double step_ = 0;
  bool absent_ = false;
  size_t returns_ = 0;
  bool keep_ = true;
};

// ----------------------------------------------------------------------------
// Whole feed
// ----------------------------------------------------------------------------
class Channel {
 public:
  explicit Channel(const ChannelParams &params);
  Sample next();
  long samples() const { return count_; }
  CarrierSource &carrier(int k) { return *sources_[k]; }
  int carriers() const { return int(sources_.size()); }
  double amplitude(int k) const { return amplitude_[k]; }
  double noise_sigma() const { return sigma_; }
  cplx last_clean() const { return last_clean_; }

 private:
  ChannelParams p_;
  std::vector<std::unique_ptr<CarrierSource>> sources_;
  std::vector<double> amplitude_;
  double sigma_ = 0;
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  long count_ = 0;
  cplx last_clean_;
};

// ----------------------------------------------------------------------------
// Pulse shapes
// ----------------------------------------------------------------------------
double rrc_pulse(double t, double rolloff);  // t in symbols, unit energy
double kaiser_sinc(double x, int half_taps, double beta);

}  // namespace sir
