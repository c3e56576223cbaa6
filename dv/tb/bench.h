// ============================================================================
// bench.h : top-level harness, drivers, sink and watchdog
// ============================================================================
#pragma once

#include <chrono>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "sir_channel.h"

class Vsir_demod;
class VerilatedContext;

namespace tb {

constexpr uint64_t kResetSyncClocks = 2;
constexpr uint64_t kApbWaits = 2;
constexpr uint64_t kRestartWaits = 8;
constexpr uint64_t kSnapshotWaits = 5;  // read of FREQ_OFFSET

struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// ----------------------------------------------------------------------------
// Observed stream beat
// ----------------------------------------------------------------------------
struct Beat {
  uint64_t cycle = 0;
  uint64_t data = 0;
  int dest = 0;
  uint32_t user = 0;
  bool last = false;
};

// ----------------------------------------------------------------------------
// APB4 master
// ----------------------------------------------------------------------------
struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
  uint64_t waits = 0;
};

class ApbMaster {
 public:
  struct Request {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    int strb = 0xF;
    std::function<void(const ApbResult &)> done;
  };
  void push(const Request &request) { queue_.push_back(request); }
  bool idle() const { return queue_.empty() && phase_ == kIdle; }
  // reset of the system around the master drops the transfer in flight
  void abort();
  // drive the bus for the coming clock edge
  void drive(Vsir_demod *dut);
  // look at the bus just before the edge
  void sample(Vsir_demod *dut, bool in_reset);
  uint64_t transfers() const { return transfers_; }

 private:
  enum Phase { kIdle, kSetup, kAccess };
  std::deque<Request> queue_;
  Phase phase_ = kIdle;
  Request current_;
  uint64_t waits_ = 0;
  uint64_t transfers_ = 0;
};

// ----------------------------------------------------------------------------
// AXI4-Stream sink with ready patterns
// ----------------------------------------------------------------------------
struct ReadyPattern {
  enum Kind { kAlways, kRandom, kStalls } kind = kAlways;
  double probability = 1.0;     // kRandom: chance of TREADY high
  uint64_t stall_length = 0;    // kStalls: clocks low
  uint64_t stall_period = 0;    // kStalls: clocks from one stall to the next
  uint64_t seed = 1;
};

class AxisSink {
 public:
  void set_pattern(const ReadyPattern &pattern);
  bool next_ready(uint64_t cycle);
  std::function<void(const Beat &)> on_beat;

 private:
  ReadyPattern pattern_;
  std::mt19937_64 rng_{1};
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class Bench {
 public:
  Bench(const std::string &name, uint64_t rand_seed, uint64_t budget);
  ~Bench();

  Vsir_demod *dut() { return dut_; }
  bool irq() const;
  uint64_t cycle() const { return cycle_; }
  void set_channel(sir::Channel *channel) { channel_ = channel; }
  void set_sample_enable(bool enable) { samples_on_ = enable; }
  AxisSink &sink() { return sink_; }
  ApbMaster &apb() { return apb_; }

  void tick();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()> &done, uint64_t limit, const char *what);
  void set_reset(bool asserted);
  void reset(int cycles);

  // blocking register access, fails the test on PSLVERR unless allowed
  uint32_t read(uint32_t addr);
  void write(uint32_t addr, uint32_t data, int strb = 0xF);
  ApbResult access(bool write, uint32_t addr, uint32_t data, int strb = 0xF);

  // soft checks
  void error(const std::string &message);
  int errors() const { return errors_; }
  const std::string &first_error() const { return first_error_; }
  void expect_no_errors();

  uint64_t budget() const { return budget_; }
  const std::string &name() const { return name_; }

 private:
  void drive_inputs();
  void check_stream();
  void check_waits(uint32_t addr, bool write, uint32_t data, int strb, const ApbResult &r);

  std::string name_;
  uint64_t budget_;
  std::chrono::steady_clock::time_point started_;
  std::unique_ptr<VerilatedContext> ctx_;
  Vsir_demod *dut_ = nullptr;
  sir::Channel *channel_ = nullptr;
  bool samples_on_ = true;
  ApbMaster apb_;
  AxisSink sink_;
  uint64_t cycle_ = 0;
  bool in_reset_ = false;
  uint64_t released_at_ = 0;
  bool ready_ = true;
  int errors_ = 0;
  std::string first_error_;
  // stream held while not accepted
  bool held_ = false;
  Beat held_beat_;
};

// ----------------------------------------------------------------------------
// Runner settings and child runs
// ----------------------------------------------------------------------------
// Job slots are shared by the runner and every test process it forks. A
// test holds one slot while it runs and borrows more for its child runs,
// which go ahead of tests not yet started.
struct JobSlots;
JobSlots *create_job_slots(int jobs, int tests);
bool take_slot(JobSlots *slots, int owner);  // false when none is free
void give_slot(JobSlots *slots, int owner);
void want_slot(JobSlots *slots, int owner, bool waiting);
bool slot_wanted(JobSlots *slots);
// returns the slots that a finished test still held, itself and its children
void reclaim_slots(JobSlots *slots, int owner);

struct RunnerSettings {
  int jobs = 1;                       // child runs at a time, at most
  std::vector<std::string> plusargs;  // for the model, +verilator+ ones left out
  JobSlots *slots = nullptr;          // none when the test runs outside the runner
  int owner = 0;                      // index of the running test
};

RunnerSettings &runner_settings();

struct ChildResult {
  bool ok = false;
  std::string log;     // what the child printed
  std::string result;  // what the job returned
};

// Runs every job in a child process, up to runner_settings().jobs at a time
// and no more than the job slots allow.
// A job that throws returns "FAIL " and the reason.
std::vector<ChildResult> run_children(const std::vector<std::function<std::string()>> &jobs);

}  // namespace tb
