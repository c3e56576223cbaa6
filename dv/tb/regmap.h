// ============================================================================
// regmap.h : register addresses used by the top-level tests
// ============================================================================
#pragma once

#include <cstdint>

#include "bench.h"
#include "settings.h"

namespace tb {

enum AcqState { kSearch = 0, kAcquire = 1, kFrameLock = 2, kTrack = 3, kHold = 4, kReacquire = 5 };

enum class Counter { kFrames, kHeaderFail, kHeaderCorr, kTrunc, kSlip, kSofMiss, kOverflow, kSkip, kEqRange };

uint32_t carrier_word_addr(int carrier, int word);
uint32_t counter_addr(int carrier, Counter counter);
uint32_t id_addr();
uint32_t id_value();

// writes the shadow set and restarts the carrier, returns false on PSLVERR
bool configure_carrier(Bench &bench, int carrier, const CarrierSettings &settings);
void set_steering(Bench &bench, bool enable);
uint32_t read_counter(Bench &bench, int carrier, Counter counter);
uint32_t state_of(Bench &bench, int carrier);
const char *state_name(uint32_t state);

// one snapshot of a carrier's loop status, FREQ_OFFSET read first
struct LoopStatus {
  uint32_t freq_offset = 0;
  uint32_t rate_corr = 0;
  uint32_t noise_var = 0;
};
LoopStatus read_loop_status(Bench &bench, int carrier);
// prints the carrier's state and counters into the test log
void print_carrier_status(Bench &bench, int carrier);

}  // namespace tb
