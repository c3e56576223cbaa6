// ============================================================================
// spur_fft.cpp : worst spur of a captured complex tone, by FFT
// ============================================================================

#include <algorithm>
#include <cmath>
#include <complex>
#include <map>
#include <vector>

namespace {

using Sample = std::complex<double>;

std::map<int, std::vector<Sample>> captures;

void fft(std::vector<Sample>& data) {
  const size_t n = data.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    const double angle = -2.0 * M_PI / static_cast<double>(len);
    const Sample step(std::cos(angle), std::sin(angle));
    for (size_t start = 0; start < n; start += len) {
      Sample twiddle(1.0, 0.0);
      for (size_t k = 0; k < len / 2; ++k) {
        const Sample even = data[start + k];
        const Sample odd = data[start + k + len / 2] * twiddle;
        data[start + k] = even + odd;
        data[start + k + len / 2] = even - odd;
        twiddle *= step;
      }
    }
  }
}

}  // namespace

extern "C" void spur_clear(int lane) { captures[lane].clear(); }

extern "C" void spur_push(int lane, int re, int im) {
  captures[lane].emplace_back(static_cast<double>(re), static_cast<double>(im));
}

// Carrier to worst spur in dB over a coherent record (length a power of two).
// Returns a negative value when the record is unusable.
extern "C" double spur_measure(int lane) {
  std::vector<Sample> data = captures[lane];
  const size_t n = data.size();
  if (n < 2 || (n & (n - 1)) != 0) return -1.0;
  fft(data);
  size_t carrier = 0;
  double carrier_power = 0.0;
  for (size_t k = 0; k < n; ++k) {
    const double power = std::norm(data[k]);
    if (power > carrier_power) {
      carrier_power = power;
      carrier = k;
    }
  }
  double spur_power = 0.0;
  for (size_t k = 0; k < n; ++k) {
    if (k != carrier) spur_power = std::max(spur_power, std::norm(data[k]));
  }
  if (spur_power <= 0.0) return 300.0;
  return 10.0 * std::log10(carrier_power / spur_power);
}
