// ============================================================================
// tests_reg_values.cpp : register values at their extremes beside two carriers
// ============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "helpers.h"
#include "link.h"
#include "regmap.h"
#include "scoreboard.h"
#include "settings.h"
#include "sir_channel.h"
#include "sir_demod_regs.h"
#include "sir_refmodel.h"
#include "tests.h"

namespace tb {
namespace {

using sir::CarrierParams;
using sir::ChannelParams;
using sir::FrameSpec;

using Words = std::array<uint32_t, kCfgWords>;

constexpr int kPlanCarriers = 3;
constexpr int kLastCarrier = kCarriers - 1;
constexpr uint64_t kGuard = 1024;            // restart guard
constexpr uint64_t kGuardSettled = 1100;     // overflows allowed before this after a pulse
constexpr uint64_t kDrain = 30000;
constexpr double kEsN0 = 18;
constexpr uint32_t kEventMask = (1u << SIR_RF_EVT_W) - 1;
constexpr uint32_t kCstatusMask = SIR_RF_CSTATUS_ACQ_MASK | SIR_RF_CSTATUS_LOCK_MASK | SIR_RF_CSTATUS_GEN_MASK |
                                  SIR_RF_CSTATUS_GUARD_MASK;
constexpr uint32_t kWordMasks[kCfgWords] = {SIR_RF_CFG_MASK0, SIR_RF_CFG_MASK1, SIR_RF_CFG_MASK2, SIR_RF_CFG_MASK3,
                                            SIR_RF_CFG_MASK4, SIR_RF_CFG_MASK5, SIR_RF_CFG_MASK6, SIR_RF_CFG_MASK7,
                                            SIR_RF_CFG_MASK8, SIR_RF_CFG_MASK9};

// ----------------------------------------------------------------------------
// Feed
// ----------------------------------------------------------------------------
// Carriers 0 and 1 are compared with their alone runs. Carrier 2 carries a
// QPSK signal of its own, so that its settings meet a real signal.
constexpr Lane kLanes[kPlanCarriers] = {
    {25e6, -120e6, sir::kQpsk, 3},
    {12.5e6, -60e6, sir::k8psk, 2},
    {25e6, 70e6, sir::kQpsk, 1},
};

CarrierParams plan_carrier(const Lane &lane, uint64_t clocks, uint64_t seed) {
  CarrierParams c = lane_carrier(lane, seed);
  const int frame = sir::kSofLen + sir::kHdrLen + sir::kBlockLen;
  const int frames = int(double(clocks) * lane.rate / sir::kSampleRate / frame) + 2;
  for (int n = 0; n < frames; ++n) {
    FrameSpec f;
    f.fields.modulation = lane.modulation;
    f.fields.code = n & 7;
    f.fields.stream = n & 127;
    f.fields.pilots = (n & 1) != 0;
    c.frames.push_back(f);
  }
  c.frames.front().gap_before = kLeadIn;
  c.default_frame = c.frames.back();
  c.default_frame.fields.stream = 127;
  return c;
}

ChannelParams feed(uint64_t clocks, uint64_t seed) {
  ChannelParams params;
  for (int k = 0; k < kPlanCarriers; ++k) params.carriers.push_back(plan_carrier(kLanes[k], clocks, seed * 10 + k));
  params.reference = 0;
  params.esn0_db = kEsN0;
  params.seed = seed;
  return params;
}

std::vector<Words> base_words(const ChannelParams &params) {
  std::vector<Words> words;
  for (const CarrierSettings &s : settings_for(params)) {
    CarrierSettings own = s;
    own.enable = true;
    words.push_back(own.words());
  }
  return words;
}

// ----------------------------------------------------------------------------
// Settings fields
// ----------------------------------------------------------------------------
struct Field {
  const char *name;
  int word;
  int lsb;
  int width;
};

constexpr Field kFields[] = {
    {"ENABLE", 0, 0, 1},    {"ROLLOFF", 0, 1, 2},   {"RATIO", 0, 3, 8},     {"SHIFT", 0, 11, 5},
    {"SPSFRAC", 0, 16, 8},  {"CREDIT", 0, 24, 8},   {"FREQ", 1, 0, 32},     {"STEP", 2, 0, 26},
    {"TIM_KPA", 3, 0, 4},   {"TIM_KIA", 3, 4, 4},   {"EQ_CMA", 3, 8, 4},    {"EQ_LMS", 3, 12, 4},
    {"EQ_LEAK", 3, 16, 4},  {"PLL_KPA", 3, 20, 4},  {"PLL_KIA", 3, 24, 4},  {"PLL_KPT", 3, 28, 4},
    {"PLL_KIT", 4, 0, 4},   {"FOFF", 4, 4, 4},      {"DGAIN", 4, 8, 8},     {"THRESH", 4, 16, 8},
    {"MISS", 4, 24, 4},     {"TRKHDR", 4, 28, 4},   {"HDRTO", 5, 0, 16},    {"SETTLE", 5, 16, 16},
    {"LOL", 6, 0, 16},      {"HOLD", 6, 16, 16},    {"REACQ", 7, 0, 16},    {"SATTH", 7, 16, 8},
    {"SCALE", 8, 0, 24},    {"TIM_KPT", 9, 0, 4},   {"TIM_KIT", 9, 4, 4},
};

const Field &field_named(const char *name) {
  for (const Field &f : kFields)
    if (std::string(f.name) == name) return f;
  throw TestFailure(std::string("test setup: no field ") + name);
}

uint32_t field_mask(const Field &f) { return f.width >= 32 ? 0xFFFFFFFFu : (1u << f.width) - 1; }
uint32_t get_field(const Words &w, const Field &f) { return (w[size_t(f.word)] >> f.lsb) & field_mask(f); }
void set_field(Words &w, const Field &f, uint32_t value) {
  const uint32_t mask = field_mask(f);
  w[size_t(f.word)] = (w[size_t(f.word)] & ~(mask << f.lsb)) | ((value & mask) << f.lsb);
}
uint32_t get_field(const Words &w, const char *name) { return get_field(w, field_named(name)); }

// ----------------------------------------------------------------------------
// Plan check of the interface specification, section 5.5
// ----------------------------------------------------------------------------
long rate_weight(int ratio) { return ratio >= 2 && ratio <= 128 ? (65536 + ratio - 1) / ratio : 0; }

long symbol_weight(int ratio, int spsfrac) {
  if (ratio < 2 || ratio > 128) return 0;
  const uint64_t a = ((uint64_t(1) << 20) + uint64_t(ratio) - 1) / uint64_t(ratio);
  const uint64_t b = ((uint64_t(1) << 28) + uint64_t(512 + spsfrac) - 1) / uint64_t(512 + spsfrac);
  return long((a * b + (uint64_t(1) << 20) - 1) >> 20);
}

// STATUS reason bits of a restart of carrier k with its shadow word 0 and the
// active word 0 of every other carrier, 0 when it is accepted
uint32_t plan_reasons(const std::vector<uint32_t> &word0, int k) {
  uint32_t reasons = 0;
  long rate = 0, symbols = 0, credits = 0;
  for (size_t j = 0; j < word0.size(); ++j) {
    const uint32_t w = word0[j];
    if (!(w & 1)) continue;
    const int ratio = int((w >> 3) & 255), spsfrac = int((w >> 16) & 255), credit = int(w >> 24);
    if (int(j) == k && (ratio < 2 || ratio > 128 || credit < 1)) reasons |= SIR_RF_STATUS_REFUSED_RANGE_MASK;
    rate += rate_weight(ratio);
    symbols += symbol_weight(ratio, spsfrac);
    credits += credit;
  }
  if (rate > long(SIR_RF_RATE_LIMIT)) reasons |= SIR_RF_STATUS_REFUSED_RATE_MASK;
  if (symbols > long(SIR_RF_SYM_LIMIT)) reasons |= SIR_RF_STATUS_REFUSED_SYMRATE_MASK;
  if (credits > 64) reasons |= SIR_RF_STATUS_REFUSED_CREDIT_MASK;
  return reasons;
}

// enabled and STEP within both rules of section 5.5
bool within_plan(const Words &w) {
  const uint64_t step = get_field(w, "STEP"), ratio = get_field(w, "RATIO");
  return (w[0] & 1) && step <= (uint64_t(1) << 24) && 17 * step <= ratio * (uint64_t(1) << 27);
}

// LLRs and beats of a frame from its own header
struct FrameShape {
  bool reserved = false;
  long beats = 0;
  int last_llrs = 0;
};

FrameShape shape_of(uint32_t header) {
  const sir::HeaderFields fields = sir::unpack_header(header);
  FrameShape s;
  s.reserved = fields.modulation == sir::kReserved;
  const long llrs = long(sir::data_symbols(fields)) * sir::bits_per_symbol(fields.modulation);
  s.beats = (llrs + sir::kLlrPerBeat - 1) / sir::kLlrPerBeat;
  s.last_llrs = int(llrs - (s.beats - 1) * sir::kLlrPerBeat);
  return s;
}

// ----------------------------------------------------------------------------
// Steps applied to the odd carriers
// ----------------------------------------------------------------------------
// A step writes a global register or one carrier's shadow words and, if
// asked, restarts it. Every step of the shared run starts at its planned
// clock, and the clocks of CTRL writes are the same in every run.
struct Step {
  enum Kind { kSettings, kShadowOnly, kRestartOnly, kCtrl, kIntEnable, kIntClear, kStickyClear, kCounterClear,
              kRestartWord } kind = kSettings;
  uint64_t at = 0;
  int carrier = 2;
  Words words{};
  uint32_t value = 0;
  int strobes = 0xF;
  bool on_open_frame = false;  // wait for a frame of the carrier on the stream first
  uint64_t wait = 0;           // clocks of that wait at most
  bool must_reach = false;     // a wait that ends without a frame fails the run
  std::string what;
};

struct RunPlan {
  std::string name;
  uint64_t seed = 0;          // feed seed
  uint64_t samples = 0;       // clocks of input, the drain follows
  uint64_t compare_until = 0;  // beats leaving before this clock are compared bit for bit, 0 for all
  uint64_t counters_at = 0;   // clock of the counter read of the compared carriers, 0 for the end
  std::vector<Words> bring_up;  // words of carriers 0 to 2 at bring-up
  std::vector<int> compared;  // carriers compared with their alone runs
  std::vector<int> odd;       // carriers whose settings change
  std::vector<Step> steps;
  int alone = -1;             // the one enabled carrier of an alone run
};

// ----------------------------------------------------------------------------
// Run results
// ----------------------------------------------------------------------------
constexpr int kCounterCount = int(SIR_RF_CNT_ALL_NUM);

struct RunResult {
  std::vector<Beat> beats[kCarriers];
  std::array<uint32_t, kCounterCount + 1> counters[kCarriers] = {};  // 9 counters and STICKY
  std::vector<std::string> problems;
  int odd_frames = 0;
};

uint32_t counter_address(int carrier, int index) {
  if (index == kCounterCount) return SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_STICKY);
  if (index == int(SIR_RF_CNT_EQ_RANGE)) return SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_EQ_RANGE);
  return SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_CNT + 4u * uint32_t(index));
}

const char *counter_name(int index) {
  static const char *names[kCounterCount + 1] = {"FRAMES", "HDR_FAIL", "HDR_CORR", "TRUNC", "SLIP",
                                                 "SOF_MISS", "OVF", "SKIP", "EQ_RANGE", "STICKY"};
  return names[index];
}

std::string pack_result(const Bench &bench, const RunResult &run, const std::vector<int> &carriers) {
  std::vector<std::string> records;
  for (const std::string &p : run.problems) records.push_back("P " + p);
  records.push_back(format("F %d", run.odd_frames));
  std::vector<Beat> beats;
  for (int k : carriers) {
    std::string counters = format("C %d", k);
    for (uint32_t v : run.counters[k]) counters += format(" %u", v);
    records.push_back(counters);
    beats.insert(beats.end(), run.beats[k].begin(), run.beats[k].end());
  }
  return result_text(bench, run.problems, records, beats);
}

// returns the child's failure, empty when it passed
std::string unpack_result(const ChildResult &child, RunResult *run) {
  bool frames_line = false;
  auto record = [&](const std::string &line) -> std::string {
    if (line.rfind("P ", 0) == 0) {
      run->problems.push_back(line.substr(2));
      return "";
    }
    if (line.rfind("F ", 0) == 0) {
      frames_line = std::sscanf(line.c_str(), "F %d", &run->odd_frames) == 1;
      return "";
    }
    int k = 0, used = 0;
    if (line.rfind("C ", 0) != 0 || std::sscanf(line.c_str(), "C %d%n", &k, &used) != 1 || k < 0 || k >= kCarriers)
      return "unparsed counter line from a child run";
    const char *p = line.c_str() + used;
    for (int i = 0; i <= kCounterCount; ++i) {
      unsigned value = 0;
      int more = 0;
      if (std::sscanf(p, " %u%n", &value, &more) != 1) return "unparsed counter line from a child run";
      run->counters[k][size_t(i)] = value;
      p += more;
    }
    return "";
  };
  std::string failure;
  std::vector<Beat> beats;
  const std::string unread = read_result(child, record, &beats, &failure);
  if (!unread.empty()) return unread;
  for (const Beat &b : beats) run->beats[b.dest & (kCarriers - 1)].push_back(b);
  if (!frames_line) return "child run returned no frame count";
  return failure;
}

// ----------------------------------------------------------------------------
// Odd carriers: expected register state and checks
// ----------------------------------------------------------------------------
struct OddCarrier {
  int carrier = 0;
  Words shadow{};
  Words active{};
  int generation = 0;
  uint64_t pulse = 0;           // last accepted restart pulse
  std::vector<uint64_t> pulses;  // every accepted pulse
  bool open = false;            // a frame of this carrier is open on the stream
  bool open_at_pulse = false;
  int beats_after_pulse = -1;   // beats of the carrier since the last pulse, -1 once checked
  uint64_t frames_cleared_at = 0;
  int frames_before_clear = 0;  // frames closed whole before the last FRAMES clear
  uint32_t overflow_settled = 0;
  bool overflow_read = false;
  uint32_t last_counters[kCounterCount] = {};
  uint64_t cleared_at[kCounterCount] = {};
  int refused = 0;
  int under_frame = 0;  // accepted restarts with a frame open on the stream
};

class OddDriver {
 public:
  OddDriver(Bench &bench, Scoreboard &board, RunResult &result, const RunPlan &plan)
      : bench_(bench), board_(board), result_(result), plan_(plan) {
    for (int k = 0; k < kCarriers; ++k) word0_[size_t(k)] = 0;
    for (int k = 0; k < kPlanCarriers; ++k) {
      word0_[size_t(k)] = plan.bring_up[size_t(k)][0];
      generations_[size_t(k)] = 1;
    }
    for (int k : plan.odd) {
      OddCarrier c;
      c.carrier = k;
      c.shadow = plan.bring_up[size_t(k)];
      c.active = c.shadow;
      c.generation = 1;
      odd_.push_back(c);
    }
  }

  OddCarrier *odd(int k) {
    for (OddCarrier &c : odd_)
      if (c.carrier == k) return &c;
    return nullptr;
  }

  // beat callback for the odd carriers
  void on_beat(const Beat &beat) {
    OddCarrier *c = odd(beat.dest & 15);
    if (!c) return;
    const sir::Tuser user = sir::unpack_tuser(beat.user);
    // the beat on the stream and one behind it complete, then the terminator
    if (c->open_at_pulse && c->beats_after_pulse >= 0 && beat.cycle > c->pulse) {
      ++c->beats_after_pulse;
      if (beat.last) {
        c->beats_after_pulse = -1;
      } else if (c->beats_after_pulse >= 3) {
        problem(*c, format("frame open at the restart pulse of clock %llu not closed by the third beat after it "
                           "(tuser 0x%08x at clock %llu)",
                           (unsigned long long)c->pulse, beat.user, (unsigned long long)beat.cycle));
        c->beats_after_pulse = -1;
      }
    }
    if (user.sof) c->open = true;
    if (beat.last) c->open = false;
  }

  void problem(const OddCarrier &c, const std::string &text) { problem(c.carrier, text); }
  void problem(int carrier, const std::string &text) {
    result_.problems.push_back(format("%s, carrier %d, clock %llu, after step \"%s\": ", plan_.name, carrier,
                                      (unsigned long long)bench_.cycle(), step_) +
                               text);
  }

  void run_to(uint64_t clock) {
    if (bench_.cycle() > clock)
      throw TestFailure(format("test setup: step \"%s\" planned at clock %llu, bench at %llu", step_,
                               (unsigned long long)clock, (unsigned long long)bench_.cycle()));
    bench_.run(clock - bench_.cycle());
  }

  // a write that the register map accepts, so any PSLVERR is a defect
  void write(uint32_t address, uint32_t data, int strobes = 0xF) {
    const ApbResult r = bench_.access(true, address, data, strobes);
    if (r.slverr) problem(-1, format("PSLVERR on write of 0x%08x to 0x%03x", data, address));
  }

  uint32_t read(uint32_t address) {
    const ApbResult r = bench_.access(false, address, 0);
    if (r.slverr) problem(-1, format("PSLVERR on read of 0x%03x", address));
    return r.data;
  }

  void restart(int carrier, uint32_t command) {
    const std::vector<uint32_t> plan_words(word0_.begin(), word0_.end());
    std::vector<uint32_t> words = plan_words;
    OddCarrier *c = odd(carrier);
    if (c) words[size_t(carrier)] = c->shadow[0];
    else if (carrier >= kPlanCarriers) words[size_t(carrier)] = 0;  // shadow at its reset value
    const uint32_t reasons = plan_reasons(words, carrier);
    const ApbResult r = bench_.access(true, SIR_RF_RESTART, command);
    const uint64_t edge = bench_.cycle() - 1;
    if (r.slverr != (reasons != 0)) {
      problem(carrier, format("restart %s, plan check of section 5.5 gives reasons 0x%06x", r.slverr ? "refused" : "accepted",
                              reasons));
    }
    if (r.slverr) {
      if (c) ++c->refused;
      const uint32_t status = read(SIR_RF_STATUS);
      const uint32_t seen = status & (SIR_RF_STATUS_REFUSED_RATE_MASK | SIR_RF_STATUS_REFUSED_CREDIT_MASK |
                                      SIR_RF_STATUS_REFUSED_RANGE_MASK | SIR_RF_STATUS_REFUSED_SYMRATE_MASK);
      const uint32_t car = (status & SIR_RF_STATUS_REFUSED_CAR_MASK) >> SIR_RF_STATUS_REFUSED_CAR_LSB;
      if (reasons && (seen != reasons || car != uint32_t(carrier)))
        problem(carrier, format("STATUS 0x%08x after the refusal, reasons 0x%06x of carrier %d expected", status, reasons,
                                carrier));
      const uint32_t events = read(SIR_RF_INT_STATUS);
      if (!(events & SIR_RF_EVT_REFUSED_MASK)) problem(carrier, format("INT_STATUS 0x%02x without REFUSED", events));
      return;
    }
    if (carrier < kCarriers) {
      generations_[size_t(carrier)] = (generations_[size_t(carrier)] + 1) & 3;
      word0_[size_t(carrier)] = words[size_t(carrier)];
    }
    if (!c) return;
    c->active = c->shadow;
    c->generation = (c->generation + 1) & 3;
    if (c->pulse && edge - c->pulse < kGuard)
      problem(*c, format("restart pulses %llu clocks apart", (unsigned long long)(edge - c->pulse)));
    c->pulse = edge;
    c->pulses.push_back(edge);
    c->open_at_pulse = c->open;
    c->under_frame += c->open;
    c->beats_after_pulse = 0;
    c->overflow_read = false;
    // the new active set reads back
    for (int w = 0; w < kCfgWords; ++w) {
      const uint32_t seen = read(SIR_RF_CAR_ADDR(uint32_t(carrier), SIR_RF_ACT + 4u * uint32_t(w)));
      const uint32_t expected = c->active[size_t(w)] & kWordMasks[w];
      if (seen != expected) problem(*c, format("ACT%d reads 0x%08x, 0x%08x written", w, seen, expected));
    }
  }

  void write_shadow(OddCarrier &c, const Words &words) {
    for (int w = 0; w < kCfgWords; ++w) write(carrier_word_addr(c.carrier, w), words[size_t(w)]);
    c.shadow = words;
  }

  int closed_whole(int k, uint64_t before) const {
    int count = 0;
    for (const OutFrame &f : board_.frames(k)) count += f.closed && !f.truncated && f.last_cycle < before;
    return count;
  }

  // overflow allowed only outside the plan or within the guard after a pulse
  void check_overflow(OddCarrier &c) {
    if (bench_.cycle() < c.pulse + kGuardSettled) return;
    const uint32_t overflow = read(counter_address(c.carrier, int(SIR_RF_CNT_OVF)));
    if (c.overflow_read && within_plan(c.active) && overflow != c.overflow_settled)
      problem(c, format("OVF counter moved from %u to %u within the plan (STEP 0x%07x, RATIO %u), %llu clocks "
                        "after its restart",
                        c.overflow_settled, overflow, get_field(c.active, "STEP"), get_field(c.active, "RATIO"),
                        (unsigned long long)(bench_.cycle() - c.pulse)));
    c.overflow_settled = overflow;
    c.overflow_read = true;
  }

  // counters, events, state and generation of one odd carrier
  void check_registers(OddCarrier &c) {
    check_overflow(c);
    const uint64_t read_at = bench_.cycle();
    uint32_t values[kCounterCount];
    for (int i = 0; i < kCounterCount; ++i) values[i] = read(counter_address(c.carrier, i));
    const uint32_t truncated_before = c.last_counters[SIR_RF_CNT_TRUNC];
    for (int i = 0; i < kCounterCount; ++i) {
      const uint64_t clocks = read_at - c.cleared_at[i] + 1;
      if (values[i] < c.last_counters[i] && c.last_counters[i] != 0xFFFFFFFFu)
        problem(c, format("%s fell from %u to %u without a clear", counter_name(i), c.last_counters[i], values[i]));
      if (uint64_t(values[i]) > 3 * clocks)
        problem(c, format("%s reads %u, more than 3 a clock in the %llu clocks since its clear", counter_name(i),
                          values[i], (unsigned long long)clocks));
      c.last_counters[i] = values[i];
    }
    if (values[SIR_RF_CNT_TRUNC] != truncated_before)
      problem(c, format("TRUNC reads %u with TREADY high on every clock at CREDIT %u", values[SIR_RF_CNT_TRUNC],
                        get_field(c.active, "CREDIT")));
    // FRAMES against the frames closed whole on the stream since its clear
    const int low = closed_whole(c.carrier, read_at > 4 ? read_at - 4 : 0) - c.frames_before_clear;
    const int high = closed_whole(c.carrier, read_at + 1) - c.frames_before_clear;
    if (int64_t(values[SIR_RF_CNT_FRAMES]) < low || int64_t(values[SIR_RF_CNT_FRAMES]) > high)
      problem(c, format("FRAMES reads %u, %d to %d frames closed whole on the stream since its clear",
                        values[SIR_RF_CNT_FRAMES], low, high));
    const uint32_t sticky = read(SIR_RF_CAR_ADDR(uint32_t(c.carrier), SIR_RF_STICKY));
    if (sticky & ~kEventMask) problem(c, format("STICKY 0x%08x has bits past the seven events", sticky));
    const uint32_t status = read(SIR_RF_CAR_ADDR(uint32_t(c.carrier), SIR_RF_CSTATUS));
    const uint32_t acq = status & SIR_RF_CSTATUS_ACQ_MASK;
    const uint32_t generation = (status & SIR_RF_CSTATUS_GEN_MASK) >> SIR_RF_CSTATUS_GEN_LSB;
    if ((status & ~kCstatusMask) || acq > kReacquire)
      problem(c, format("CSTATUS 0x%08x, state %u", status, acq));
    if (generation != uint32_t(c.generation))
      problem(c, format("CSTATUS.GEN %u, %d accepted restarts give %d", generation, int(c.pulses.size()), c.generation));
  }

  void check_globals() {
    const uint32_t events = read(SIR_RF_INT_STATUS);
    if (events & ~kEventMask) problem(-1, format("INT_STATUS 0x%08x has bits past the seven events", events));
    const uint32_t generations = read(SIR_RF_GEN);
    for (int k = 0; k < kCarriers; ++k) {
      const uint32_t seen = (generations >> (2 * k)) & 3;
      if (seen != uint32_t(generations_[size_t(k)]))
        problem(k, format("GEN 0x%08x gives generation %u, %d expected", generations, seen, generations_[size_t(k)]));
    }
    const uint32_t enable = read(SIR_RF_INT_ENABLE);
    const uint32_t status = read(SIR_RF_INT_STATUS);
    bench_.run(2);
    // irq follows INT_STATUS and INT_ENABLE within a clock, events can only add to it
    if ((status & enable) && !bench_.irq())
      problem(-1, format("irq low with INT_STATUS 0x%02x and INT_ENABLE 0x%02x", status, enable));
    if (enable & ~kEventMask) problem(-1, format("INT_ENABLE reads 0x%08x, only seven bits exist", enable));
  }

  void check_all() {
    for (OddCarrier &c : odd_) check_registers(c);
    check_globals();
  }

  void clear_counters(OddCarrier &c, uint32_t bits, int strobes) {
    const uint64_t before = bench_.cycle();
    write(SIR_RF_CAR_ADDR(uint32_t(c.carrier), SIR_RF_CNT_CLR), bits, strobes);
    uint32_t effective = 0;
    for (int byte = 0; byte < 4; ++byte)
      if (strobes & (1 << byte)) effective |= bits & (0xFFu << (8 * byte));
    for (int i = 0; i < kCounterCount; ++i)
      if (effective & (1u << i)) {
        c.cleared_at[i] = before;
        c.last_counters[i] = 0;
      }
    if (effective & 1) {
      // a frame closed in the access clocks may count on either side
      c.frames_before_clear = closed_whole(c.carrier, before + 1);
      c.frames_cleared_at = before;
    }
    const uint32_t seen = read(SIR_RF_CAR_ADDR(uint32_t(c.carrier), SIR_RF_CNT_CLR));
    if (seen) problem(c, format("CNT_CLR reads 0x%08x, it is write-only", seen));
  }

  void apply(const Step &step) {
    step_ = step.what.c_str();
    run_to(step.at);
    OddCarrier *c = odd(step.carrier);
    switch (step.kind) {
      case Step::kSettings:
      case Step::kShadowOnly:
      case Step::kRestartOnly: {
        if (!c) throw TestFailure("test setup: step on a carrier that is not odd");
        if (step.kind != Step::kRestartOnly) write_shadow(*c, step.words);
        if (step.kind == Step::kShadowOnly) {
          for (int w = 0; w < kCfgWords; ++w) {
            const uint32_t seen = read(SIR_RF_CAR_ADDR(uint32_t(c->carrier), SIR_RF_ACT + 4u * uint32_t(w)));
            if (seen != (c->active[size_t(w)] & kWordMasks[w]))
              problem(*c, format("ACT%d reads 0x%08x after a shadow write without restart, 0x%08x active", w, seen,
                                 c->active[size_t(w)] & kWordMasks[w]));
          }
          break;
        }
        if (step.on_open_frame) {
          const uint64_t limit = step.at + step.wait;
          while (!c->open && bench_.cycle() < limit) bench_.run(1);
          if (c->open) bench_.run(37);
          else if (step.must_reach)
            problem(*c, "test setup: no frame of the carrier on the stream, restart under a frame not reached");
          else
            std::printf("  %s: no frame of carrier %d on the stream within %llu clocks, restarted without one\n",
                        step.what.c_str(), c->carrier, (unsigned long long)step.wait);
        }
        restart(c->carrier, (uint32_t(c->carrier) << SIR_RF_RESTART_CAR_LSB) | SIR_RF_RESTART_GO_MASK);
        // overflows are allowed only in the guard after the pulse
        if (c->pulse + kGuardSettled > bench_.cycle()) bench_.run(c->pulse + kGuardSettled - bench_.cycle());
        check_overflow(*c);
        break;
      }
      case Step::kCtrl: write(SIR_RF_CTRL, step.value, step.strobes); break;
      case Step::kIntEnable: write(SIR_RF_INT_ENABLE, step.value, step.strobes); break;
      case Step::kIntClear: write(SIR_RF_INT_STATUS, step.value, step.strobes); break;
      case Step::kStickyClear:
        write(SIR_RF_CAR_ADDR(uint32_t(step.carrier), SIR_RF_STICKY), step.value, step.strobes);
        break;
      case Step::kCounterClear:
        if (!c) throw TestFailure("test setup: counter clear on a carrier that is not odd");
        clear_counters(*c, step.value, step.strobes);
        break;
      case Step::kRestartWord: {
        // GO set, so the bench's wait-state check of a restart applies
        const int car = int(step.value & SIR_RF_RESTART_CAR_MASK);
        restart(car, step.value | SIR_RF_RESTART_GO_MASK);
        const uint32_t seen = read(SIR_RF_RESTART);
        if (seen != uint32_t(car)) problem(car, format("RESTART reads 0x%08x after a write of 0x%08x", seen, step.value));
        break;
      }
    }
  }

  // terminators only after a restart, every other frame as long as its header says
  void check_frames() {
    for (const OddCarrier &c : odd_) {
      int whole = 0, cut = 0;
      for (const OutFrame &f : board_.frames(c.carrier)) {
        if (!f.closed) continue;
        ++result_.odd_frames;
        whole += !f.truncated;
        cut += f.truncated;
        const FrameShape shape = shape_of(f.first.header);
        const std::string where = format("frame with header 0x%05x from clock %llu", f.first.header,
                                         (unsigned long long)f.first_cycle);
        if (shape.reserved) problem(c, where + ": delivered with the reserved modulation");
        if (f.truncated) {
          bool restarted = false;
          for (uint64_t p : c.pulses) restarted |= p >= f.first_cycle && p < f.last_cycle;
          if (!restarted) problem(c, where + format(": terminator at clock %llu without a restart pulse in the frame",
                                                    (unsigned long long)f.last_cycle));
          continue;
        }
        const int last = sir::unpack_tuser(f.beats.back().user).nllr;
        if (long(f.beats.size()) != shape.beats || last != shape.last_llrs)
          problem(c, where + format(": %zu beats with %d LLRs in the last, its header gives %ld and %d", f.beats.size(),
                                    last, shape.beats, shape.last_llrs));
      }
      std::printf("  %s, carrier %d: %zu restarts accepted (%d under a frame), %d refused, %d frames closed whole, "
                  "%d by a terminator\n",
                  plan_.name.c_str(), c.carrier, c.pulses.size(), c.under_frame, c.refused, whole, cut);
    }
  }

 private:
  Bench &bench_;
  Scoreboard &board_;
  RunResult &result_;
  const RunPlan &plan_;
  std::vector<OddCarrier> odd_;
  std::array<uint32_t, kCarriers> word0_{};
  std::array<int, kCarriers> generations_{};
  const char *step_ = "bring-up";
};

// ----------------------------------------------------------------------------
// One run: shared with the odd carriers, or one carrier alone
// ----------------------------------------------------------------------------
void read_compared(Bench &bench, const std::vector<int> &carriers, RunResult &result) {
  for (int k : carriers)
    for (int i = 0; i <= kCounterCount; ++i) result.counters[k][size_t(i)] = bench.read(counter_address(k, i));
}

std::string run_plan(const RunPlan &plan) {
  const ChannelParams params = feed(plan.samples, plan.seed);
  sir::Channel channel(params);
  const std::string name = plan.name + (plan.alone >= 0 ? format(" alone run of carrier %d", plan.alone) : " shared run");
  Bench bench(name, kRandSeed, plan.samples + kDrain + 20000);
  Scoreboard board(bench);
  RunResult result;
  OddDriver driver(bench, board, result, plan);
  const bool shared = plan.alone < 0;
  bench.sink().on_beat = [&](const Beat &beat) {
    board.on_beat(beat);
    result.beats[beat.dest & 15].push_back(beat);
    if (shared) driver.on_beat(beat);
  };
  bench.set_channel(&channel);

  // bring-up, the same APB traffic in every run
  bench.reset(8);
  bench.run(16);
  set_steering(bench, false);
  for (int k = 0; k < kPlanCarriers; ++k) {
    Words w = plan.bring_up[size_t(k)];
    if (!shared && k != plan.alone) w[0] &= ~1u;
    for (int j = 0; j < kCfgWords; ++j) bench.write(carrier_word_addr(k, j), w[size_t(j)]);
    const ApbResult r =
        bench.access(true, SIR_RF_RESTART, (uint32_t(k) << SIR_RF_RESTART_CAR_LSB) | SIR_RF_RESTART_GO_MASK);
    if (r.slverr) bench.error(format("bring-up restart of carrier %d refused", k));
  }

  // the overflow count once the bring-up guard has run out
  if (shared) {
    bench.run(kGuardSettled);
    driver.check_all();
  }

  bool counters_read = false;
  auto maybe_read_counters = [&](uint64_t before) {
    if (counters_read || !plan.counters_at || plan.counters_at >= before) return;
    if (bench.cycle() > plan.counters_at) throw TestFailure("test setup: counter read clock passed");
    bench.run(plan.counters_at - bench.cycle());
    read_compared(bench, plan.compared, result);
    counters_read = true;
  };
  for (const Step &step : plan.steps) {
    maybe_read_counters(step.at);
    if (!shared && step.kind != Step::kCtrl) continue;
    if (shared && step.kind != Step::kCtrl && step.kind != Step::kRestartWord) {
      // the checks of the step before, ahead of this one
      if (step.at > bench.cycle() + 400) {
        bench.run(step.at - 400 - bench.cycle());
        driver.check_all();
      }
    }
    if (!shared) {
      if (bench.cycle() > step.at) throw TestFailure("test setup: CTRL write clock passed in an alone run");
      bench.run(step.at - bench.cycle());
      const ApbResult r = bench.access(true, SIR_RF_CTRL, step.value, step.strobes);
      if (r.slverr) bench.error("PSLVERR on a CTRL write");
      continue;
    }
    driver.apply(step);
  }
  maybe_read_counters(plan.samples);
  if (bench.cycle() > plan.samples) throw TestFailure("test setup: steps run past the end of the feed");
  bench.run(plan.samples - bench.cycle());
  bench.set_sample_enable(false);
  bench.run(kDrain);
  if (!counters_read) read_compared(bench, plan.compared, result);

  if (shared) {
    driver.check_all();
    driver.check_frames();
    // past the comparison the compared carriers still follow the model
    for (int k : plan.compared) {
      CheckOptions o = link_options(kEsN0 + 10 * std::log10(kLanes[0].rate / kLanes[k].rate), 1);
      o.required = finished(channel.carrier(k), latency_symbols(kLanes[k].rate)).size();
      board.check_carrier(k, channel.carrier(k).frames(), o);
    }
    for (int k : plan.compared) print_carrier_status(bench, k);
    for (int k : plan.odd) print_carrier_status(bench, k);
  } else {
    // the alone run is the reference, so its own frames must match the model
    const int k = plan.alone;
    CheckOptions o = link_options(kEsN0 + 10 * std::log10(kLanes[0].rate / kLanes[k].rate), 1);
    o.required = finished(channel.carrier(k), latency_symbols(kLanes[k].rate)).size();
    const CarrierResult r = board.check_carrier(k, channel.carrier(k).frames(), o);
    print_carrier_status(bench, k);
    std::printf("  %s: %d frames checked, %ld bit errors in %ld bits (bound %ld)\n", name.c_str(), r.frames_checked,
                r.bit_errors, r.bits, r.bound);
    for (int j = 0; j < kCarriers; ++j)
      if (j != k && !result.beats[j].empty()) result.problems.push_back(format("beats on disabled carrier %d", j));
    const uint32_t overflow = read_counter(bench, k, Counter::kOverflow);
    const uint32_t truncated = read_counter(bench, k, Counter::kTrunc);
    if (overflow || truncated) result.problems.push_back(format("alone: OVF %u, TRUNC %u", overflow, truncated));
  }
  bench.sink().on_beat = nullptr;
  std::vector<int> carriers = plan.compared;
  if (!shared) carriers = {plan.alone};
  for (const std::string &p : result.problems) std::printf("  problem: %s\n", p.c_str());
  return pack_result(bench, result, carriers);
}

// Beats of the alone run against those of the shared run, up to a clock of
// the alone run when one is given
std::string compare_stream(const std::vector<Beat> &alone, const std::vector<Beat> &shared, uint64_t until) {
  size_t n = alone.size();
  if (until)
    while (n > 0 && alone[n - 1].cycle >= until) --n;
  long frame = -1, in_frame = 0;
  for (size_t i = 0; i < n; ++i) {
    if (i >= shared.size())
      return format("shared run delivered %zu beats, alone run %zu before the end of the comparison", shared.size(), n);
    const Beat &a = alone[i], &b = shared[i];
    if (sir::unpack_tuser(a.user).sof) {
      ++frame;
      in_frame = 0;
    }
    if (a.data != b.data || a.user != b.user || a.last != b.last || a.dest != b.dest)
      return format("beat %zu (frame %ld, beat %ld) differs, alone/shared: data %016llx/%016llx tuser %08x/%08x "
                    "tlast %d/%d at clocks %llu/%llu",
                    i, frame, in_frame, (unsigned long long)a.data, (unsigned long long)b.data, a.user, b.user,
                    int(a.last), int(b.last), (unsigned long long)a.cycle, (unsigned long long)b.cycle);
    ++in_frame;
  }
  if (!until && shared.size() != alone.size())
    return format("%zu beats alone, %zu shared", alone.size(), shared.size());
  return "";
}

// ----------------------------------------------------------------------------
// Plans run in child runs and compared
// ----------------------------------------------------------------------------
struct Verdict {
  std::vector<std::string> failures;
  int odd_frames = 0;
};

// Each plan is run shared, and every compared carrier alone once per feed
// seed and length. Alone runs of the same feed are shared by the plans.
Verdict run_plans(const std::vector<RunPlan> &plans) {
  std::vector<RunPlan> runs;
  std::vector<std::vector<int>> alone_of(plans.size(), std::vector<int>(kCarriers, -1));
  std::vector<size_t> shared_of(plans.size());
  for (size_t p = 0; p < plans.size(); ++p) {
    shared_of[p] = runs.size();
    runs.push_back(plans[p]);
    for (int k : plans[p].compared) {
      int found = -1;
      for (size_t r = 0; r < runs.size(); ++r)
        if (runs[r].alone == k && runs[r].seed == plans[p].seed && runs[r].samples == plans[p].samples) {
          // CTRL writes must match as well
          bool same = true;
          std::vector<uint64_t> mine, theirs;
          for (const Step &s : plans[p].steps)
            if (s.kind == Step::kCtrl) mine.push_back(s.at * 4096 + s.value % 4096);
          for (const Step &s : runs[r].steps)
            if (s.kind == Step::kCtrl) theirs.push_back(s.at * 4096 + s.value % 4096);
          same = mine == theirs && runs[r].counters_at == plans[p].counters_at;
          if (same) found = int(r);
        }
      if (found < 0) {
        RunPlan alone = plans[p];
        alone.alone = k;
        alone.name = plans[p].name.substr(0, plans[p].name.find(' '));
        found = int(runs.size());
        runs.push_back(alone);
      }
      alone_of[p][size_t(k)] = found;
    }
  }
  std::vector<std::function<std::string()>> jobs;
  for (const RunPlan &r : runs) jobs.push_back([r] { return run_plan(r); });
  const std::vector<ChildResult> children = run_children(jobs);

  Verdict verdict;
  std::vector<RunResult> results(children.size());
  for (size_t r = 0; r < children.size(); ++r) {
    std::printf("%s", children[r].log.c_str());
    const std::string failure = unpack_result(children[r], &results[r]);
    const std::string name =
        runs[r].name + (runs[r].alone >= 0 ? format(" alone run of carrier %d", runs[r].alone) : " shared run");
    if (!failure.empty()) verdict.failures.push_back(name + ": " + failure);
    for (const std::string &p : results[r].problems)
      if (failure.find(p) == std::string::npos) verdict.failures.push_back(p);
  }
  for (size_t p = 0; p < plans.size(); ++p) {
    const RunResult &shared = results[shared_of[p]];
    verdict.odd_frames += shared.odd_frames;
    std::printf("  %s: %d frames of the odd carriers closed\n", plans[p].name.c_str(), shared.odd_frames);
    for (int k : plans[p].compared) {
      const RunResult &alone = results[size_t(alone_of[p][size_t(k)])];
      if (alone.beats[k].empty()) {
        verdict.failures.push_back(format("%s: carrier %d delivered nothing alone, so nothing was compared",
                                          plans[p].name, k));
        continue;
      }
      std::string diff = compare_stream(alone.beats[k], shared.beats[k], plans[p].compare_until);
      for (int i = 0; i <= kCounterCount && diff.empty(); ++i)
        if (alone.counters[k][size_t(i)] != shared.counters[k][size_t(i)])
          diff = format("%s reads %u alone, %u shared", counter_name(i), alone.counters[k][size_t(i)],
                        shared.counters[k][size_t(i)]);
      std::printf("  %s, carrier %d: %zu beats alone, %zu shared: %s\n", plans[p].name.c_str(), k, alone.beats[k].size(),
                  shared.beats[k].size(), diff.empty() ? "equal to its alone run" : diff.c_str());
      if (!diff.empty()) verdict.failures.push_back(format("%s, carrier %d against its alone run: ", plans[p].name, k) + diff);
    }
  }
  return verdict;
}

// ----------------------------------------------------------------------------
// Extremes of every field
// ----------------------------------------------------------------------------
constexpr uint64_t kExtremeSeed = 6101;
constexpr uint64_t kFieldDwell = 1800;
constexpr int kOdd = 2;

std::string hex(uint32_t value) { return format("0x%x", value); }

std::vector<uint32_t> field_values(const Field &f, int credit_room) {
  const std::string name = f.name;
  if (name == "ENABLE") return {0, 1};
  if (name == "RATIO") return {2, 128, 65};
  if (name == "CREDIT") return {1, uint32_t(credit_room), uint32_t(credit_room / 2)};
  const uint32_t top = field_mask(f);
  return {0, top, (top >> 1) + 1};
}

RunPlan extremes_plan() {
  RunPlan plan;
  plan.name = "top_reg_values_extremes";
  plan.seed = kExtremeSeed;
  plan.compared = {0, 1};
  plan.odd = {kOdd};
  const ChannelParams probe = feed(1, kExtremeSeed);
  plan.bring_up = base_words(probe);
  const Words base = plan.bring_up[kOdd];
  const int credit_room = 64 - int(plan.bring_up[0][0] >> 24) - int(plan.bring_up[1][0] >> 24);
  const uint64_t frame = symbol_clock(kLanes[kOdd].rate, sir::kSofLen + sir::kHdrLen + sir::kBlockLen);
  uint64_t at = 3 * frame;

  // each step starts where the dwell of the last one ends
  auto add = [&](Step s, uint64_t dwell) {
    s.at = at;
    s.carrier = kOdd;
    plan.steps.push_back(s);
    at += dwell;
  };
  auto settings = [&](const std::string &what, const Words &w, uint64_t dwell) {
    Step s;
    s.kind = Step::kSettings;
    s.words = w;
    s.what = what;
    add(s, dwell);
  };
  auto global = [&](Step::Kind kind, uint32_t value, int strobes, const std::string &what, uint64_t dwell) {
    Step s;
    s.kind = kind;
    s.value = value;
    s.strobes = strobes;
    s.what = what;
    add(s, dwell);
  };
  // a step that waits for a frame of the carrier on the stream
  auto on_frame = [&](Step::Kind kind, const Words &w, const std::string &what) {
    Step s;
    s.kind = kind;
    s.words = w;
    s.on_open_frame = true;
    s.wait = 4 * frame;
    s.must_reach = true;
    s.what = what;
    add(s, 4 * frame + frame);
  };

  // changes while the carrier runs: restart under a frame, retune and back
  on_frame(Step::kRestartOnly, Words{}, "restart while a frame is on the stream");
  Words retuned = base;
  set_field(retuned, field_named("FREQ"), get_field(base, "FREQ") + uint32_t(0.004 * 4294967296.0 * 25e6 / sir::kSampleRate));
  settings("retune by 0.4% of the symbol rate", retuned, frame);
  Words inverted = base;
  for (int j = 0; j < kCfgWords; ++j) inverted[size_t(j)] ^= 0xFFFFFFFFu;
  {
    Step s;
    s.kind = Step::kShadowOnly;
    s.words = inverted;
    s.what = "every shadow bit inverted, no restart";
    add(s, 2000);
  }
  on_frame(Step::kSettings, base, "retune back while a frame is on the stream");

  // every field at its minimum, maximum and a middle value
  for (const Field &f : kFields)
    for (uint32_t v : field_values(f, credit_room)) {
      Words w = base;
      set_field(w, f, v);
      settings(std::string(f.name) + " " + hex(v), w, kFieldDwell);
    }

  // values that the plan check refuses, written and restarted all the same
  const uint32_t refused_ratios[] = {0, 1, 129, 255};
  for (uint32_t v : refused_ratios) {
    Words w = base;
    set_field(w, field_named("RATIO"), v);
    settings("RATIO " + hex(v) + " (refused)", w, 1500);
  }
  const uint32_t refused_credits[] = {0, uint32_t(credit_room + 1), 255};
  for (uint32_t v : refused_credits) {
    Words w = base;
    set_field(w, field_named("CREDIT"), v);
    settings("CREDIT " + hex(v) + " (refused)", w, 1500);
  }
  settings("own settings", base, 3000);

  // global registers and the carrier's event registers
  global(Step::kIntEnable, 0x7F, 0xF, "INT_ENABLE 0x7f", 600);
  global(Step::kIntEnable, 0xFFFFFFFF, 0xF, "INT_ENABLE 0xffffffff", 600);
  global(Step::kIntEnable, 0x2A, 0xF, "INT_ENABLE 0x2a", 600);
  global(Step::kIntClear, 0xFFFFFFFF, 0xF, "INT_STATUS 0xffffffff", 600);
  global(Step::kIntClear, 0x15, 0x1, "INT_STATUS 0x15", 600);
  global(Step::kStickyClear, 0xFFFFFFFF, 0xF, "STICKY 0xffffffff", 600);
  global(Step::kStickyClear, 0x40, 0x1, "STICKY 0x40", 600);
  global(Step::kCounterClear, 0, 0xF, "CNT_CLR 0", 600);
  global(Step::kCounterClear, 0xAA, 0x1, "CNT_CLR 0xaa", 600);
  global(Step::kCounterClear, 0x1FF, 0x1, "CNT_CLR 0x1ff, byte 1 strobe low", 600);
  global(Step::kCounterClear, 0xFFFFFFFF, 0xF, "CNT_CLR 0xffffffff", 600);
  global(Step::kRestartWord, 0xFFFFFFFF, 0xF, "RESTART 0xffffffff, carrier 15 restarted", 1500);
  global(Step::kRestartWord, 0xFFFFFE00u | SIR_RF_RESTART_GO_MASK | kOdd, 0xF, "RESTART 0xfffffe02", 1500);
  global(Step::kIntEnable, 0, 0xF, "INT_ENABLE 0", 600);

  // back to its own settings, then STEER_EN toggled in every run
  settings("own settings", base, 2 * frame);
  plan.counters_at = at;
  at += 1000;
  plan.compare_until = at;
  const uint32_t toggles[] = {0xFFFFFFFF, 0, 1, 0xFFFFFFFE, 1};
  for (uint32_t v : toggles) global(Step::kCtrl, v, 0xF, "CTRL " + hex(v), 4000 + 1000 * (v & 1));
  global(Step::kCtrl, 0, 0xF, "CTRL 0", frame);
  plan.samples = at;
  return plan;
}

Register extremes("top_reg_values_extremes", [] {
  const RunPlan plan = extremes_plan();
  std::printf("  %zu steps, %llu clocks of input, carriers 0 and 1 compared up to clock %llu\n", plan.steps.size(),
              (unsigned long long)plan.samples, (unsigned long long)plan.compare_until);
  const Verdict verdict = run_plans({plan});
  std::vector<std::string> failures = verdict.failures;
  if (!verdict.odd_frames) failures.push_back("carrier 2 closed no frame, so its frames were not checked");
  fail_on(failures);
});

// ----------------------------------------------------------------------------
// Random values of every field
// ----------------------------------------------------------------------------
constexpr int kRandomSeeds = 16;
constexpr uint64_t kRandomFirstSeed = 6201;
constexpr uint64_t kRandomClocks = 420000;

uint32_t random_field(std::mt19937_64 &rng, const Field &f, uint32_t own, int credit_room) {
  const std::string name = f.name;
  const double pick = std::uniform_real_distribution<double>(0, 1)(rng);
  if (pick < 0.4) return own;
  if (name == "ENABLE") return pick < 0.9 ? 1 : 0;
  if (name == "RATIO" && pick < 0.9) return uint32_t(2 + rng() % 127);
  if (name == "CREDIT" && pick < 0.9) return uint32_t(1 + rng() % uint64_t(std::max(1, credit_room)));
  return uint32_t(rng()) & field_mask(f);
}

RunPlan random_plan(int index) {
  RunPlan plan;
  plan.name = format("top_reg_values_random seed %d", index);
  std::mt19937_64 rng(kRandomFirstSeed + uint64_t(index));
  plan.seed = kExtremeSeed;
  plan.samples = kRandomClocks;
  const bool two = (index & 1) != 0;
  plan.odd = two ? std::vector<int>{1, 2} : std::vector<int>{2};
  plan.compared = two ? std::vector<int>{0} : std::vector<int>{0, 1};
  plan.bring_up = base_words(feed(1, kExtremeSeed));
  uint64_t at = 20000 + rng() % 40000;
  while (at + 8000 < kRandomClocks) {
    Step s;
    s.at = at;
    s.carrier = plan.odd[rng() % plan.odd.size()];
    const Words &own = plan.bring_up[size_t(s.carrier)];
    int credit_room = 64;
    for (int k = 0; k < kPlanCarriers; ++k)
      if (k != s.carrier) credit_room -= int(plan.bring_up[size_t(k)][0] >> 24);
    const int kind = int(rng() % 16);
    if (kind < 11) {
      s.kind = kind < 9 ? Step::kSettings : kind < 10 ? Step::kShadowOnly : Step::kRestartOnly;
      s.words = own;
      std::string changed;
      for (const Field &f : kFields) {
        const uint32_t v = random_field(rng, f, get_field(own, f), credit_room);
        set_field(s.words, f, v);
        if (v != get_field(own, f)) changed += format(" %s=0x%x", f.name, v);
      }
      s.what = format("carrier %d%s%s", s.carrier, kind < 9 ? "" : kind < 10 ? " shadow only" : " restart only",
                      changed.empty() ? " own settings" : changed.c_str());
    } else if (kind == 11) {
      s.kind = Step::kCounterClear;
      s.value = uint32_t(rng());
      s.strobes = int(rng() % 16);
      s.what = format("carrier %d CNT_CLR 0x%x strobes 0x%x", s.carrier, s.value, s.strobes);
    } else if (kind == 12) {
      s.kind = Step::kStickyClear;
      s.value = uint32_t(rng());
      s.what = format("carrier %d STICKY 0x%x", s.carrier, s.value);
    } else if (kind == 13) {
      s.kind = Step::kIntEnable;
      s.value = uint32_t(rng());
      s.what = format("INT_ENABLE 0x%x", s.value);
    } else if (kind == 14) {
      s.kind = Step::kIntClear;
      s.value = uint32_t(rng());
      s.what = format("INT_STATUS 0x%x", s.value);
    } else {
      s.kind = Step::kRestartOnly;
      s.on_open_frame = true;
      s.wait = std::min<uint64_t>(60000, kRandomClocks - at - 6000);
      s.what = format("carrier %d restart while a frame is on the stream", s.carrier);
    }
    plan.steps.push_back(s);
    // a wait for a frame on the stream takes up to 200000 clocks
    at += s.on_open_frame ? 70000 : 1600 + rng() % 60000;
  }
  return plan;
}

Register random_values(
    "top_reg_values_random",
    [] {
      std::vector<RunPlan> plans;
      for (int n = 0; n < kRandomSeeds; ++n) plans.push_back(random_plan(n));
      const Verdict verdict = run_plans(plans);
      std::vector<std::string> failures = verdict.failures;
      if (!verdict.odd_frames) failures.push_back("the odd carriers closed no frame, so their frames were not checked");
      fail_on(failures);
    },
    true);

// ----------------------------------------------------------------------------
// Fields that act in lock, at their extremes from the start
// ----------------------------------------------------------------------------
// Carrier 2 is brought up with one field at its minimum or maximum and runs
// for eight of its frames (four of carrier 1), so that values that act only
// once it has acquired are reached where the value allows it.
constexpr const char *kLockFields[] = {"TIM_KPA", "TIM_KIA", "EQ_CMA",  "EQ_LMS", "EQ_LEAK", "PLL_KPA",
                                       "PLL_KIA", "PLL_KPT", "PLL_KIT", "FOFF",   "TIM_KPT", "TIM_KIT",
                                       "DGAIN",   "THRESH",  "MISS",    "TRKHDR", "HDRTO",   "SETTLE",
                                       "LOL",     "HOLD",    "REACQ",   "SATTH",  "SCALE"};

Register in_lock(
    "top_reg_values_in_lock",
    [] {
      const uint64_t frame = symbol_clock(kLanes[kOdd].rate, sir::kSofLen + sir::kHdrLen + sir::kBlockLen);
      std::vector<RunPlan> plans;
      for (const char *name : kLockFields) {
        const Field &f = field_named(name);
        for (uint32_t v : {0u, field_mask(f)}) {
          RunPlan plan;
          plan.name = format("top_reg_values_in_lock %s=0x%x", name, v);
          plan.seed = kExtremeSeed;
          plan.samples = 8 * frame;
          plan.compared = {0, 1};
          plan.odd = {kOdd};
          plan.bring_up = base_words(feed(1, kExtremeSeed));
          set_field(plan.bring_up[kOdd], f, v);
          plans.push_back(plan);
        }
      }
      const Verdict verdict = run_plans(plans);
      std::printf("  %d frames of carrier 2 closed in %zu runs\n", verdict.odd_frames, plans.size());
      fail_on(verdict.failures);
    },
    true);

}  // namespace
}  // namespace tb
