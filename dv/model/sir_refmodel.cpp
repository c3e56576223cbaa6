// ============================================================================
// sir_refmodel.cpp : transaction-level reference model of the block
// ============================================================================
#include "sir_refmodel.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

namespace sir {

// ----------------------------------------------------------------------------
// TUSER
// ----------------------------------------------------------------------------
Tuser unpack_tuser(uint32_t v) {
  Tuser t;
  t.sof = v & 1;
  t.header = (v >> 1) & 0x3FFFF;
  t.corrections = (v >> 19) & 3;
  t.sat = (v >> 21) & 1;
  t.slip = (v >> 22) & 1;
  t.lock_lost = (v >> 23) & 1;
  t.trunc = (v >> 24) & 1;
  t.nllr = (v >> 25) & 15;
  return t;
}

uint32_t pack_tuser(const Tuser &t) {
  return uint32_t(t.sof) | (t.header & 0x3FFFF) << 1 | uint32_t(t.corrections & 3) << 19 | uint32_t(t.sat) << 21 |
         uint32_t(t.slip) << 22 | uint32_t(t.lock_lost) << 23 | uint32_t(t.trunc) << 24 | uint32_t(t.nllr & 15) << 25;
}

// ----------------------------------------------------------------------------
// Frame prediction
// ----------------------------------------------------------------------------
ExpectedFrame predict(const FrameRecord &sent) {
  ExpectedFrame e;
  e.carrier = sent.carrier;
  e.index = sent.index;
  HeaderDecode decoded = bch_decode(sent.codeword);
  e.delivered = decoded.ok && unpack_header(decoded.header_bits).modulation != kReserved;
  if (!e.delivered) return e;
  e.header = decoded.header_bits;
  e.corrections = decoded.corrections;
  e.fields = unpack_header(decoded.header_bits);
  e.data_symbols = data_symbols(e.fields);
  e.llrs = e.data_symbols * bits_per_symbol(e.fields.modulation);
  e.beats = (e.llrs + kLlrPerBeat - 1) / kLlrPerBeat;
  e.last_beat_llrs = e.llrs - (e.beats - 1) * kLlrPerBeat;
  // a miscorrected header describes another frame, so its bits are unknown
  if (decoded.header_bits == sent.header) e.bits = &sent.bits;
  return e;
}

// ----------------------------------------------------------------------------
// Demapper
// ----------------------------------------------------------------------------
namespace {
int64_t max4(int64_t a, int64_t b, int64_t c, int64_t d) { return std::max(std::max(a, b), std::max(c, d)); }
int64_t clamp64(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : x > hi ? hi : x; }
}  // namespace

void metric_differences(int modulation, int i, int q, int r, int64_t *d) {
  const int64_t a = 256LL * i, b = 256LL * q, cp = 181LL * (i + q), dp = 181LL * (q - i);
  if (modulation == kBpsk) {
    d[0] = r ? 2 * dp : 2 * cp;
  } else if (modulation == kQpsk) {
    d[0] = 362LL * i;
    d[1] = 362LL * q;
  } else {
    d[0] = std::max(std::llabs(a), std::llabs(cp)) - std::max(std::llabs(b), std::llabs(dp));
    d[1] = max4(a, cp, b, -dp) - max4(-a, -cp, dp, -b);
    d[2] = max4(cp, -a, b, dp) - max4(a, -cp, -dp, -b);
  }
}

Point constellation_point(int modulation, const int *bits, int r) {
  static const Point p8[8] = {{kSymDiag, kSymDiag},   {kSymOne, 0},           {-kSymOne, 0}, {-kSymDiag, -kSymDiag},
                              {0, kSymOne},           {kSymDiag, -kSymDiag},  {-kSymDiag, kSymDiag}, {0, -kSymOne}};
  if (modulation == kBpsk) {
    int sign = bits[0] ? -1 : 1;
    return r ? Point{-sign * kSymDiag, sign * kSymDiag} : Point{sign * kSymDiag, sign * kSymDiag};
  }
  if (modulation == kQpsk) return {bits[0] ? -kSymDiag : kSymDiag, bits[1] ? -kSymDiag : kSymDiag};
  return p8[(bits[0] << 2) | (bits[1] << 1) | bits[2]];
}

uint32_t reciprocal_seed(int index) { return uint32_t(((1u << 19) + 65 + 2 * index) / (130 + 4 * index)); }

void reciprocal(uint32_t nv, uint32_t *y1, int *p) {
  uint32_t v = std::max<uint32_t>(nv, 64);
  int lead = 15;
  while (!((v >> lead) & 1)) --lead;
  uint32_t m = v << (15 - lead);
  uint64_t y0 = reciprocal_seed((m >> 10) & 31);
  uint64_t u = uint64_t(m) * y0;
  uint64_t t = ((1ULL << 28) - u) >> 12;
  *y1 = uint32_t((y0 * t) >> 12);
  *p = lead;
}

int scale_llr(int64_t d, uint32_t y1, int p, int gain) {
  uint64_t s = (uint64_t(gain) * y1) >> 8;
  uint64_t m = uint64_t(std::llabs(d)) >> 9;
  uint64_t product = m * s;
  int64_t mag = int64_t((product + (1ULL << (3 + p))) >> (4 + p));
  mag = clamp64(mag, 1, kLlrMax);
  return d < 0 ? -int(mag) : int(mag);
}

void DemapperModel::restart() {
  nv_ = 16384;
  hpend_ = false;
  hnv_ = 0;
}

void DemapperModel::header_variance(uint32_t value) {
  hnv_ = value & 0xFFFF;
  hpend_ = true;
}

DemapOutput DemapperModel::process(const DemapInput &in, int gain) {
  DemapOutput out;
  const int r = in.index & 1;
  const bool known = in.kind == kDmSof || in.kind == kDmPilot;
  const bool data = in.kind == kDmData && !in.discard && in.modulation != kReserved;
  const bool update = known || data;

  // reference point and hard decisions
  int bits[3] = {0, 0, 0};
  int64_t d[3] = {0, 0, 0};
  int modulation = known ? int(kBpsk) : in.modulation;
  if (known) {
    uint32_t word = in.kind == kDmSof ? kSofWord : kPilotWord;
    bits[0] = (word >> (31 - (in.index & 31))) & 1;
  } else if (data) {
    metric_differences(modulation, in.i, in.q, r, d);
    for (int k = 0; k < bits_per_symbol(modulation); ++k) bits[k] = d[k] < 0;
  }

  // variance step
  if (in.first && hpend_) {
    nv_ = uint32_t(int64_t(nv_) + ((int64_t(hnv_) - int64_t(nv_)) >> 2));
    hpend_ = false;
  } else if (update && in.sat) {
    out.skipped = true;
  } else if (update) {
    Point ref = constellation_point(modulation, bits, r);
    int64_t ei = clamp64(in.i - ref.i, -4096, 4096), eq = clamp64(in.q - ref.q, -4096, 4096);
    int64_t x = std::min<int64_t>(65535, (ei * ei + eq * eq) >> 8);
    nv_ = uint32_t(int64_t(nv_) + ((x - int64_t(nv_)) >> 6));
  }

  if (!data) return out;
  uint32_t y1;
  int p;
  reciprocal(nv_, &y1, &p);
  out.emitted = true;
  out.count = bits_per_symbol(modulation);
  for (int k = 0; k < out.count; ++k) out.llr[k] = scale_llr(d[k], y1, p, gain);
  return out;
}

// ----------------------------------------------------------------------------
// Theoretical BER table
// ----------------------------------------------------------------------------
bool BerTable::load(const std::string &path) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream row(line);
    double esn0, b, q, p8;
    if (row >> esn0 >> b >> q >> p8) {
      esn0_.push_back(esn0);
      rate_[0].push_back(b);
      rate_[1].push_back(q);
      rate_[2].push_back(p8);
    }
  }
  return esn0_.size() > 10;
}

double BerTable::ber(int modulation, double esn0_db) const {
  const std::vector<double> &r = rate_[modulation > 2 ? 2 : modulation];
  if (esn0_db <= esn0_.front()) return r.front();
  if (esn0_db >= esn0_.back()) return r.back();
  size_t k = 1;
  while (esn0_[k] < esn0_db) ++k;
  double w = (esn0_db - esn0_[k - 1]) / (esn0_[k] - esn0_[k - 1]);
  double low = std::log(std::max(r[k - 1], 1e-300));
  double high = std::log(std::max(r[k], 1e-300));
  return std::exp(low + w * (high - low));
}

double BerTable::esn0_at(int modulation, double target) const {
  double low = esn0_.front(), high = esn0_.back();
  for (int n = 0; n < 60; ++n) {
    double mid = 0.5 * (low + high);
    if (ber(modulation, mid) > target) low = mid;
    else high = mid;
  }
  return 0.5 * (low + high);
}

const BerTable &ber_table() {
  static BerTable table;
  static bool loaded = false;
  if (!loaded) {
    const char *root = std::getenv("SIR_ROOT");
    std::string base = root ? std::string(root) + "/" : std::string();
    loaded = table.load(base + "dv/tests/cases/top_ber_theory.txt");
    if (!loaded) {
      std::fprintf(stderr, "error: cannot read dv/tests/cases/top_ber_theory.txt\n");
      std::exit(2);
    }
  }
  return table;
}

long error_bound(double mean) { return long(std::ceil(mean + 4 * std::sqrt(mean) + 3)); }

long error_bound(int modulation, double esn0_db, double loss_db, long bits) {
  return error_bound(ber_table().ber(modulation, esn0_db - loss_db) * double(bits));
}

LossEstimate estimate_loss(int modulation, double esn0_db, const std::vector<long> &frame_bits,
                           const std::vector<long> &frame_errors, double z) {
  LossEstimate e;
  const size_t n = std::min(frame_bits.size(), frame_errors.size());
  for (size_t k = 0; k < n; ++k) {
    e.bits += frame_bits[k];
    e.errors += frame_errors[k];
  }
  e.frames = long(n);
  if (e.bits == 0) return e;
  const double bits = double(e.bits);
  e.ber = double(e.errors) / bits;

  // ratio estimator over frames
  double spread = 0;
  for (size_t k = 0; k < n; ++k) {
    const double residual = double(frame_errors[k]) - e.ber * double(frame_bits[k]);
    spread += residual * residual;
  }
  const double batch = n > 1 ? std::sqrt(spread * double(n) / double(n - 1)) / bits : 0;
  const double poisson = std::sqrt(double(std::max(e.errors, 1L))) / bits;
  e.ber_sigma = std::max(batch, poisson);

  const BerTable &table = ber_table();
  auto loss_at = [&](double ber) { return esn0_db - table.esn0_at(modulation, std::max(ber, 1e-12)); };
  e.loss_db = loss_at(e.ber);
  e.loss_low_db = loss_at(e.ber - z * e.ber_sigma);
  e.loss_high_db = loss_at(e.ber + z * e.ber_sigma);
  e.sigma_db = 0.5 * (loss_at(e.ber + e.ber_sigma) - loss_at(std::max(e.ber - e.ber_sigma, 1e-12)));
  return e;
}

}  // namespace sir
