// ============================================================================
// sir_channel.cpp : channel generator for the sample bus
// ============================================================================
#include "sir_channel.h"

#include <algorithm>
#include <cmath>

namespace sir {

namespace {
const double kPi = 3.14159265358979323846;

struct InterpTable {
  double taps[kInterpPhases + 1][kInterpTaps];
  InterpTable() {
    const int half = kInterpTaps / 2;
    for (int p = 0; p <= kInterpPhases; ++p) {
      double mu = double(p) / kInterpPhases;
      for (int j = 0; j < kInterpTaps; ++j) taps[p][j] = kaiser_sinc(mu - (j - (half - 1)), half, 7.0);
    }
  }
};

const InterpTable &interp_table() {
  static const InterpTable table;
  return table;
}

double bessel_i0(double x) {
  double sum = 1, term = 1;
  for (int k = 1; k < 40; ++k) {
    term *= (x / (2 * k)) * (x / (2 * k));
    sum += term;
  }
  return sum;
}
}  // namespace

double rolloff_value(int code) {
  static const double values[4] = {0.05, 0.10, 0.20, 0.35};
  return values[code & 3];
}

int rrc_span(int code) {
  static const int spans[4] = {32, 20, 12, 10};
  return spans[code & 3];
}

// ----------------------------------------------------------------------------
// Pulse shapes
// ----------------------------------------------------------------------------
double rrc_pulse(double t, double a) {
  if (std::fabs(t) < 1e-9) return 1 - a + 4 * a / kPi;
  if (std::fabs(std::fabs(4 * a * t) - 1) < 1e-9)
    return a / std::sqrt(2.0) * ((1 + 2 / kPi) * std::sin(kPi / (4 * a)) + (1 - 2 / kPi) * std::cos(kPi / (4 * a)));
  double num = std::sin(kPi * t * (1 - a)) + 4 * a * t * std::cos(kPi * t * (1 + a));
  double den = kPi * t * (1 - (4 * a * t) * (4 * a * t));
  return num / den;
}

double kaiser_sinc(double x, int half, double beta) {
  if (std::fabs(x) >= half) return 0;
  double sinc = std::fabs(x) < 1e-12 ? 1.0 : std::sin(kPi * x) / (kPi * x);
  double r = x / half;
  return sinc * bessel_i0(beta * std::sqrt(1 - r * r)) / bessel_i0(beta);
}

// ----------------------------------------------------------------------------
// Carrier source
// ----------------------------------------------------------------------------
CarrierSource::CarrierSource(int index, const CarrierParams &params)
    : index_(index), p_(params), builder_(index, params.seed * 7919 + 17), rng_(params.seed * 104729 + 3) {
  span_ = rrc_span(p_.rolloff);
  const int half = span_ * kShapeSps;
  const double a = rolloff_value(p_.rolloff);
  double energy = 0;
  for (int n = -half; n <= half; ++n) {
    rrc_.push_back(rrc_pulse(double(n) / kShapeSps, a));
    energy += rrc_.back() * rrc_.back();
  }
  for (double &tap : rrc_) tap *= std::sqrt(kShapeSps / energy);
  phase_ = p_.phase;
  tau_ = -p_.timing_offset * kShapeSps;
  shaped_base_ = -half;
}

void CarrierSource::refill(long needed) {
  // shaped sample m is final once every symbol up to (m + half) / sps has been added
  const int half = span_ * kShapeSps;
  while (symbols_made_ * kShapeSps <= needed + half) {
    if (pending_.empty()) {
      FrameSpec spec = next_frame_ < p_.frames.size() ? p_.frames[next_frame_] : p_.default_frame;
      if (next_frame_ >= p_.frames.size() && p_.number_streams) spec.fields.stream = int(next_frame_ & 127);
      ++next_frame_;
      std::vector<cplx> frame;
      std::vector<uint8_t> kinds;
      records_.push_back(builder_.build(spec, symbols_made_ + long(pending_.size()), frame, &kinds));
      for (size_t n = 0; n < frame.size(); ++n) {
        pending_.push_back(frame[n]);
        if (keep_) {
          symbols_.push_back(frame[n]);
          kinds_.push_back(kinds[n]);
        }
      }
    }
    cplx symbol = pending_.front();
    pending_.pop_front();
    long centre = symbols_made_ * kShapeSps;
    long last = centre + half;
    while (shaped_base_ + long(shaped_.size()) <= last) shaped_.push_back(0);
    for (int n = -half; n <= half; ++n) {
      long m = centre + n;
      if (m < shaped_base_) continue;
      shaped_[m - shaped_base_] += symbol * rrc_[n + half];
    }
    ++symbols_made_;
  }
}

cplx CarrierSource::interpolate(double tau) {
  const InterpTable &table = interp_table();
  const int half = kInterpTaps / 2;
  double floor_tau = std::floor(tau);
  long base = long(floor_tau) - (half - 1);
  double position = (tau - floor_tau) * kInterpPhases;
  int phase = int(position);
  double weight = position - phase;
  cplx sum = 0;
  for (int j = 0; j < kInterpTaps; ++j) {
    long m = base + j;
    if (m < shaped_base_) continue;
    double tap = table.taps[phase][j] * (1 - weight) + table.taps[phase + 1][j] * weight;
    sum += shaped_[m - shaped_base_] * tap;
  }
  return sum;
}

cplx CarrierSource::next() {
  const double t = double(sample_) / kSampleRate;
  const int half = kInterpTaps / 2;

  // carrier on or off
  bool absent = false;
  for (const Interval &gap : p_.absent)
    if (t >= gap.start && t < gap.start + gap.length) absent = true;
  if (absent_ && !absent) {
    const double step = std::uniform_real_distribution<double>(0, 2 * kPi)(rng_);
    phase_ += returns_ < p_.return_phase.size() ? p_.return_phase[returns_] : step;
    ++returns_;
    tau_ += p_.return_timing * kShapeSps;
  }
  absent_ = absent;

  // keep enough shaped samples for both rays
  refill(long(std::floor(tau_)) + half + 1);
  cplx value = interpolate(tau_);
  if (p_.echo_gain != 0.0) value += p_.echo_gain * interpolate(tau_ - p_.echo_delay * kShapeSps);
  cplx out = absent ? cplx(0) : value * std::polar(1.0, phase_ + noise_phase_);
  for (const Fade &fade : p_.fades)
    if (t >= fade.start && t < fade.start + fade.length) out *= std::pow(10.0, fade.gain_db / 20);

  // advance time, phase and phase noise
  const double ppm = p_.clock_ppm + p_.clock_drift * t;
  step_ = kShapeSps * p_.symbol_rate * (1 + ppm * 1e-6) / kSampleRate;
  tau_ += step_;
  const double freq = p_.frequency + p_.freq_offset + p_.freq_drift * t;
  phase_ = std::fmod(phase_ + 2 * kPi * freq / kSampleRate, 2 * kPi);
  if (p_.phase_noise > 0)
    noise_phase_ += p_.phase_noise * std::sqrt(p_.symbol_rate / kSampleRate) * gauss_(rng_);
  ++sample_;

  // drop shaped samples that neither ray can reach again, one symbol kept
  // for a timing that moves back on a return
  long oldest = long(std::floor(tau_ - p_.echo_delay * kShapeSps)) - half - 2 - kShapeSps;
  long drop = std::min<long>(oldest - shaped_base_, long(shaped_.size()));
  if (drop > 4096) {
    shaped_.erase(shaped_.begin(), shaped_.begin() + drop);
    shaped_base_ += drop;
  }
  return out;
}

// ----------------------------------------------------------------------------
// Channel
// ----------------------------------------------------------------------------
Channel::Channel(const ChannelParams &params) : p_(params), rng_(params.seed * 6364136223846793005ULL + 1) {
  double relative = 0;
  for (size_t k = 0; k < p_.carriers.size(); ++k) {
    sources_.emplace_back(new CarrierSource(int(k), p_.carriers[k]));
    relative += std::pow(10.0, p_.carriers[k].level_db / 10);
  }
  const CarrierParams &ref = p_.carriers[p_.reference];
  const double noise_factor = p_.noise ? kSampleRate / ref.symbol_rate / std::pow(10.0, p_.esn0_db / 10) : 0;
  const double ref_power = p_.total_rms * p_.total_rms / (relative + noise_factor);
  for (const CarrierParams &c : p_.carriers) amplitude_.push_back(std::sqrt(ref_power * std::pow(10.0, c.level_db / 10)));
  sigma_ = std::sqrt(ref_power * noise_factor / 2);  // per component
}

Sample Channel::next() {
  const double t = double(count_) / kSampleRate;
  cplx sum = 0;
  for (size_t k = 0; k < sources_.size(); ++k) sum += amplitude_[k] * sources_[k]->next();
  last_clean_ = sum;
  if (p_.noise) sum += cplx(sigma_ * gauss_(rng_), sigma_ * gauss_(rng_));
  bool clipped = false;
  for (const Interval &clip : p_.clips)
    if (t >= clip.start && t < clip.start + clip.length) {
      sum += cplx(p_.clip_rms * gauss_(rng_), p_.clip_rms * gauss_(rng_));
      clipped = true;
    }
  ++count_;

  // 12-bit quantizer with the saturation flag
  Sample s;
  long i = std::lround(sum.real());
  long q = std::lround(sum.imag());
  s.sat = std::labs(i) > kAdcMax || std::labs(q) > kAdcMax || (clipped && p_.clip_flag_all);
  s.i = int(std::clamp<long>(i, -kAdcMax, kAdcMax));
  s.q = int(std::clamp<long>(q, -kAdcMax, kAdcMax));
  return s;
}

}  // namespace sir
