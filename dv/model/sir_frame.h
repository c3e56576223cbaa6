// ============================================================================
// sir_frame.h : frame builder and symbol mapping
// ============================================================================
#pragma once

#include <complex>
#include <cstdint>
#include <random>
#include <vector>

namespace sir {

using cplx = std::complex<double>;

enum Modulation { kBpsk = 0, kQpsk = 1, k8psk = 2, kReserved = 3 };

enum SymbolKind { kKindGap = 0, kKindSof = 1, kKindHdr = 2, kKindData = 3, kKindPilot = 4 };

constexpr int kSofLen = 32;
constexpr int kHdrLen = 36;
constexpr int kPilotLen = 32;
constexpr int kBlockLen = 1024;
constexpr uint32_t kSofWord = 0x65D02A49;  // first symbol is bit 31
constexpr uint32_t kPilotWord = 0x00000000;

// a frame sent with the reserved value carries QPSK data
inline int bits_per_symbol(int modulation) { return modulation == k8psk ? 3 : modulation == kBpsk ? 1 : 2; }

// ----------------------------------------------------------------------------
// Header fields
// ----------------------------------------------------------------------------
struct HeaderFields {
  int modulation = kQpsk;
  int code = 0;
  bool pilots = false;
  int length = 0;  // data is (length + 1) * 1024 symbols
  int stream = 0;
};

uint32_t pack_header(const HeaderFields &fields);
HeaderFields unpack_header(uint32_t bits);
int data_symbols(const HeaderFields &fields);
int frame_symbols(const HeaderFields &fields);

// ----------------------------------------------------------------------------
// Mapping
// ----------------------------------------------------------------------------
// index is the symbol position counted from the first SOF symbol
cplx map_pi2_bpsk(int bit, long index);
cplx map_qpsk(int b0, int b1);
cplx map_8psk(int b0, int b1, int b2);

// Hard decisions of a data symbol, first LLR bit first
void slice(int modulation, cplx symbol, long index, int *bits);

// ----------------------------------------------------------------------------
// Frames
// ----------------------------------------------------------------------------
struct FrameSpec {
  HeaderFields fields;
  uint64_t header_flip = 0;  // codeword bits inverted on the air
  int gap_before = 0;        // filler symbols ahead of the SOF
  int trim = 0;              // last data symbols left off the air, so the next SOF comes early
  // QPSK frames: data symbols of the first block at which the SOF and a
  // header word that the decoder refuses are sent again, as data. A negative
  // start places the copy's first symbols in the header, which keeps them.
  std::vector<int> sof_copies;
};

struct FrameRecord {
  int carrier = 0;
  int index = 0;                // frame number on its carrier
  FrameSpec spec;
  uint32_t header = 0;          // 18 header bits as sent
  uint64_t codeword = 0;        // 36 bits on the air, flips included
  long first_symbol = 0;        // position of the first SOF symbol in the carrier stream
  std::vector<uint8_t> bits;    // data bits in LLR order
};

class FrameBuilder {
 public:
  FrameBuilder(int carrier, uint64_t seed);
  // Appends the frame's symbols to out and returns its record
  FrameRecord build(const FrameSpec &spec, long stream_position, std::vector<cplx> &out,
                    std::vector<uint8_t> *kinds = nullptr);

 private:
  int carrier_;
  int count_ = 0;
  std::mt19937_64 rng_;
};

}  // namespace sir
