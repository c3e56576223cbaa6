// ============================================================================
// sir_refmodel.h : transaction-level reference model of the block
// ============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "sir_bch.h"
#include "sir_frame.h"

namespace sir {

constexpr int kLlrPerBeat = 10;
constexpr int kLlrMax = 31;

// ----------------------------------------------------------------------------
// TUSER layout
// ----------------------------------------------------------------------------
struct Tuser {
  bool sof = false;
  uint32_t header = 0;
  int corrections = 0;
  bool sat = false;
  bool slip = false;
  bool lock_lost = false;
  bool trunc = false;
  int nllr = 0;
};

Tuser unpack_tuser(uint32_t value);
uint32_t pack_tuser(const Tuser &t);

// ----------------------------------------------------------------------------
// What the block must deliver for one sent frame
// ----------------------------------------------------------------------------
struct ExpectedFrame {
  int carrier = 0;
  int index = 0;
  bool delivered = false;     // false when the header must fail
  uint32_t header = 0;        // decoded header bits
  int corrections = 0;
  HeaderFields fields;
  int data_symbols = 0;
  int llrs = 0;
  int beats = 0;
  int last_beat_llrs = 0;
  const std::vector<uint8_t> *bits = nullptr;
};

ExpectedFrame predict(const FrameRecord &sent);

// ----------------------------------------------------------------------------
// Demapper arithmetic, bit-exact
// ----------------------------------------------------------------------------
// Hard decision carried by an LLR: a positive LLR means bit 0
inline int llr_bit(int llr) { return llr < 0 ? 1 : 0; }

constexpr int kSymOne = 4096;
constexpr int kSymDiag = 2896;

struct Point {
  int i = 0;
  int q = 0;
};

// metric differences D of b0..b2 for a symbol in Q3.12, parity r for pi/2-BPSK
void metric_differences(int modulation, int i, int q, int r, int64_t *d);
Point constellation_point(int modulation, const int *bits, int r);
uint32_t reciprocal_seed(int index);
// y1 and p of the reciprocal, 1/v is about y1 * 2^-(15 + p)
void reciprocal(uint32_t nv, uint32_t *y1, int *p);
int scale_llr(int64_t d, uint32_t y1, int p, int gain);

enum DemapKind { kDmNone = 0, kDmSof = 1, kDmHdr = 2, kDmData = 3, kDmPilot = 4 };

struct DemapInput {
  int kind = kDmNone;
  int index = 0;
  int modulation = 0;
  int i = 0;
  int q = 0;
  bool first = false;
  bool sat = false;
  bool discard = false;
};

struct DemapOutput {
  bool emitted = false;
  bool skipped = false;
  int count = 0;
  int llr[3] = {0, 0, 0};
};

class DemapperModel {
 public:
  void restart();
  void header_variance(uint32_t value);
  DemapOutput process(const DemapInput &in, int gain);
  uint32_t variance() const { return nv_; }

 private:
  uint32_t nv_ = 16384;
  uint32_t hnv_ = 0;
  bool hpend_ = false;
};

// ----------------------------------------------------------------------------
// Error bounds
// ----------------------------------------------------------------------------
class BerTable {
 public:
  bool load(const std::string &path);
  double ber(int modulation, double esn0_db) const;
  double esn0_at(int modulation, double ber) const;

 private:
  std::vector<double> esn0_;
  std::vector<double> rate_[3];
};

const BerTable &ber_table();

// Most bit errors allowed in n bits at esn0_db for a receiver with loss_db of
// implementation loss, with room for four standard deviations
long error_bound(int modulation, double esn0_db, double loss_db, long bits);
long error_bound(double mean_errors);

// ----------------------------------------------------------------------------
// Implementation loss
// ----------------------------------------------------------------------------
// The loss is the Es/N0 sent less the Es/N0 at which theory reaches the
// measured BER. The spread of the BER is the larger of the Poisson spread of
// the error count and the spread between frames (batch means, one batch a
// frame), and the interval is the BER plus and minus z of it.
struct LossEstimate {
  long bits = 0;
  long errors = 0;
  long frames = 0;
  double ber = 0;
  double ber_sigma = 0;
  double loss_db = 0;
  double loss_low_db = 0;   // at the BER less z sigma
  double loss_high_db = 0;  // at the BER plus z sigma
  double sigma_db = 0;      // one sigma of the BER, converted at the measured point
};

LossEstimate estimate_loss(int modulation, double esn0_db, const std::vector<long> &frame_bits,
                           const std::vector<long> &frame_errors, double z);

}  // namespace sir
