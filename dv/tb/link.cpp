// ============================================================================
// link.cpp : carrier plans, timing and checks shared by the tests
// ============================================================================
#include "link.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "regmap.h"
#include "sir_refmodel.h"

namespace tb {

// ----------------------------------------------------------------------------
// Plans and bring-up
// ----------------------------------------------------------------------------
CarrierPlan plan_for(const sir::CarrierParams &c, int carriers) {
  CarrierPlan plan;
  plan.symbol_rate = c.symbol_rate;
  plan.frequency = c.frequency;
  plan.rolloff = c.rolloff;
  plan.carriers = carriers;
  plan.frame_symbols = sir::frame_symbols(c.default_frame.fields);
  for (const sir::FrameSpec &f : c.frames) plan.frame_symbols = std::max(plan.frame_symbols, sir::frame_symbols(f.fields));
  return plan;
}

CarrierSettings settings_for(const sir::CarrierParams &c, int carriers) { return compute_settings(plan_for(c, carriers)); }

std::vector<CarrierSettings> settings_for(const sir::ChannelParams &params) {
  std::vector<CarrierSettings> all;
  for (const sir::CarrierParams &c : params.carriers) all.push_back(settings_for(c, int(params.carriers.size())));
  return all;
}

void bring_up(Bench &bench, const CarrierSettings &settings) {
  bench.reset(8);
  bench.run(16);
  set_steering(bench, true);
  if (!configure_carrier(bench, 0, settings)) bench.error("carrier plan refused");
}

void bring_up(Bench &bench, const std::vector<CarrierSettings> &settings, bool steering) {
  bench.reset(8);
  bench.run(16);
  set_steering(bench, steering);
  for (size_t k = 0; k < settings.size(); ++k)
    if (!configure_carrier(bench, int(k), settings[k])) bench.error("restart of carrier " + std::to_string(k) + " refused");
}

// ----------------------------------------------------------------------------
// Symbol positions and clocks
// ----------------------------------------------------------------------------
long frame_start(const sir::CarrierParams &c, int n) {
  long symbol = 0;
  for (int k = 0; k <= n; ++k) {
    const sir::FrameSpec &f = k < int(c.frames.size()) ? c.frames[k] : c.default_frame;
    symbol += f.gap_before;
    if (k < n) symbol += sir::frame_symbols(f.fields);
  }
  return symbol;
}

double symbol_seconds(const sir::CarrierParams &c, double symbol) { return symbol / c.symbol_rate; }

uint64_t symbol_clock(double rate, double symbol) { return uint64_t(symbol / rate * sir::kSampleRate); }

uint64_t symbol_clock(const sir::CarrierParams &c, double symbol) { return symbol_clock(c.symbol_rate, symbol); }

double latency_symbols(double rate) { return 15000 * rate / sir::kSampleRate + 200; }

// ----------------------------------------------------------------------------
// Sent frames and checks
// ----------------------------------------------------------------------------
std::vector<sir::FrameRecord> finished(sir::CarrierSource &source, double margin_symbols, double after_symbol) {
  std::vector<sir::FrameRecord> done;
  for (const sir::FrameRecord &r : source.frames())
    if (double(r.first_symbol) > after_symbol &&
        double(r.first_symbol + sir::frame_symbols(r.spec.fields)) + margin_symbols < source.symbol_time())
      done.push_back(r);
  return done;
}

void expect_frame_at(sir::CarrierSource &source, int frame, long symbol) {
  for (const sir::FrameRecord &r : source.frames())
    if (r.index == frame && r.first_symbol != symbol)
      throw TestFailure("test setup: frame " + std::to_string(frame) + " sent at symbol " +
                        std::to_string(long(r.first_symbol)) + ", planned at " + std::to_string(symbol));
}

void run_polled(Bench &bench, uint64_t clocks, const std::function<void(uint32_t)> &seen) {
  const uint64_t end = bench.cycle() + clocks;
  while (bench.cycle() < end) {
    bench.run(std::min(kPollClocks, end - bench.cycle()));
    seen(state_of(bench, 0));
  }
}

CheckOptions link_options(double esn0_db, int min_frames) {
  CheckOptions o;
  o.esn0_db = esn0_db;
  o.loss_db = kLinkLoss;
  o.min_frames = min_frames;
  return o;
}

void report(Bench &bench, const std::string &name, const CarrierResult &r) {
  print_carrier_status(bench, 0);
  std::printf("  %s: %d frames checked, %ld bit errors in %ld bits (bound %ld)\n", name.c_str(), r.frames_checked,
              r.bit_errors, r.bits, r.bound);
}

// ----------------------------------------------------------------------------
// Beats of child runs
// ----------------------------------------------------------------------------
std::string pack_beats(const Bench &bench, const std::vector<std::string> &problems, const std::vector<Beat> *beats,
                       const std::vector<int> &carriers) {
  std::string text = std::to_string(bench.errors() + int(problems.size())) + "\t" +
                     (bench.errors() ? bench.first_error() : problems.empty() ? "" : problems.front()) + "\n";
  char line[96];
  for (int k : carriers)
    for (const Beat &b : beats[k]) {
      std::snprintf(line, sizeof line, "%d %llu %llx %x %d\n", b.dest, (unsigned long long)b.cycle,
                    (unsigned long long)b.data, b.user, int(b.last));
      text += line;
    }
  return text;
}

std::string unpack_beats(const ChildResult &child, std::vector<Beat> *beats) {
  if (child.result.rfind("FAIL ", 0) == 0) return child.result.substr(5);
  size_t tab = child.result.find('\t'), end = child.result.find('\n');
  if (tab == std::string::npos || end == std::string::npos) return "child run returned no result";
  std::string failure;
  if (std::atoi(child.result.substr(0, tab).c_str()) != 0)
    failure = child.result.substr(0, tab) + " errors, first: " + child.result.substr(tab + 1, end - tab - 1);
  size_t at = end + 1;
  while (at < child.result.size()) {
    size_t next = child.result.find('\n', at);
    if (next == std::string::npos) next = child.result.size();
    Beat b;
    unsigned long long cycle = 0, data = 0;
    unsigned user = 0;
    int last = 0;
    if (std::sscanf(child.result.c_str() + at, "%d %llu %llx %x %d", &b.dest, &cycle, &data, &user, &last) != 5)
      return "unparsed beat line from a child run";
    b.cycle = cycle;
    b.data = data;
    b.user = user;
    b.last = last != 0;
    beats[b.dest & (kCarriers - 1)].push_back(b);
    at = next + 1;
  }
  if (!child.ok && failure.empty()) failure = "child run failed";
  return failure;
}

}  // namespace tb
