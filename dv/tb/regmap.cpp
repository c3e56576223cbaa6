// ============================================================================
// regmap.cpp : register addresses used by the top-level tests
// ============================================================================
#include "regmap.h"

#include <cstdio>

#include "sir_demod_regs.h"

namespace tb {

uint32_t carrier_word_addr(int carrier, int word) { return SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_CFG + 4u * word); }

uint32_t counter_addr(int carrier, Counter counter) {
  uint32_t index = 0;
  switch (counter) {
    case Counter::kFrames: index = SIR_RF_CNT_FRAMES; break;
    case Counter::kHeaderFail: index = SIR_RF_CNT_HDR_FAIL; break;
    case Counter::kHeaderCorr: index = SIR_RF_CNT_HDR_CORR; break;
    case Counter::kTrunc: index = SIR_RF_CNT_TRUNC; break;
    case Counter::kSlip: index = SIR_RF_CNT_SLIP; break;
    case Counter::kSofMiss: index = SIR_RF_CNT_SOF_MISS; break;
    case Counter::kOverflow: index = SIR_RF_CNT_OVF; break;
    case Counter::kSkip: index = SIR_RF_CNT_SKIP; break;
    case Counter::kEqRange: return SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_EQ_RANGE);
  }
  return SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_CNT + 4u * index);
}

uint32_t id_addr() { return SIR_RF_ID; }
uint32_t id_value() { return SIR_RF_ID_VALUE; }

bool configure_carrier(Bench &bench, int carrier, const CarrierSettings &settings) {
  auto words = settings.words();
  for (int w = 0; w < kCfgWords; ++w) bench.write(carrier_word_addr(carrier, w), words[w]);
  uint32_t command = (uint32_t(carrier) << SIR_RF_RESTART_CAR_LSB) | SIR_RF_RESTART_GO_MASK;
  ApbResult r = bench.access(true, SIR_RF_RESTART, command);
  return !r.slverr;
}

void set_steering(Bench &bench, bool enable) { bench.write(SIR_RF_CTRL, enable ? SIR_RF_CTRL_STEER_EN_MASK : 0); }

uint32_t read_counter(Bench &bench, int carrier, Counter counter) { return bench.read(counter_addr(carrier, counter)); }

uint32_t state_of(Bench &bench, int carrier) {
  return bench.read(SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_CSTATUS)) & SIR_RF_CSTATUS_ACQ_MASK;
}

const char *state_name(uint32_t state) {
  static const char *names[8] = {"search", "acquire", "frame lock", "track", "hold", "reacquire", "6", "7"};
  return names[state & 7];
}

LoopStatus read_loop_status(Bench &bench, int carrier) {
  LoopStatus status;
  status.freq_offset = bench.read(SIR_RF_LOOP_ADDR(uint32_t(carrier), SIR_RF_FREQ_OFFSET));
  status.rate_corr = bench.read(SIR_RF_LOOP_ADDR(uint32_t(carrier), SIR_RF_RATE_CORR));
  status.noise_var = bench.read(SIR_RF_LOOP_ADDR(uint32_t(carrier), SIR_RF_NOISE_VAR));
  return status;
}

void print_carrier_status(Bench &bench, int carrier) {
  uint32_t status = bench.read(SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_CSTATUS));
  uint32_t counts[SIR_RF_CNT_NUM];
  for (uint32_t i = 0; i < SIR_RF_CNT_NUM; ++i) counts[i] = bench.read(SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_CNT + 4 * i));
  std::printf("  carrier %d: state %s, lock %u, counters frames %u hdr_fail %u hdr_corr %u trunc %u slip %u"
              " sof_miss %u ovf %u skip %u\n",
              carrier, state_name(status & SIR_RF_CSTATUS_ACQ_MASK), (status >> SIR_RF_CSTATUS_LOCK) & 1, counts[0],
              counts[1], counts[2], counts[3], counts[4], counts[5], counts[6], counts[7]);
}

}  // namespace tb
