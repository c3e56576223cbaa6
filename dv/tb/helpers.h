// ============================================================================
// helpers.h : message formatter and QPSK stream builder of the tests
// ============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <type_traits>
#include <vector>

#include "sir_channel.h"

namespace tb {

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
// QPSK frames at roll-off 0.35, the frame number in the code and stream
// fields, the first frame after the lead-in. The offset is a fraction of the
// symbol rate, and the length field gives (length + 1) blocks a frame.
sir::CarrierParams qpsk_stream(int frames, double rate, double frequency, double offset, double phase, uint64_t seed,
                               int length = 0);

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

}  // namespace tb
