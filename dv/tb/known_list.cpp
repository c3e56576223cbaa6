// ============================================================================
// known_list.cpp : known-issue list and verdicts on listed failures
// ============================================================================
#include "known_list.h"

#include <sys/wait.h>

#include <fstream>
#include <sstream>

namespace tb {

// ----------------------------------------------------------------------------
// List entries
// ----------------------------------------------------------------------------
bool parse_known_issues(const std::string &text, std::map<std::string, KnownIssue> *entries, std::string *problem) {
  std::istringstream lines(text);
  std::string line;
  int number = 0;
  while (std::getline(lines, line)) {
    ++number;
    if (line.empty() || line[0] == '#') continue;
    const size_t first = line.find('\t');
    const size_t second = first == std::string::npos ? first : line.find('\t', first + 1);
    std::string fault;
    if (second == std::string::npos) fault = "not name, outcome and reason separated by tabs";
    else if (first == 0) fault = "no name";
    else if (second == first + 1) fault = "no outcome";
    else if (second + 1 == line.size()) fault = "no reason";
    if (!fault.empty()) {
      *problem = "line " + std::to_string(number) + ": " + fault;
      return false;
    }
    KnownIssue &entry = (*entries)[line.substr(0, first)];
    entry.outcome = line.substr(first + 1, second - first - 1);
    entry.reason = line.substr(second + 1);
  }
  return true;
}

bool read_known_issues(const std::string &path, std::map<std::string, KnownIssue> *entries, std::string *problem) {
  std::ifstream file(path);
  if (!file) {
    *problem = "cannot be read";
    return false;
  }
  std::stringstream text;
  text << file.rdbuf();
  return parse_known_issues(text.str(), entries, problem);
}

// ----------------------------------------------------------------------------
// Verdict on one finished test
// ----------------------------------------------------------------------------
bool failure_message(const std::vector<std::string> &log, const std::string &test, std::string *message) {
  const std::string head = "FAIL " + test + ": ";
  for (size_t n = log.size(); n-- > 0;)
    if (log[n].rfind(head, 0) == 0) {
      *message = log[n].substr(head.size());
      return true;
    }
  return false;
}

// The bench, the runner and the child runs word these failures so
bool hard_failure(const std::string &message) {
  static const char *const kMarks[] = {"watchdog: cycle budget", "assertion failed at cycle", "killed by signal",
                                       "timeout waiting for",    "never finished",            "no result"};
  for (const char *mark : kMarks)
    if (message.find(mark) != std::string::npos) return true;
  return message.rfind("exception ", 0) == 0;
}

Judgement judge(int status, const std::vector<std::string> &log, const std::string &test, const KnownIssue *listed) {
  Judgement j;
  if (WIFSIGNALED(status)) {
    j.why = "killed by signal " + std::to_string(WTERMSIG(status));
    return j;
  }
  if (!WIFEXITED(status)) {
    j.why = "ended with wait status " + std::to_string(status);
    return j;
  }
  if (WEXITSTATUS(status) == 0) {
    j.verdict = Verdict::kPass;
    return j;
  }
  if (WEXITSTATUS(status) != 1) {
    j.why = "exited with status " + std::to_string(WEXITSTATUS(status));
    return j;
  }
  std::string message;
  if (!failure_message(log, test, &message)) {
    j.why = "no FAIL line of its own in the log";
    return j;
  }
  j.why = message;
  if (!listed) return j;
  const bool hard = hard_failure(message);
  if (hard ? message == listed->outcome : message.find(listed->outcome) != std::string::npos) {
    j.verdict = Verdict::kKnown;
    return j;
  }
  j.why = message + (hard ? " (a watchdog, assertion, crash or time-out, listed outcome differs)"
                          : " (listed outcome not in the message)");
  return j;
}

}  // namespace tb
