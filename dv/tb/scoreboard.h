// ============================================================================
// scoreboard.h : frame assembly and comparison with the model
// ============================================================================
#pragma once

#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

#include "bench.h"
#include "sir_refmodel.h"

namespace tb {

constexpr int kCarriers = 16;
constexpr int kTuserEqRange = 29;

struct OutFrame {
  int dest = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  sir::Tuser first;         // TUSER of the first beat
  std::vector<Beat> beats;
  std::vector<int> llrs;
  bool closed = false;
  bool truncated = false;
  bool slip = false;
  bool sat = false;
  bool lock_lost = false;
  bool eq_range = false;  // TUSER bit 29, equalizer shift past its window range
};

struct CarrierResult {
  int frames_checked = 0;
  long bits = 0;
  long bit_errors = 0;
  long bound = 0;
  int misaligned = 0;  // frames with LLRs one or two symbols off their sent position
  // bits and bit errors of each checked frame with known bits
  std::vector<long> frame_bits;
  std::vector<long> frame_errors;
};

struct CheckOptions {
  size_t required = SIZE_MAX;  // frames, counted from the first sent, that must have left
  double esn0_db = 20;
  double loss_db = 1.0;
  int min_frames = 1;
  bool allow_truncation = false;
  bool clean_flags = true;  // no saturation, slip or lock-lost flag expected
};

class Scoreboard {
 public:
  explicit Scoreboard(Bench &bench);
  void on_beat(const Beat &beat);

  const std::vector<OutFrame> &frames(int dest) const { return frames_[dest]; }
  int open_frames() const;
  uint64_t beats() const { return beats_; }

  // Compares the closed frames of one carrier with the frames that were sent.
  // Frames before the first delivered one are acquisition. After it, every
  // frame that must be delivered is, in order.
  CarrierResult check_carrier(int carrier, const std::vector<sir::FrameRecord> &sent, const CheckOptions &options);

 private:
  Bench &bench_;
  std::vector<OutFrame> frames_[kCarriers];
  bool open_[kCarriers] = {};
  uint64_t beats_ = 0;
};

}  // namespace tb
