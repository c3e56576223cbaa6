// ============================================================================
// link.h : carrier plans, timing and checks shared by the tests
// ============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "helpers.h"
#include "scoreboard.h"
#include "settings.h"
#include "sir_channel.h"

namespace tb {

constexpr uint64_t kRandSeed = 2;      // model seed of every bench
constexpr uint64_t kPollClocks = 500;  // state polling period
constexpr int kLeadIn = 256;           // filler symbols ahead of the first SOF
constexpr double kLinkLoss = 1.0;      // dB, section 4 of the test plan

// ----------------------------------------------------------------------------
// Plans and bring-up
// ----------------------------------------------------------------------------
// The timers follow the longest frame the carrier sends
CarrierPlan plan_for(const sir::CarrierParams &c, int carriers);
CarrierSettings settings_for(const sir::CarrierParams &c, int carriers = 1);
std::vector<CarrierSettings> settings_for(const sir::ChannelParams &params);

void bring_up(Bench &bench, const CarrierSettings &settings);
void bring_up(Bench &bench, const std::vector<CarrierSettings> &settings, bool steering);

// ----------------------------------------------------------------------------
// Symbol positions and clocks
// ----------------------------------------------------------------------------
// first SOF symbol of frame n
long frame_start(const sir::CarrierParams &c, int n);
double symbol_seconds(const sir::CarrierParams &c, double symbol);
uint64_t symbol_clock(double rate, double symbol);
uint64_t symbol_clock(const sir::CarrierParams &c, double symbol);
double latency_symbols(double rate);

// ----------------------------------------------------------------------------
// Sent frames and checks
// ----------------------------------------------------------------------------
struct SentFrames {
  std::vector<sir::FrameRecord> frames;
  size_t finished = 0;  // leading frames that must have left the block
};

// Frames whose last symbol was sent at least margin symbols before the carrier's current time
std::vector<sir::FrameRecord> finished(sir::CarrierSource &source, double margin_symbols, double after_symbol = -1);

// The burst and gap positions are computed ahead, so they are checked against the frames sent
void expect_frame_at(sir::CarrierSource &source, int frame, long symbol);

// Runs while reading the state of carrier 0 every kPollClocks
void run_polled(Bench &bench, uint64_t clocks, const std::function<void(uint32_t)> &seen);

CheckOptions link_options(double esn0_db, int min_frames);
void report(Bench &bench, const std::string &name, const CarrierResult &r);

// ----------------------------------------------------------------------------
// Beats of child runs
// ----------------------------------------------------------------------------
// A child run returns a line with its error count and first error, then one
// line per beat of the listed carriers
std::string pack_beats(const Bench &bench, const std::vector<std::string> &problems, const std::vector<Beat> *beats,
                       const std::vector<int> &carriers);
// Sorts the beats by TDEST into beats[16] and returns the child's failure, empty when it passed
std::string unpack_beats(const ChildResult &child, std::vector<Beat> *beats);

}  // namespace tb
