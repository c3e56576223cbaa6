// ============================================================================
// sir_frame.cpp : frame builder and symbol mapping
// ============================================================================
#include "sir_frame.h"

#include <algorithm>
#include <cmath>

#include "sir_bch.h"

namespace sir {

// ----------------------------------------------------------------------------
// Header fields
// ----------------------------------------------------------------------------
uint32_t pack_header(const HeaderFields &f) {
  return (uint32_t(f.modulation & 3) << 16) | (uint32_t(f.code & 7) << 13) | (uint32_t(f.pilots) << 12) |
         (uint32_t(f.length & 31) << 7) | uint32_t(f.stream & 127);
}

HeaderFields unpack_header(uint32_t bits) {
  HeaderFields f;
  f.modulation = (bits >> 16) & 3;
  f.code = (bits >> 13) & 7;
  f.pilots = (bits >> 12) & 1;
  f.length = (bits >> 7) & 31;
  f.stream = bits & 127;
  return f;
}

int data_symbols(const HeaderFields &f) { return (f.length + 1) * kBlockLen; }

int frame_symbols(const HeaderFields &f) {
  int pilots = f.pilots ? f.length * kPilotLen : 0;
  return kSofLen + kHdrLen + data_symbols(f) + pilots;
}

// ----------------------------------------------------------------------------
// Mapping
// ----------------------------------------------------------------------------
namespace {
const double kPi = 3.14159265358979323846;
const double kRoot2 = 0.70710678118654752440;

// Gray 8PSK, point angle in units of pi/4 for bits b0 b1 b2
const int k8pskAngle[8] = {1, 0, 4, 5, 2, 7, 3, 6};
}  // namespace

cplx map_pi2_bpsk(int bit, long index) {
  cplx point = (index & 1) ? cplx(-kRoot2, kRoot2) : cplx(kRoot2, kRoot2);
  return bit ? -point : point;
}

cplx map_qpsk(int b0, int b1) { return cplx(b0 ? -kRoot2 : kRoot2, b1 ? -kRoot2 : kRoot2); }

cplx map_8psk(int b0, int b1, int b2) {
  int value = (b0 << 2) | (b1 << 1) | b2;
  return std::polar(1.0, k8pskAngle[value] * kPi / 4);
}

void slice(int modulation, cplx symbol, long index, int *bits) {
  if (modulation == kBpsk) {
    cplx point = map_pi2_bpsk(0, index);
    bits[0] = std::real(symbol * std::conj(point)) < 0;
  } else if (modulation == kQpsk) {
    bits[0] = symbol.real() < 0;
    bits[1] = symbol.imag() < 0;
  } else {
    double angle = std::arg(symbol);
    int sector = int(std::lround(angle / (kPi / 4))) & 7;
    for (int value = 0; value < 8; ++value)
      if (k8pskAngle[value] == sector) {
        bits[0] = (value >> 2) & 1;
        bits[1] = (value >> 1) & 1;
        bits[2] = value & 1;
      }
  }
}

// ----------------------------------------------------------------------------
// Frame builder
// ----------------------------------------------------------------------------
FrameBuilder::FrameBuilder(int carrier, uint64_t seed) : carrier_(carrier), rng_(seed) {}

FrameRecord FrameBuilder::build(const FrameSpec &spec, long position, std::vector<cplx> &out,
                                std::vector<uint8_t> *kinds) {
  FrameRecord rec;
  rec.carrier = carrier_;
  rec.index = count_++;
  rec.spec = spec;
  rec.header = pack_header(spec.fields);
  rec.codeword = bch_encode(rec.header) ^ spec.header_flip;

  auto push = [&](cplx symbol, SymbolKind kind) {
    out.push_back(symbol);
    if (kinds) kinds->push_back(uint8_t(kind));
  };

  // filler
  for (int n = 0; n < spec.gap_before; ++n) push(map_qpsk(rng_() & 1, rng_() & 1), kKindGap);
  rec.first_symbol = position + spec.gap_before;

  // SOF and header
  long index = 0;
  for (int n = 0; n < kSofLen; ++n, ++index) push(map_pi2_bpsk((kSofWord >> (31 - n)) & 1, index), kKindSof);
  for (int n = 0; n < kHdrLen; ++n, ++index)
    push(map_pi2_bpsk((rec.codeword >> (kHdrLen - 1 - n)) & 1, index), kKindHdr);

  // SOF copies in the data, each followed by a refused header word. A copy
  // that starts in the header sends only its symbols that fall in the data,
  // inverted where needed to follow the last header symbol as the SOF does.
  std::vector<int> forced(kBlockLen, -1);
  if (spec.fields.modulation == kQpsk && !spec.sof_copies.empty()) {
    uint64_t refused = bch_encode(rec.header ^ 0x2A5A5);
    for (int a = 0; a < kHdrLen && bch_decode(refused).ok; ++a) refused ^= 0xFULL << (a % 33);
    for (int start : spec.sof_copies) {
      int invert = 0;
      if (start < 0 && start + kSofLen > 0)
        invert = int(rec.codeword & 1) ^ int((kSofWord >> (31 - (-start - 1))) & 1);
      for (int n = 0; n < kSofLen + kHdrLen; ++n) {
        if (start + n < 0 || start + n >= kBlockLen) continue;
        forced[size_t(start + n)] = n < kSofLen ? int((kSofWord >> (31 - n)) & 1) ^ invert
                                                : int((refused >> (kHdrLen - 1 - (n - kSofLen))) & 1);
      }
    }
  }

  // data and pilot blocks
  const int modulation = spec.fields.modulation;
  const int bps = bits_per_symbol(modulation);
  const int blocks = spec.fields.length + 1;
  for (int block = 0; block < blocks; ++block) {
    // a trimmed frame has no bits for the symbols left off, so they are never compared
    const int length = block + 1 < blocks ? kBlockLen : kBlockLen - spec.trim;
    for (int n = 0; n < length; ++n, ++index) {
      int b[3] = {0, 0, 0};
      for (int k = 0; k < bps; ++k) b[k] = int(rng_() & 1);
      if (block == 0 && forced[size_t(n)] >= 0) {
        const cplx point = map_pi2_bpsk(forced[size_t(n)], index);
        b[0] = point.real() < 0;
        b[1] = point.imag() < 0;
      }
      for (int k = 0; k < bps; ++k) rec.bits.push_back(uint8_t(b[k]));
      cplx symbol = modulation == kBpsk   ? map_pi2_bpsk(b[0], index)
                    : modulation == k8psk ? map_8psk(b[0], b[1], b[2])
                                          : map_qpsk(b[0], b[1]);
      push(symbol, kKindData);
    }
    if (spec.fields.pilots && block + 1 < blocks)
      for (int n = 0; n < kPilotLen; ++n, ++index)
        push(map_pi2_bpsk((kPilotWord >> (31 - n)) & 1, index), kKindPilot);
  }
  return rec;
}

}  // namespace sir
