// ============================================================================
// sir_loops.cpp : floating-point models of the receiver loops
// ============================================================================
#include "sir_loops.h"

#include <algorithm>
#include <cmath>

namespace sir {

namespace {
const double kPi = 3.14159265358979323846;
const double kTwoPi = 2 * kPi;

cplx rotate(double cycles) { return std::polar(1.0, kTwoPi * cycles); }
double wrap_cycles(double x) { return x - std::floor(x + 0.5); }
}  // namespace

// ----------------------------------------------------------------------------
// SOF frequency and phase estimator
// ----------------------------------------------------------------------------
cplx known_point(int kind, int index) {
  const uint32_t word = kind == kKindSof ? kSofWord : kPilotWord;
  return map_pi2_bpsk(int((word >> (31 - index)) & 1), index);
}

FreqEstimate estimate_sof(const std::vector<cplx> &sof) {
  FreqEstimate e;
  std::vector<cplx> m(kSofLen);
  for (int n = 0; n < kSofLen; ++n) m[n] = sof[size_t(n)] * std::conj(known_point(kKindSof, n));

  // coarse, lag 1
  cplx sum = 0;
  for (int n = 1; n < kSofLen; ++n) sum += m[n] * std::conj(m[n - 1]);
  e.coarse = std::arg(sum) / kTwoPi;

  // fine 1, eight blocks of four at lag 4
  cplx blocks[8];
  for (int b = 0; b < 8; ++b) {
    blocks[b] = 0;
    for (int n = 4 * b; n < 4 * b + 4; ++n) blocks[b] += m[n] * rotate(-e.coarse * n);
  }
  sum = 0;
  for (int b = 1; b < 8; ++b) sum += blocks[b] * std::conj(blocks[b - 1]);
  e.fine1 = e.coarse + std::arg(sum) / (kTwoPi * 4);

  // fine 2, two blocks of sixteen at lag 16, and the phase at the centre
  cplx halves[2] = {0, 0};
  for (int n = 0; n < kSofLen; ++n) halves[n / 16] += m[n] * rotate(-e.fine1 * n);
  e.fine2 = e.fine1 + std::arg(halves[1] * std::conj(halves[0])) / (kTwoPi * 16);
  sum = 0;
  for (int n = 0; n < kSofLen; ++n) sum += m[n] * rotate(-e.fine2 * (n - 15.5));
  e.phase = std::arg(sum);
  e.refined = e.fine2;
  e.refined_phase = e.phase + kTwoPi * e.fine2 * (kSofLen + kHdrLen - 15.5);
  return e;
}

void refine_with_header(const std::vector<cplx> &frame, FreqEstimate *e) {
  const int total = kSofLen + kHdrLen;
  std::vector<cplx> m(total);
  e->header_bits = 0;
  for (int n = 0; n < total; ++n) {
    cplx point;
    if (n < kSofLen) {
      point = known_point(kKindSof, n);
    } else {
      // header decision with the SOF estimate
      const cplx z = frame[size_t(n)] * std::polar(1.0, -e->phase - kTwoPi * e->fine2 * (n - 15.5));
      const cplx zero = map_pi2_bpsk(0, n - kSofLen);
      const int bit = std::real(z * std::conj(zero)) < 0;
      e->header_bits |= uint64_t(bit) << (kHdrLen - 1 - (n - kSofLen));
      point = bit ? -zero : zero;
    }
    m[n] = frame[size_t(n)] * std::conj(point) * rotate(-e->fine2 * n);
  }

  // fourth pass, symbols 4 to 35 against 36 to 67 at lag 32
  cplx early = 0, late = 0;
  for (int n = 4; n < 36; ++n) early += m[n];
  for (int n = 36; n < 68; ++n) late += m[n];
  e->refined = e->fine2 + std::arg(late * std::conj(early)) / (kTwoPi * 32);
  cplx sum = 0;
  for (int n = 0; n < total; ++n) sum += m[n] * rotate(-(e->refined - e->fine2) * (n - 33.5));
  e->refined_phase = std::arg(sum) + kTwoPi * (e->fine2 * 33.5 + e->refined * (total - 33.5));
}

double frequency_crb(double esn0_db, int n) {
  const double snr = std::pow(10.0, esn0_db / 10);
  return std::sqrt(3.0 / (2 * kPi * kPi * snr * n * (double(n) * n - 1)));
}

// ----------------------------------------------------------------------------
// Timing loop
// ----------------------------------------------------------------------------
TimingRolloff timing_rolloff(int rolloff) {
  return {std::clamp(rolloff, 0, 3) != 3};
}

// Scale of the detector per roll-off and per four bits below the leading one
// of the normalizing average, about C * 3.25 / m^2 for the modulus form and
// 1661 / m for the Gardner detector with an average of m * 2^L. It holds the
// gain seen by the loop within 30% over the level range, where a scale fixed
// per roll-off lets it vary by a factor of 4 (2 for the Gardner detector).
double timing_scale(int rolloff, double average) {
  static const double table[4][16] = {
      {384, 320, 320, 288, 254, 224, 224, 192, 192, 160, 144, 144, 132, 124, 112, 112},
      {448, 384, 320, 288, 272, 248, 224, 192, 192, 160, 160, 144, 136, 130, 120, 112},
      {496, 448, 384, 320, 320, 288, 264, 240, 224, 192, 192, 192, 160, 160, 144, 136},
      {1536, 1536, 1536, 1280, 1280, 1280, 1152, 1152, 1088, 1040, 1008, 960, 960, 896, 896, 896},
  };
  int mantissa = 0;
  if (average >= 1) {
    const double lead = std::ldexp(1.0, int(std::floor(std::log2(average))));
    mantissa = std::clamp(int(std::floor((average / lead - 1) * 16)), 0, 15);
  }
  return table[std::clamp(rolloff, 0, 3)][mantissa];
}

TimingLoopModel::TimingLoopModel(double step, int kp, int ki, int rolloff, int kpt, int kit)
    : nominal_(std::clamp(step, 0.5, 1.0625)),
      step_(nominal_),
      kp_(kp),
      ki_(ki),
      kpt_(kpt),
      kit_(kit),
      rolloff_(timing_rolloff(rolloff)),
      rolloff_index_(std::clamp(rolloff, 0, 3)) {
  pull_symbols_ = rolloff_.modulus ? kTimingPullSymbols : 0;
  pull_kp_less_ = kTimingPullModulus;
}

// STEP / 2^11, about 488 ppm of the nominal step
double TimingLoopModel::bound() const { return std::floor(std::round(nominal_ * 16777216.0) / 2048.0); }

bool TimingLoopModel::pulling() const {
  const long warm = ontime_count_ - warm_start_;
  return !track_ && warm >= kTimingWarm && warm < kTimingWarm + pull_symbols_;
}

void TimingLoopModel::push(cplx x, bool sat, std::vector<TimingOutput> *out) {
  for (int k = 0; k < 3; ++k) history_[k] = history_[k + 1];
  history_[3] = x;
  const double d = residue_ - step_;
  if (d < 0) strobe(residue_ / step_, sat, out);
  if (d < -1) strobe((residue_ + 1) / step_, sat, out);
  residue_ = d - std::floor(d);
  ++inputs_;
}

// 4-point Lagrange cubic between history 1 and 2
void TimingLoopModel::strobe(double mu, bool sat, std::vector<TimingOutput> *out) {
  const cplx *x = history_;
  const double a = mu + 1, b = mu, c = mu - 1, d = mu - 2;
  const cplx y = -x[0] * (b * c * d) / 6.0 + x[1] * (a * c * d) / 2.0 - x[2] * (a * b * d) / 2.0 + x[3] * (a * b * c) / 6.0;
  out->push_back({y, ontime_next_, double(inputs_ - 2) + mu});
  if (ontime_next_) {
    detect(y, sat);
  } else {
    older_midpoint_ = midpoint_;
    older_sat_ = midpoint_sat_;
    midpoint_ = y;
    midpoint_sat_ = sat;
  }
  ontime_next_ = !ontime_next_;
}

void TimingLoopModel::detect(const cplx &y, bool sat) {
  const double before = power_;
  if (!sat) {
    const double p = std::norm(y) / 2;
    power_ = power_ == 0 ? p : power_ - power_ / 8 + p / 8;
  }
  if (gear_index_ >= 0 && ontime_count_ >= gear_index_) {
    track_ = gear_track_;
    gear_index_ = -1;
  }
  if (search_index_ >= 0 && ontime_count_ >= search_index_) {
    warm_start_ = ontime_count_;
    search_index_ = -1;
  }

  const bool frozen = sat || previous_sat_ || midpoint_sat_ || (rolloff_.modulus && older_sat_) ||
                      ontime_count_ - warm_start_ < kTimingWarm;
  double correction = integrator_;
  if (!frozen) {
    const int lead = power_ >= 1 ? int(std::floor(std::log2(power_))) : 0;
    const double shift = std::ldexp(1.0, std::max(lead - 12, 0));
    double norm;
    if (rolloff_.modulus) {
      // modulus form: the power error of the previous on-time sample weighs
      // the slope across it, so a clean PSK signal leaves no self-noise at
      // zero error. Both are normalized by the average before this sample.
      const int lead_before = before >= 1 ? int(std::floor(std::log2(before))) : 0;
      const double shift_before = std::ldexp(1.0, std::max(lead_before - 12, 0));
      const double slope = std::real(std::conj(previous_on_) * (midpoint_ - older_midpoint_));
      const double weight = previous_power_ - before;
      norm = std::clamp(slope / shift_before, -131072.0, 131071.0) * std::clamp(weight / shift_before, -131072.0, 131071.0) *
             timing_scale(rolloff_index_, before) / 4096;
    } else {
      norm = std::real((y - previous_on_) * std::conj(midpoint_)) * timing_scale(3, power_) / shift;
    }
    // The tracking-gear shifts count from a base four times lower. The
    // pull-in gear lowers the proportional shift, down to zero.
    const int kp = track_ ? kpt_ : kp_, ki = track_ ? kit_ : ki_, base = track_ ? 2 : 0;
    const int kp_shift = pulling() ? std::max(kp - pull_kp_less_, 0) : kp + base;
    const int ki_shift = ki + base;
    const double prop = kp == 15 ? 0 : std::clamp(norm / std::ldexp(1.0, kp_shift), -1048576.0, 1048576.0);
    const double inc = ki == 15 ? 0 : std::clamp(norm / std::ldexp(1.0, ki_shift), -1048576.0, 1048576.0);
    const double limit = bounded_ ? bound() : 524288.0;
    correction = std::clamp(integrator_ + inc + prop, -524288.0, 524288.0);
    integrator_ = std::clamp(integrator_ + inc, -limit, limit);
  }

  // the correction of symbol n sets the step from symbol n + 10 on
  ring_.push_back(correction);
  if (ring_.size() > 10) {
    step_ = std::clamp(nominal_ + ring_.front() / 16777216.0, 0.5, 1.0625);
    ring_.pop_front();
  }
  previous_on_ = y;
  previous_sat_ = sat;
  previous_power_ = std::norm(y) / 2;
  ++ontime_count_;
}

// A decision at every tenth on-time sample takes effect ten samples later.
// The window between a raise and a lower is 12 dB wide with a boost and
// 15 dB wide without one.
cplx TimingLevelModel::push(cplx y, bool sat) {
  const bool decide = count_ % 10 == 0;
  const bool warm = fast_ && count_ - warm_start_ < kTimingWarm;
  if (decide) {
    step_ += pending_;
    pending_ = 0;
  }
  if (!sat) level_ += (std::norm(y) / 2 - level_) / (warm ? 8.0 : 128.0);
  if (decide && !warm) {
    const int lead = level_ >= 1 ? int(std::floor(std::log2(level_))) + 2 * step_ : 0;
    const bool raise = step_ < 3 && (lead <= 20 || (step_ < 0 && lead <= 22));
    const bool lower = step_ > -3 && (step_ > 0 ? lead >= 25 : lead >= 26);
    pending_ = raise ? 1 : lower ? -1 : 0;
  }
  ++count_;
  return y * std::ldexp(1.0, step_);
}

// ----------------------------------------------------------------------------
// Carrier loop
// ----------------------------------------------------------------------------
int decide_octant(cplx z, int modulation, int parity) {
  if (modulation == kBpsk) {
    if (parity == 0) return z.real() + z.imag() >= 0 ? 1 : 5;
    return z.imag() - z.real() >= 0 ? 3 : 7;
  }
  if (modulation == kQpsk) return z.real() >= 0 ? (z.imag() >= 0 ? 1 : 7) : (z.imag() >= 0 ? 3 : 5);
  return int(std::lround(std::arg(z) / (kPi / 4))) & 7;
}

cplx CarrierLoopModel::process(cplx y, int kind, int index, int modulation, bool load, double load_phase,
                               double load_freq, bool sat) {
  if (load) {
    theta_ = load_phase;
    f_ = load_freq;
    e_prev_ = 0;
    active_ = true;
    frame_modulation_ = modulation;
  }
  const double e_used = sat ? 0 : e_prev_;
  if (!active_) return y;
  double correction = 0;
  if (pending_wait_ == 0) {
    correction = pending_;
    pending_ = 0;
  }
  if (pending_wait_ >= 0) --pending_wait_;
  const cplx z = y * rotate(-theta_);

  // detector output of this symbol, applied at the next one
  double e = 0;
  const bool directed = kind == kKindHdr || kind == kKindData;
  if (directed && !sat) {
    const int mod = kind == kKindHdr ? kBpsk : modulation;
    const int k = decide_octant(z, mod, index & 1);
    e = std::imag(z * std::polar(1.0, -k * kPi / 4));
    const double scale = mod == kBpsk ? 50 : mod == kQpsk ? 86 : 164;
    const double u = std::min(std::fabs(e) * 4096 * scale / 32, 65535.0);
    level_ += (u - level_) / 128;
    if (level_ < 3277) locked_ = true;
    if (level_ > 3686) locked_ = false;
  }
  theta_ += f_ + e_used * std::ldexp(1.0, -kp_) + correction;
  f_ += e_used * std::ldexp(1.0, -(ki_ + 6));
  e_prev_ = e;

  // block estimate over 32 known symbols
  if (kind == kKindSof || kind == kKindPilot) {
    if (index == 0) {
      block_ = 0;
      block_sat_ = false;
      block_modulation_ = frame_modulation_;
    }
    block_ += z * std::conj(known_point(kind, index));
    block_sat_ |= sat;
    if (index == kSofLen - 1 && !block_sat_) {
      const int m = block_modulation_ == k8psk ? 8 : block_modulation_ == kQpsk ? 4 : 2;
      const double step = kTwoPi / m;
      const int k = int(std::lround(std::arg(block_) / step));
      const cplx rot = block_ * std::polar(1.0, -k * step);
      // the whole decision sector of k is near, tan(pi/M) for M = 8 and 4
      const bool near = rot.real() >= 0 && (m == 2 || std::fabs(rot.imag()) <= std::tan(kPi / m) * rot.real());
      if (near) {
        const int octants = ((k * 8 / m) % 8 + 8) % 8;
        pending_ = wrap_cycles(k / double(m)) + rot.imag() / kSofLen / (2 * kTwoPi);
        pending_wait_ = 1;
        slips_ += octants != 0;
      }
    }
  }
  return z;
}

// ----------------------------------------------------------------------------
// SNR estimator
// ----------------------------------------------------------------------------
void SnrModel::process(cplx z, int kind, int index, int modulation, bool first, bool sat) {
  if (first && pending_) {
    nv_ += (header_ - nv_) / 4;
    pending_ = false;
    return;
  }
  cplx reference;
  if (kind == kKindSof || kind == kKindPilot) {
    reference = known_point(kind, index);
  } else if (kind == kKindData) {
    int bits[3] = {0, 0, 0};
    slice(modulation, z, index, bits);
    reference = modulation == kBpsk   ? map_pi2_bpsk(bits[0], index)
                : modulation == k8psk ? map_8psk(bits[0], bits[1], bits[2])
                                      : map_qpsk(bits[0], bits[1]);
  } else {
    return;
  }
  if (sat) return;
  const cplx error(std::clamp(z.real() - reference.real(), -1.0, 1.0), std::clamp(z.imag() - reference.imag(), -1.0, 1.0));
  nv_ += (std::min(std::norm(error), 65535.0 / 65536) - nv_) / 64;
}

}  // namespace sir
