// ============================================================================
// sir_bch.h : header code model, shortened BCH (36,18)
// ============================================================================
#pragma once

#include <array>
#include <cstdint>

namespace sir {

constexpr int kHdrN = 36;
constexpr int kHdrK = 18;
constexpr int kHdrT = 3;

// ----------------------------------------------------------------------------
// GF(2^6) from x^6 + x + 1
// ----------------------------------------------------------------------------
class Gf64 {
 public:
  Gf64();
  uint8_t exp(int power) const { return exp_[((power % 63) + 63) % 63]; }
  int log(uint8_t value) const { return log_[value]; }
  uint8_t mul(uint8_t a, uint8_t b) const;
  uint8_t inv(uint8_t a) const;

 private:
  std::array<uint8_t, 63> exp_;
  std::array<int, 64> log_;
};

const Gf64 &gf64();

// Generator polynomial, bit i is the coefficient of x^i (degree 18)
uint32_t bch_generator();

// Bit i of a codeword is c_i. The 18 header bits are c_35 down to c_18.
uint64_t bch_encode(uint32_t header_bits);

struct HeaderDecode {
  bool ok = false;
  uint32_t header_bits = 0;  // 18 bits, valid when ok
  int corrections = 0;
  uint64_t codeword = 0;     // corrected codeword, valid when ok
  int reg_length = 0;        // Berlekamp-Massey register length
  int degree = 0;            // locator degree
  int roots = 0;             // Chien roots among the kept positions
  std::array<uint8_t, 7> syndromes{};  // S1..S6 at index 1..6
};

HeaderDecode bch_decode(uint64_t received);

}  // namespace sir
