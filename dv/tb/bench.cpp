// ============================================================================
// bench.cpp : top-level harness, drivers, sink and watchdog
// ============================================================================
#include "bench.h"

#include <sys/mman.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <atomic>
#include <chrono>
#include <cstdio>
#include <map>
#include <new>

#include "Vsir_demod.h"
#include "sir_demod_regs.h"
#include "verilated.h"

namespace tb {

// ----------------------------------------------------------------------------
// APB4 master
// ----------------------------------------------------------------------------
void ApbMaster::abort() {
  phase_ = kIdle;
  waits_ = 0;
}

void ApbMaster::sample(Vsir_demod *dut, bool in_reset) {
  if (in_reset || phase_ != kAccess) return;
  if (!dut->pready) {
    ++waits_;
    return;
  }
  ApbResult result;
  result.data = dut->prdata;
  result.slverr = dut->pslverr;
  result.waits = waits_;
  ++transfers_;
  phase_ = kIdle;
  if (current_.done) current_.done(result);
}

void ApbMaster::drive(Vsir_demod *dut) {
  if (phase_ == kSetup) {
    dut->penable = 1;
    phase_ = kAccess;
    return;
  }
  if (phase_ == kAccess) return;
  if (queue_.empty()) {
    // idle bus carries junk so that a slave never relies on it
    dut->psel = 0;
    dut->penable = 0;
    dut->paddr = (dut->paddr * 1103515245u + 12345u) & 0xFFF;
    dut->pwdata = dut->pwdata * 2654435761u + 1;
    return;
  }
  current_ = queue_.front();
  queue_.pop_front();
  waits_ = 0;
  dut->psel = 1;
  dut->penable = 0;
  dut->pwrite = current_.write;
  dut->paddr = current_.addr & 0xFFF;
  dut->pwdata = current_.write ? current_.data : 0;
  dut->pstrb = current_.write ? current_.strb : 0;
  dut->pprot = transfers_ & 7;  // the slave ignores PPROT
  phase_ = kSetup;
}

// ----------------------------------------------------------------------------
// Stream sink
// ----------------------------------------------------------------------------
void AxisSink::set_pattern(const ReadyPattern &pattern) {
  pattern_ = pattern;
  rng_.seed(pattern.seed);
}

bool AxisSink::next_ready(uint64_t cycle) {
  switch (pattern_.kind) {
    case ReadyPattern::kAlways:
      return true;
    case ReadyPattern::kRandom:
      return std::uniform_real_distribution<double>(0, 1)(rng_) < pattern_.probability;
    case ReadyPattern::kStalls:
      return pattern_.stall_period == 0 || (cycle % pattern_.stall_period) >= pattern_.stall_length;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
Bench::Bench(const std::string &name, uint64_t rand_seed, uint64_t budget)
    : name_(name), budget_(budget), started_(std::chrono::steady_clock::now()) {
  ctx_.reset(new VerilatedContext);
  // every context needs its own arguments, or $test$plusargs in the checkers
  // stops the model; +verilator+ options stay out, so seeds are those below
  std::vector<const char *> argv = {"sim"};
  for (const std::string &arg : runner_settings().plusargs) argv.push_back(arg.c_str());
  ctx_->commandArgs(int(argv.size()), argv.data());
  ctx_->randReset(2);
  ctx_->randSeed(int(rand_seed));
  ctx_->fatalOnError(false);
  ctx_->assertOn(true);
  dut_ = new Vsir_demod{ctx_.get(), "top"};
  // rst_n starts high so that the first reset() gives a real falling edge
  dut_->clk = 0;
  dut_->rst_n = 1;
  dut_->smp_valid = 0;
  dut_->psel = 0;
  dut_->penable = 0;
  dut_->m_axis_tready = 1;
  in_reset_ = false;
  dut_->eval();
}

Bench::~Bench() {
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started_).count();
  std::printf("  %s: %llu clocks in %.1f s (%.0f clocks/s)\n", name_.c_str(), (unsigned long long)cycle_, seconds,
              seconds > 0 ? double(cycle_) / seconds : 0.0);
  dut_->final();
  delete dut_;
}

bool Bench::irq() const { return dut_->irq; }

void Bench::error(const std::string &message) {
  if (errors_ < 20) std::printf("  error @%llu: %s\n", (unsigned long long)cycle_, message.c_str());
  if (errors_ == 0) first_error_ = message;
  ++errors_;
}

void Bench::expect_no_errors() {
  if (errors_) throw TestFailure(std::to_string(errors_) + " errors, first: " + first_error_);
}

void Bench::drive_inputs() {
  // sample bus
  if (channel_ && samples_on_) {
    sir::Sample s = channel_->next();
    dut_->smp_valid = 1;
    dut_->smp_i = uint16_t(s.i) & 0xFFF;
    dut_->smp_q = uint16_t(s.q) & 0xFFF;
    dut_->smp_sat = s.sat;
  } else {
    dut_->smp_valid = 0;
    dut_->smp_i = 0;
    dut_->smp_q = 0;
    dut_->smp_sat = 0;
  }
  apb_.drive(dut_);
  ready_ = sink_.next_ready(cycle_);
  dut_->m_axis_tready = ready_;
}

void Bench::check_stream() {
  const bool valid = dut_->m_axis_tvalid;
  // the synchronizer holds the block in reset for two clocks after rst_n rises
  const bool releasing = cycle_ < released_at_ + kResetSyncClocks;
  if (in_reset_ || releasing) {
    const char *when = in_reset_ ? "while reset is asserted" : "while reset is being released";
    if (valid) error(std::string("TVALID high ") + when);
    if (dut_->pready) error(std::string("PREADY high ") + when);
    held_ = false;
    return;
  }
  Beat beat;
  beat.cycle = cycle_;
  beat.data = dut_->m_axis_tdata;
  beat.dest = dut_->m_axis_tdest;
  beat.user = dut_->m_axis_tuser;
  beat.last = dut_->m_axis_tlast;
  if (held_) {
    if (!valid)
      error("TVALID dropped before TREADY");
    else if (beat.data != held_beat_.data || beat.dest != held_beat_.dest || beat.user != held_beat_.user ||
             beat.last != held_beat_.last)
      error("stream beat changed while waiting for TREADY");
  }
  if (valid && ready_) {
    held_ = false;
    if (sink_.on_beat) sink_.on_beat(beat);
  } else if (valid) {
    held_ = true;
    held_beat_ = beat;
  } else {
    held_ = false;
  }
}

void Bench::tick() {
  // handshakes seen at the rising edge
  dut_->eval();
  apb_.sample(dut_, in_reset_);
  check_stream();

  dut_->clk = 1;
  dut_->eval();
  ctx_->timeInc(1);
  ++cycle_;
  if (ctx_->gotError()) throw TestFailure("assertion failed at cycle " + std::to_string(cycle_));

  dut_->clk = 0;
  drive_inputs();
  dut_->eval();
  ctx_->timeInc(1);

  if (cycle_ > budget_) throw TestFailure("watchdog: cycle budget of " + std::to_string(budget_) + " exceeded");
}

void Bench::run(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) tick();
}

void Bench::run_until(const std::function<bool()> &done, uint64_t limit, const char *what) {
  uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) throw TestFailure(std::string("timeout waiting for ") + what);
    tick();
  }
}

void Bench::set_reset(bool asserted) {
  if (in_reset_ && !asserted) released_at_ = cycle_;
  in_reset_ = asserted;
  dut_->rst_n = asserted ? 0 : 1;
  if (asserted) apb_.abort();
  if (asserted) {
    dut_->psel = 0;
    dut_->penable = 0;
  }
  dut_->eval();
}

void Bench::reset(int cycles) {
  set_reset(true);
  run(uint64_t(cycles));
  set_reset(false);
}

ApbResult Bench::access(bool write, uint32_t addr, uint32_t data, int strb) {
  bool done = false;
  ApbResult result;
  ApbMaster::Request request;
  request.write = write;
  request.addr = addr;
  request.data = data;
  request.strb = strb;
  request.done = [&](const ApbResult &r) {
    result = r;
    done = true;
  };
  apb_.push(request);
  run_until([&] { return done; }, 10000, "an APB transfer");
  check_waits(addr, write, data, strb, result);
  return result;
}

void Bench::check_waits(uint32_t addr, bool write, uint32_t data, int strb, const ApbResult &r) {
  // only a written GO bit starts a restart, and GO sits in byte 1
  const bool restart = write && (addr & 0xFFC) == SIR_RF_RESTART && (data & SIR_RF_RESTART_GO_MASK) && (strb & 0x2);
  const uint32_t loop_end = SIR_RF_LOOP_BASE + 16 * SIR_RF_LOOP_STRIDE;
  const bool snapshot = !write && (addr & 0xFFC) >= SIR_RF_LOOP_BASE && (addr & 0xFFC) < loop_end &&
                        ((addr & 0xFFC) - SIR_RF_LOOP_BASE) % SIR_RF_LOOP_STRIDE == SIR_RF_FREQ_OFFSET;
  const uint64_t expected = snapshot ? kSnapshotWaits : kApbWaits;
  if ((!restart && r.waits != expected) || (restart && r.waits < kRestartWaits)) {
    char text[96];
    std::snprintf(text, sizeof text, "APB %s of 0x%03x took %llu wait states", write ? "write" : "read", addr,
                  (unsigned long long)r.waits);
    error(text);
  }
}

uint32_t Bench::read(uint32_t addr) {
  ApbResult r = access(false, addr, 0);
  if (r.slverr) error("PSLVERR on read of 0x" + std::to_string(addr));
  return r.data;
}

void Bench::write(uint32_t addr, uint32_t data, int strb) {
  ApbResult r = access(true, addr, data, strb);
  if (r.slverr) {
    char text[96];
    std::snprintf(text, sizeof text, "PSLVERR on write of 0x%08x to 0x%03x", data, addr);
    error(text);
  }
}

// ----------------------------------------------------------------------------
// Runner settings and child runs
// ----------------------------------------------------------------------------
RunnerSettings &runner_settings() {
  static RunnerSettings settings;
  return settings;
}

// The slots live in memory shared across fork, and each test's borrowed
// slots and wait are counted apart, so that the runner can take back what a
// test held when it ends, however it ends.
constexpr int kMaxTests = 1024;

struct JobSlots {
  std::atomic<int> free;
  std::atomic<int> waiting;
  std::atomic<int> borrowed[kMaxTests];
  std::atomic<int> wanting[kMaxTests];
};

JobSlots *create_job_slots(int jobs, int tests) {
  if (tests > kMaxTests) return nullptr;
  void *memory = mmap(nullptr, sizeof(JobSlots), PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0);
  if (memory == MAP_FAILED) return nullptr;
  JobSlots *slots = new (memory) JobSlots;
  slots->free = jobs;
  slots->waiting = 0;
  for (int k = 0; k < kMaxTests; ++k) {
    slots->borrowed[k] = 0;
    slots->wanting[k] = 0;
  }
  return slots;
}

bool take_slot(JobSlots *slots, int owner) {
  int free = slots->free.load();
  while (free > 0)
    if (slots->free.compare_exchange_weak(free, free - 1)) {
      if (owner >= 0) ++slots->borrowed[owner];
      return true;
    }
  return false;
}

void give_slot(JobSlots *slots, int owner) {
  if (owner >= 0) --slots->borrowed[owner];
  ++slots->free;
}

void want_slot(JobSlots *slots, int owner, bool waiting) {
  if (slots->wanting[owner].exchange(waiting) != int(waiting)) slots->waiting += waiting ? 1 : -1;
}

bool slot_wanted(JobSlots *slots) { return slots->waiting.load() > 0; }

void reclaim_slots(JobSlots *slots, int owner) {
  want_slot(slots, owner, false);
  slots->free += 1 + slots->borrowed[owner].exchange(0);
}

namespace {
std::string read_all(FILE *file) {
  std::string text;
  if (!file) return text;
  std::fflush(file);
  std::rewind(file);
  char buffer[65536];
  size_t n;
  while ((n = std::fread(buffer, 1, sizeof buffer, file)) > 0) text.append(buffer, n);
  std::fclose(file);
  return text;
}
}  // namespace

std::vector<ChildResult> run_children(const std::vector<std::function<std::string()>> &jobs) {
  std::vector<ChildResult> results(jobs.size());
  std::vector<FILE *> logs(jobs.size(), nullptr), outputs(jobs.size(), nullptr);
  std::map<pid_t, size_t> running;
  const RunnerSettings &settings = runner_settings();
  const size_t width = size_t(std::max(1, settings.jobs));
  size_t next = 0, borrowed = 0;
  while (next < jobs.size() || !running.empty()) {
    // the test's own slot runs one child, every further one borrows a slot
    bool short_of_slots = false;
    while (next < jobs.size() && running.size() < width) {
      if (running.size() > borrowed) {
        if (settings.slots && !take_slot(settings.slots, settings.owner)) {
          short_of_slots = true;
          break;
        }
        ++borrowed;
      }
      const size_t index = next++;
      logs[index] = std::tmpfile();
      outputs[index] = std::tmpfile();
      if (!logs[index] || !outputs[index]) throw TestFailure("no temporary file for a child run");
      std::fflush(stdout);
      pid_t pid = fork();
      if (pid < 0) throw TestFailure("fork of a child run failed");
      if (pid == 0) {
        // the child prints into its own file, so that logs do not interleave
        dup2(fileno(logs[index]), 1);
        setvbuf(stdout, nullptr, _IOLBF, 0);
        std::string text;
        int rc = 0;
        try {
          text = jobs[index]();
        } catch (const std::exception &e) {
          text = std::string("FAIL ") + e.what();
          rc = 1;
        }
        std::fwrite(text.data(), 1, text.size(), outputs[index]);
        std::fflush(outputs[index]);
        std::fflush(stdout);
        _exit(rc);
      }
      running[pid] = index;
    }
    if (settings.slots) want_slot(settings.slots, settings.owner, short_of_slots);
    int status = 0;
    pid_t pid = short_of_slots ? waitpid(-1, &status, WNOHANG) : wait(&status);
    if (pid == 0) {
      usleep(20000);
      continue;
    }
    if (pid < 0) break;
    auto it = running.find(pid);
    if (it == running.end()) continue;
    const size_t index = it->second;
    running.erase(it);
    // a slot is kept while jobs wait for it
    if (next == jobs.size() && borrowed > 0) {
      if (settings.slots) give_slot(settings.slots, settings.owner);
      --borrowed;
    }
    results[index].ok = WIFEXITED(status) && WEXITSTATUS(status) == 0;
    results[index].log = read_all(logs[index]);
    results[index].result = read_all(outputs[index]);
    if (!WIFEXITED(status)) results[index].result = "FAIL child killed by signal " + std::to_string(WTERMSIG(status));
  }
  for (size_t index = 0; index < jobs.size(); ++index)
    if (results[index].log.empty() && results[index].result.empty() && !results[index].ok)
      results[index].result = "FAIL child run never finished";
  return results;
}

}  // namespace tb
