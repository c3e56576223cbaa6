// ============================================================================
// tests_runner.cpp : runner verdicts on listed failures
// ============================================================================
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <csignal>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "known_list.h"
#include "tests.h"

namespace tb {
namespace {

// wait status of a real child that exits with code, or dies of signal
int child_status(int code, int signal) {
  std::fflush(stdout);
  const pid_t pid = fork();
  if (pid < 0) throw TestFailure("fork failed");
  if (pid == 0) {
    if (signal) raise(signal);
    _exit(code);
  }
  int status = 0;
  if (waitpid(pid, &status, 0) != pid) throw TestFailure("waitpid failed");
  return status;
}

const char *verdict_name(Verdict v) { return v == Verdict::kPass ? "PASS" : v == Verdict::kKnown ? "KNOWN" : "FAIL"; }

// ----------------------------------------------------------------------------
// Listed and unlisted failures of every kind
// ----------------------------------------------------------------------------
// The list text and the logs stand for a test "t". Every case that does not
// fail with its listed outcome must fail the run.
Register runner_known("top_runner_known_outcomes", [] {
  const std::string list =
      "# comment\n"
      "t\t2 of 3 trials passed\tthe trial at +10% is not detected\n"
      "w\twatchdog: cycle budget of 100 exceeded\tstops in hold\n"
      "c\tcarrier 5: first frame\tnot run\n";
  std::map<std::string, KnownIssue> known;
  std::string problem;
  if (!parse_known_issues(list, &known, &problem)) throw TestFailure("list refused: " + problem);
  for (const char *bad : {"t\treason only\n", "t\t\tno outcome\n", "t\toutcome\t\n", "\tx\ty\n"}) {
    std::map<std::string, KnownIssue> ignored;
    if (parse_known_issues(bad, &ignored, &problem))
      throw TestFailure(std::string("list line accepted: ") + bad);
    std::string shown = bad;
    std::replace(shown.begin(), shown.end(), '\t', '|');
    std::printf("  refused %s: %s\n", shown.substr(0, shown.size() - 1).c_str(), problem.c_str());
  }

  const int failed = child_status(1, 0), passed = child_status(0, 0);
  const int odd_exit = child_status(3, 0), killed = child_status(0, SIGSEGV);
  const std::vector<std::string> trials = {"  result: 2 of 3", "FAIL t: 2 of 3 trials passed, 3 needed"};
  const std::vector<std::string> other = {"FAIL t: 3 errors, first: frame 4 never left the block"};
  const std::vector<std::string> checker = {"%Error: sir_fs_slot_sva.sv:40: Assertion failed in a_bar_single",
                                            "FAIL t: assertion failed at cycle 13160"};
  const std::vector<std::string> dog = {"FAIL w: watchdog: cycle budget of 100 exceeded"};
  const std::vector<std::string> dog_later = {"FAIL w: watchdog: cycle budget of 200 exceeded"};
  const std::vector<std::string> child = {"FAIL c: 1 failures, first: shared run: child killed by signal 6"};
  const std::vector<std::string> child_text = {"FAIL c: 1 failures, first: carrier 5: first frame delivered is frame 5"};
  const std::vector<std::string> none;

  struct Case {
    const char *what;
    int status;
    const std::vector<std::string> &log;
    const char *test;
    bool listed;
    Verdict wanted;
  };
  const Case cases[] = {
      {"listed, outcome in the message", failed, trials, "t", true, Verdict::kKnown},
      {"listed, another failure", failed, other, "t", true, Verdict::kFail},
      {"listed, a checker fired", failed, checker, "t", true, Verdict::kFail},
      {"listed, killed by a signal", killed, trials, "t", true, Verdict::kFail},
      {"listed, exit status 3", odd_exit, trials, "t", true, Verdict::kFail},
      {"listed, no FAIL line", failed, none, "t", true, Verdict::kFail},
      {"listed, FAIL line of another test", failed, dog, "t", true, Verdict::kFail},
      {"listed watchdog, exact message", failed, dog, "w", true, Verdict::kKnown},
      {"listed watchdog, other budget", failed, dog_later, "w", true, Verdict::kFail},
      {"listed, child run crashed", failed, child, "c", true, Verdict::kFail},
      {"listed, child run's check", failed, child_text, "c", true, Verdict::kKnown},
      {"unlisted failure", failed, trials, "t", false, Verdict::kFail},
      {"listed and passing", passed, none, "t", true, Verdict::kPass},
  };
  int wrong = 0;
  for (const Case &c : cases) {
    const KnownIssue *entry = c.listed ? &known.at(c.test) : nullptr;
    const Judgement j = judge(c.status, c.log, c.test, entry);
    std::printf("  %-36s %-5s %s\n", c.what, verdict_name(j.verdict), j.why.c_str());
    if (j.verdict != c.wanted) {
      std::printf("  error: %s gives %s, %s expected\n", c.what, verdict_name(j.verdict), verdict_name(c.wanted));
      ++wrong;
    }
  }
  if (wrong) throw TestFailure(std::to_string(wrong) + " wrong verdicts on listed and unlisted failures");
});

}  // namespace
}  // namespace tb
