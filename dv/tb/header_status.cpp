// ============================================================================
// header_status.cpp : header status of the loop status block
// ============================================================================
#include "header_status.h"

#include <cstdio>

namespace tb {

HeaderStatus unpack_header_status(uint32_t raw) {
  HeaderStatus s;
  s.raw = raw;
  s.header = raw & 0x3FFFF;
  s.corrections = int((raw >> 18) & 3);
  s.result = int((raw >> 20) & 3);
  s.pending = (raw >> 22) & 1;
  s.confirmed = (raw >> 23) & 1;
  return s;
}

std::string describe(const HeaderStatus &status) {
  static const char *results[4] = {"none", "decoded", "failed", "reserved"};
  char line[128];
  std::snprintf(line, sizeof line, "0x%08x (HDR 0x%05x, NCORR %d, RESULT %s%s%s)", status.raw, status.header,
                status.corrections, results[status.result & 3], status.pending ? ", PENDING" : "",
                status.confirmed ? ", CONFIRMED" : "");
  return line;
}

uint32_t status_addr(int carrier, uint32_t offset) { return kStatusBase + kStatusStride * uint32_t(carrier) + offset; }

bool header_status_mapped(Bench &bench) { return !bench.access(false, kStatusBase + 0x100, 0).slverr; }

HeaderStatus read_header_status(Bench &bench, int carrier) {
  bench.read(status_addr(carrier, kFreqOffset));
  return read_snapshot_header(bench, carrier);
}

HeaderStatus read_snapshot_header(Bench &bench, int carrier) {
  return unpack_header_status(bench.read(status_addr(carrier, kHdrStatusOffset)));
}

}  // namespace tb
