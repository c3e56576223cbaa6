// ============================================================================
// sir_bch.cpp : header code model, shortened BCH (36,18)
// ============================================================================
#include "sir_bch.h"

namespace sir {

// ----------------------------------------------------------------------------
// Field
// ----------------------------------------------------------------------------
Gf64::Gf64() {
  uint8_t value = 1;
  log_.fill(-1);
  for (int power = 0; power < 63; ++power) {
    exp_[power] = value;
    log_[value] = power;
    value <<= 1;
    if (value & 0x40) value ^= 0x43;
  }
}

uint8_t Gf64::mul(uint8_t a, uint8_t b) const {
  if (a == 0 || b == 0) return 0;
  return exp(log_[a] + log_[b]);
}

uint8_t Gf64::inv(uint8_t a) const { return exp(63 - log_[a]); }

const Gf64 &gf64() {
  static const Gf64 field;
  return field;
}

// ----------------------------------------------------------------------------
// Generator polynomial
// ----------------------------------------------------------------------------
namespace {

// Polynomials over GF(2^6), coefficient i at index i
using FieldPoly = std::array<uint8_t, 32>;

uint32_t minimal_polynomial(int power) {
  const Gf64 &f = gf64();
  FieldPoly poly{};
  poly[0] = 1;
  int degree = 0;
  int conjugate = power % 63;
  do {
    // multiply by (x + alpha^conjugate)
    uint8_t root = f.exp(conjugate);
    FieldPoly next{};
    for (int i = 0; i <= degree; ++i) {
      next[i + 1] ^= poly[i];
      next[i] ^= f.mul(poly[i], root);
    }
    poly = next;
    ++degree;
    conjugate = (conjugate * 2) % 63;
  } while (conjugate != power % 63);

  uint32_t bits = 0;
  for (int i = 0; i <= degree; ++i) {
    if (poly[i] > 1) return 0;
    bits |= uint32_t(poly[i]) << i;
  }
  return bits;
}

uint64_t gf2_mul(uint64_t a, uint64_t b) {
  uint64_t product = 0;
  for (int i = 0; i < 64; ++i)
    if ((b >> i) & 1) product ^= a << i;
  return product;
}

}  // namespace

uint32_t bch_generator() {
  static const uint32_t generator = [] {
    uint64_t m1 = minimal_polynomial(1);
    uint64_t m3 = minimal_polynomial(3);
    uint64_t m5 = minimal_polynomial(5);
    return uint32_t(gf2_mul(gf2_mul(m1, m3), m5));
  }();
  return generator;
}

// ----------------------------------------------------------------------------
// Systematic encoder
// ----------------------------------------------------------------------------
uint64_t bch_encode(uint32_t header_bits) {
  const uint64_t generator = bch_generator();
  uint64_t message = uint64_t(header_bits & 0x3FFFF) << 18;
  uint64_t remainder = message;
  for (int bit = 35; bit >= 18; --bit)
    if ((remainder >> bit) & 1) remainder ^= generator << (bit - 18);
  return message | remainder;
}

// ----------------------------------------------------------------------------
// Decoder: syndromes, Berlekamp-Massey, Chien search over kept positions
// ----------------------------------------------------------------------------
HeaderDecode bch_decode(uint64_t received) {
  const Gf64 &f = gf64();
  HeaderDecode result;

  // syndromes
  bool all_zero = true;
  for (int j = 1; j <= 2 * kHdrT; ++j) {
    uint8_t s = 0;
    for (int i = 0; i < kHdrN; ++i)
      if ((received >> i) & 1) s ^= f.exp(i * j);
    result.syndromes[j] = s;
    if (s) all_zero = false;
  }
  if (all_zero) {
    result.ok = true;
    result.codeword = received;
    result.header_bits = uint32_t(received >> 18) & 0x3FFFF;
    return result;
  }

  // Berlekamp-Massey over all six syndromes, locator kept to degree 6
  std::array<uint8_t, 8> locator{}, previous{}, scratch{};
  locator[0] = 1;
  previous[0] = 1;
  int length = 0;
  int shift = 1;
  uint8_t previous_disc = 1;
  for (int n = 0; n < 2 * kHdrT; ++n) {
    uint8_t disc = result.syndromes[n + 1];
    for (int i = 1; i <= length; ++i)
      disc ^= f.mul(locator[i], result.syndromes[n + 1 - i]);
    if (disc == 0) {
      ++shift;
      continue;
    }
    uint8_t factor = f.mul(disc, f.inv(previous_disc));
    scratch = locator;
    for (int i = 0; i + shift < 8; ++i) locator[i + shift] ^= f.mul(factor, previous[i]);
    if (2 * length <= n) {
      length = n + 1 - length;
      previous = scratch;
      previous_disc = disc;
      shift = 1;
    } else {
      ++shift;
    }
  }
  result.reg_length = length;
  int degree = 0;
  for (int i = 0; i < 8; ++i)
    if (locator[i]) degree = i;
  result.degree = degree;

  // roots at alpha^-i mark an error at position i
  uint64_t error = 0;
  int roots = 0;
  for (int i = 0; i < kHdrN; ++i) {
    uint8_t x = f.exp(-i);
    uint8_t value = 0;
    uint8_t x_power = 1;
    for (int k = 0; k <= degree; ++k) {
      value ^= f.mul(locator[k], x_power);
      x_power = f.mul(x_power, x);
    }
    if (value == 0) {
      ++roots;
      error |= uint64_t(1) << i;
    }
  }
  result.roots = roots;

  if (length > kHdrT || degree != length || roots != degree) return result;
  result.ok = true;
  result.corrections = roots;
  result.codeword = received ^ error;
  result.header_bits = uint32_t(result.codeword >> 18) & 0x3FFFF;
  return result;
}

}  // namespace sir
