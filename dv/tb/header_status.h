// ============================================================================
// header_status.h : header status of the loop status block
// ============================================================================
#pragma once

#include <cstdint>
#include <string>

#include "bench.h"

namespace tb {

// ----------------------------------------------------------------------------
// Layout with HDR_STATUS
// ----------------------------------------------------------------------------
constexpr uint32_t kStatusBase      = 0x100;
constexpr uint32_t kStatusStride    = 0x20;
constexpr uint32_t kFreqOffset      = 0x00;
constexpr uint32_t kHdrStatusOffset = 0x10;
constexpr uint32_t kStatusEnd       = kStatusBase + 16 * kStatusStride;

enum HeaderResult { kResultNone = 0, kResultDecoded = 1, kResultFailed = 2, kResultReserved = 3 };

struct HeaderStatus {
  uint32_t raw = 0;
  uint32_t header = 0;
  int corrections = 0;
  int result = kResultNone;
  bool pending = false;
  bool confirmed = false;
};

HeaderStatus unpack_header_status(uint32_t raw);
std::string describe(const HeaderStatus &status);
uint32_t status_addr(int carrier, uint32_t offset);

// Address 0x200 is carrier 8's FREQ_OFFSET in this layout and unmapped in
// the one before it, so one read tells them apart without a side effect.
bool header_status_mapped(Bench &bench);

// reads FREQ_OFFSET first, which takes the snapshot that HDR_STATUS returns
HeaderStatus read_header_status(Bench &bench, int carrier);
// the last snapshot, without taking a new one
HeaderStatus read_snapshot_header(Bench &bench, int carrier);

}  // namespace tb
