// ============================================================================
// helpers.h : formatter, frame lists and run helpers of the tests
// ============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <type_traits>
#include <vector>

#include "scoreboard.h"
#include "sir_channel.h"

namespace tb {

struct SentFrames;

// ----------------------------------------------------------------------------
// Messages
// ----------------------------------------------------------------------------
struct FormatArg {
  enum Kind { kSigned, kUnsigned, kReal, kText };
  Kind kind = kSigned;
  long long integer = 0;
  unsigned long long natural = 0;
  double real = 0;
  const char *text = nullptr;
};

template <typename T>
FormatArg format_arg(const T &value) {
  FormatArg arg;
  if constexpr (std::is_same_v<T, std::string>) {
    arg.kind = FormatArg::kText;
    arg.text = value.c_str();
  } else if constexpr (std::is_convertible_v<const T &, const char *>) {
    arg.kind = FormatArg::kText;
    arg.text = value;
  } else if constexpr (std::is_floating_point_v<T>) {
    arg.kind = FormatArg::kReal;
    arg.real = double(value);
  } else if constexpr (std::is_enum_v<T>) {
    arg.integer = static_cast<long long>(value);
  } else if constexpr (std::is_unsigned_v<T>) {
    arg.kind = FormatArg::kUnsigned;
    arg.natural = value;
  } else {
    static_assert(std::is_integral_v<T>, "format takes numbers and strings");
    arg.integer = value;
  }
  return arg;
}

std::string format_list(const char *pattern, const std::vector<FormatArg> &args);

// printf-style. Every argument is converted to the type of its own
// conversion (an int to long for %ld, to double for %f), so callers pass
// counts, sizes and doubles as they are. Missing arguments print as zero.
template <typename... Args>
std::string format(const char *pattern, const Args &...args) {
  return format_list(pattern, std::vector<FormatArg>{format_arg(args)...});
}

// ----------------------------------------------------------------------------
// Streams
// ----------------------------------------------------------------------------
// Numbered frames: frame n carries code n & 7 and stream n & 127, and the
// last frame repeats past the list with the stream ID numbered on. The first
// frame follows the lead-in.
void number_frames(sir::CarrierParams &c, int frames, int modulation, int length = 0, bool pilots = false);

// Numbered QPSK frames at roll-off 0.35. The offset is a fraction of the
// symbol rate, and the length field gives (length + 1) blocks a frame.
sir::CarrierParams qpsk_stream(int frames, double rate, double frequency, double offset, double phase, uint64_t seed,
                               int length = 0);

// ----------------------------------------------------------------------------
// Symbol positions and run lengths
// ----------------------------------------------------------------------------
// first data symbol of frame n
long data_start(const sir::CarrierParams &c, int n);
// clocks to send the first n frames of a carrier
uint64_t frame_clocks(const sir::CarrierParams &c, int n);
// latency allowance after the last symbol of a frame
uint64_t drain_clocks(double rate);
// frames whose last symbol went on the air over half the drain allowance ago
size_t finished_frames(sir::CarrierSource &source, double rate);
// index of the last frame whose SOF started on the air at or before a clock
int frame_before(sir::CarrierSource &source, double rate, uint64_t clock);

// ----------------------------------------------------------------------------
// Sent and delivered frames
// ----------------------------------------------------------------------------
// index of the sent frame with a header, -1 if none was sent
int frame_of(const std::vector<sir::FrameRecord> &sent, uint32_t header);
// the first closed frame of a carrier with the header of a sent frame
const OutFrame *delivered(const Scoreboard &board, int carrier, const sir::FrameRecord &sent);
// sent frames from index first on, with those that have left the block by now
SentFrames sent_from(sir::CarrierSource &source, int first, double rate);
// the frames of a carrier on the stream, each as index@clock(beats) and its flags
std::string stream_line(const Scoreboard &board, int carrier, const sir::CarrierSource &source);

// ----------------------------------------------------------------------------
// Checks on a scoreboard of their own
// ----------------------------------------------------------------------------
// The closed frames of a carrier whose header belongs to part, checked with
// options on a scoreboard of their own. Every finished frame of part is
// required.
CarrierResult check_delivered(Bench &bench, const Scoreboard &all, int carrier, const SentFrames &part,
                              CheckOptions options);

// One delivered frame against the model alone. errors counts the bench errors
// of the check, and the wrong signs lie in data symbols first_wrong to
// last_wrong.
struct FrameCheck {
  CarrierResult result;
  int errors = 0;
  long first_wrong = -1;
  long last_wrong = -1;
};

FrameCheck check_alone(Bench &bench, int carrier, const sir::FrameRecord &sent, const OutFrame &frame, double esn0_db,
                       bool clean_flags);

// ----------------------------------------------------------------------------
// Failures
// ----------------------------------------------------------------------------
// Prints every failure and throws with the count and the first one
void fail_on(const std::vector<std::string> &failures);

// Child runs of cases. A case returns "pass" or one line per failure, and
// run_cases prints each child's log under its name and fails on every
// failing case, each failure line led by the name of its run.
std::string case_result(const std::vector<std::string> &failures);
void run_cases(const std::vector<std::string> &names, const std::vector<std::function<std::string()>> &jobs);

// ----------------------------------------------------------------------------
// State changes read from CSTATUS.ACQ
// ----------------------------------------------------------------------------
// A carrier's state at each poll, kept only where it changed. A query with
// no state returns 8, which is no state of the machine.
struct StateLog {
  std::vector<uint64_t> clocks;
  std::vector<uint32_t> states;

  void add(uint64_t clock, uint32_t state);
  uint32_t last() const;
  bool visited(uint32_t state, uint64_t from = 0) const;
  // clock of the first change to state at or after from, 0 if none
  uint64_t first(uint32_t state, uint64_t from = 0) const;
  // first state outside frame lock, track and hold read at or after from
  uint32_t left_lock(uint64_t from) const;
  // the state read last before a clock, then every change from that clock on
  std::vector<uint32_t> since(uint64_t from) const;
  std::string describe(uint64_t from = 0) const;
};

bool locked_state(uint32_t state);

// Prints each change of the state read, as a run_polled callback through
// std::ref, and keeps the clock of the first read in frame lock or track.
// The first read is printed unless it equals last.
struct StateTrace {
  Bench &bench;
  uint32_t last = 8;
  uint64_t locked = 0;

  void operator()(uint32_t state);
};

// ----------------------------------------------------------------------------
// Results of child runs as text
// ----------------------------------------------------------------------------
// A head line holds the count of bench errors and problems with the first of
// them. The caller's records follow, one a line, then one "B" line a beat.
std::string result_text(const Bench &bench, const std::vector<std::string> &problems,
                        const std::vector<std::string> &records, const std::vector<Beat> &beats);

// Reads a result back. Beat lines are added to beats and every other line
// goes to record, which returns why it cannot read the line, or nothing.
// Returns the child's FAIL text, a missing head or the first unread line.
// Otherwise returns nothing and sets failure to the child's failure, empty
// when it passed.
std::string read_result(const ChildResult &child, const std::function<std::string(const std::string &)> &record,
                        std::vector<Beat> *beats, std::string *failure);

// ----------------------------------------------------------------------------
// Channel with a moving ray
// ----------------------------------------------------------------------------
// The channel model has a static echo only. The ray is therefore made of
// sources with the same seed, hence the same symbols, at delays a quarter
// symbol apart, each switched on or off once. A move takes the ray one symbol
// later or earlier in four segments, and in each segment the kRaySources
// sources of the next delay come on and those of the last one go off, one
// every half step. Neighbouring delays are in phase, so the ray never has a
// spectral null.
constexpr int kRaySources = 4;    // sources that make up one position of the ray
constexpr int kRayPositions = 5;  // ray delays 0, 1/4, 1/2, 3/4 and 1 symbol
constexpr double kRayEsN0 = 16;   // dB, the whole ray

struct RayMove {
  long start = 0;  // symbol of the carrier at the first step
  long step = 0;   // symbols between two sources of one delay
};

// Numbered QPSK frames at 50 Msym/s and 31.25 MHz, 0.1% of the symbol rate
// off, with phase 0 and seed 1, for the symbol positions of a plan
sir::CarrierParams ray_plan(int frames);

// The ray of those frames with the symbols and phase of seed, 500 LSB rms,
// moved later and back, with the symbol clock off by ppm
sir::ChannelParams ray_channel(int frames, const RayMove &later, const RayMove &earlier, double ppm, uint64_t seed);

// ----------------------------------------------------------------------------
// Lanes of a channel plan
// ----------------------------------------------------------------------------
struct Lane {
  double rate;
  double frequency;
  int modulation;
  int rolloff;
};

// A lane's carrier with no frames yet, 0.1% of its symbol rate off, with the
// symbols and phase of seed
sir::CarrierParams lane_carrier(const Lane &lane, uint64_t seed);

}  // namespace tb
