// ============================================================================
// main.cpp : top-level test runner
// ============================================================================
#include <sys/resource.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "known_list.h"
#include "tests.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

std::string current_test = "sim";

int run_one(const tb::TestCase &test) {
  try {
    test.body();
  } catch (const tb::TestFailure &failure) {
    std::printf("FAIL %s: %s\n", test.name.c_str(), failure.what());
    return 1;
  } catch (const std::exception &e) {
    std::printf("FAIL %s: exception %s\n", test.name.c_str(), e.what());
    return 1;
  }
  std::printf("PASS %s\n", test.name.c_str());
  return 0;
}

void usage() {
  std::printf("usage: sim [--list] [--jobs N] [--logs DIR] [--known FILE] [--durations FILE] [test ...]\n");
}

// "name<TAB>value" per line, # starts a comment
std::map<std::string, std::string> read_list(const std::string &path, const char *what) {
  std::map<std::string, std::string> entries;
  if (path.empty()) return entries;
  std::ifstream file(path);
  if (!file) {
    std::printf("FAIL %s list %s cannot be read\n", what, path.c_str());
    std::exit(1);
  }
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    size_t tab = line.find('\t');
    entries[line.substr(0, tab)] = tab == std::string::npos ? "" : line.substr(tab + 1);
  }
  return entries;
}

// Wall-clock and processor seconds of one test. The processor time is that
// of the test's process and of every child run it waited for.
struct Duration {
  double wall = 0;
  double cpu = -1;  // not measured
};

// wall seconds and optional processor seconds, an entry without a number
// fails the run
std::map<std::string, Duration> read_durations(const std::string &path) {
  std::map<std::string, Duration> durations;
  for (const auto &entry : read_list(path, "duration")) {
    const char *text = entry.second.c_str();
    char *end = nullptr;
    Duration &d = durations[entry.first];
    d.wall = std::strtod(text, &end);
    if (end == text) {
      std::printf("FAIL duration list %s: no seconds for %s\n", path.c_str(), entry.first.c_str());
      std::exit(1);
    }
    char *cpu_end = nullptr;
    const double cpu = std::strtod(end, &cpu_end);
    if (cpu_end != end) d.cpu = cpu;
  }
  return durations;
}

// The list is written back with this run's times, so that it can replace
// the one that was read.
void write_durations(const std::string &path, const std::map<std::string, Duration> &durations) {
  std::ofstream file(path);
  file << "# Seconds of wall-clock time and of processor time (user and system, child\n"
          "# runs included) per top-level test, written by the test runner\n"
          "# (dv/tb/main.cpp) into build/top/logs/durations.txt. The runner starts the\n"
          "# longest tests by wall-clock time first, and those not listed ahead of all\n"
          "# others.\n";
  char line[160];
  for (const auto &entry : durations) {
    if (entry.second.cpu < 0)
      std::snprintf(line, sizeof line, "%s\t%.0f\n", entry.first.c_str(), entry.second.wall);
    else
      std::snprintf(line, sizeof line, "%s\t%.0f\t%.0f\n", entry.first.c_str(), entry.second.wall,
                    entry.second.cpu);
    file << line;
  }
}

double seconds_of(const timeval &t) { return double(t.tv_sec) + 1e-6 * double(t.tv_usec); }

}  // namespace

// Called by the final block of the top-level checker for every model, with
// that model's context current. One file per model, so child runs count too.
extern "C" void sir_coverage_write() {
#if VM_COVERAGE
  const char *dir = std::getenv("SIR_COV_DIR");
  if (!dir || !*dir) return;
  static int models = 0;
  const std::string path = std::string(dir) + "/" + current_test + "." + std::to_string(getpid()) + "." +
                           std::to_string(models++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path);
#endif
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<std::string> names;
  std::string logs = ".";
  std::string known_path, durations_path;
  int jobs = 1;
  bool list = false;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--list") list = true;
    else if (arg == "--jobs" && i + 1 < argc) jobs = std::max(1, std::atoi(argv[++i]));
    else if (arg == "--logs" && i + 1 < argc) logs = argv[++i];
    else if (arg == "--known" && i + 1 < argc) known_path = argv[++i];
    else if (arg == "--durations" && i + 1 < argc) durations_path = argv[++i];
    else if (arg == "--help") {
      usage();
      return 0;
    } else if (arg.rfind("+", 0) == 0) {
      // the bench gives these to every model it builds
      if (arg.rfind("+verilator+", 0) != 0) tb::runner_settings().plusargs.push_back(arg);
      continue;
    }
    else names.push_back(arg);
  }

  std::map<std::string, tb::KnownIssue> known;
  std::string problem;
  if (!known_path.empty() && !tb::read_known_issues(known_path, &known, &problem)) {
    std::printf("FAIL known-issue list %s: %s\n", known_path.c_str(), problem.c_str());
    return 1;
  }
  std::map<std::string, const tb::TestCase *> by_name;
  for (const tb::TestCase &t : tb::registry()) by_name[t.name] = &t;
  if (list) {
    for (const tb::TestCase &t : tb::registry()) std::printf("%s%s\n", t.name.c_str(), t.long_run ? " (long)" : "");
    return 0;
  }
  std::vector<const tb::TestCase *> selected;
  int unknown = 0;
  if (names.empty() || (names.size() == 1 && (names[0] == "all" || names[0] == "long")))
    for (const tb::TestCase &t : tb::registry()) {
      if (t.long_run == (!names.empty() && names[0] == "long")) selected.push_back(&t);
    }
  else
    for (const std::string &n : names) {
      if (by_name.count(n)) selected.push_back(by_name[n]);
      else {
        std::printf("FAIL %s: no such test\n", n.c_str());
        ++unknown;
      }
    }

  // longest first, those without a time ahead of all
  std::map<std::string, Duration> durations = read_durations(durations_path);
  auto expected = [&durations](const tb::TestCase *t) {
    auto it = durations.find(t->name);
    return it == durations.end() ? 1e30 : it->second.wall;
  };
  std::stable_sort(selected.begin(), selected.end(),
                   [&expected](const tb::TestCase *a, const tb::TestCase *b) { return expected(a) > expected(b); });

  tb::JobSlots *slots = tb::create_job_slots(jobs, int(selected.size()));
  if (!slots) {
    std::printf("FAIL no shared memory for the job slots\n");
    return 1;
  }
  tb::runner_settings().jobs = jobs;
  tb::runner_settings().slots = slots;

  // one child per test, each with its own log, while slots are free and no
  // running test waits for one
  int passed = 0, failed = unknown, known_failed = 0;
  double total_wall = 0, total_user = 0, total_system = 0;
  struct Running {
    const tb::TestCase *test;
    int owner;
    std::chrono::steady_clock::time_point start;
  };
  std::map<pid_t, Running> running;
  size_t next = 0;
  while (next < selected.size() || !running.empty()) {
    while (next < selected.size() && !tb::slot_wanted(slots) && tb::take_slot(slots, -1)) {
      const int owner = int(next);
      const tb::TestCase *test = selected[next++];
      std::fflush(stdout);
      pid_t pid = fork();
      if (pid == 0) {
        tb::runner_settings().owner = owner;
        current_test = test->name;
        std::string path = logs + "/" + test->name + ".log";
        if (!std::freopen(path.c_str(), "w", stdout)) _exit(3);
        setvbuf(stdout, nullptr, _IOLBF, 0);
        int rc = run_one(*test);
        std::fflush(stdout);
        _exit(rc);
      }
      running[pid] = {test, owner, std::chrono::steady_clock::now()};
    }
    int status = 0;
    rusage usage{};
    pid_t pid = wait4(-1, &status, WNOHANG, &usage);
    if (pid == 0) {
      usleep(50000);
      continue;
    }
    if (pid < 0) break;
    auto it = running.find(pid);
    if (it == running.end()) continue;
    const tb::TestCase *test = it->second.test;
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - it->second.start).count();
    const double user = seconds_of(usage.ru_utime), system = seconds_of(usage.ru_stime);
    const double cpu = user + system;
    total_wall += seconds;
    total_user += user;
    total_system += system;
    tb::reclaim_slots(slots, it->second.owner);
    running.erase(it);
    durations[test->name] = {seconds, cpu};
    std::string path = logs + "/" + test->name + ".log";
    std::ifstream log(path);
    std::string line;
    std::vector<std::string> lines;
    while (std::getline(log, line)) lines.push_back(line);
    auto listed = known.find(test->name);
    const tb::KnownIssue *entry = listed == known.end() ? nullptr : &listed->second;
    const tb::Judgement judged = tb::judge(status, lines, test->name, entry);
    if (judged.verdict == tb::Verdict::kPass) {
      ++passed;
      std::printf("PASS %-40s %6.1f s, cpu %6.1f s%s\n", test->name.c_str(), seconds, cpu,
                  entry ? "  (listed as a known issue)" : "");
    } else if (judged.verdict == tb::Verdict::kKnown) {
      // failed with its listed outcome, so the run does not fail
      ++known_failed;
      std::printf("KNOWN %-39s %6.1f s, cpu %6.1f s  (log %s)\n     %s\n     %s\n", test->name.c_str(), seconds,
                  cpu, path.c_str(), judged.why.c_str(), entry->reason.c_str());
    } else {
      ++failed;
      std::printf("FAIL %-40s %6.1f s, cpu %6.1f s  (log %s)\n     %s\n", test->name.c_str(), seconds, cpu,
                  path.c_str(), judged.why.c_str());
      if (entry) std::printf("     listed outcome: %s\n", entry->outcome.c_str());
      size_t from = lines.size() > 12 ? lines.size() - 12 : 0;
      for (size_t k = from; k < lines.size(); ++k) std::printf("     %s\n", lines[k].c_str());
    }
    std::fflush(stdout);
  }
  write_durations(logs + "/durations.txt", durations);
  std::printf("tests took %.0f s of wall-clock time in all, cpu %.0f s user and %.0f s system\n", total_wall,
              total_user, total_system);
  if (known_failed) std::printf("%d known issues failed as listed\n", known_failed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
