// ============================================================================
// known_list.h : known-issue list and verdicts on listed failures
// ============================================================================
#pragma once

#include <map>
#include <string>
#include <vector>

namespace tb {

// ----------------------------------------------------------------------------
// List entries
// ----------------------------------------------------------------------------
// One "name<TAB>outcome<TAB>reason" per line, # starts a comment. The
// outcome is the text that the failure message must contain.
struct KnownIssue {
  std::string outcome;
  std::string reason;
};

// false, with the line and its fault in problem, when a line is not of that
// form or an entry lacks its outcome or reason
bool parse_known_issues(const std::string &text, std::map<std::string, KnownIssue> *entries, std::string *problem);
bool read_known_issues(const std::string &path, std::map<std::string, KnownIssue> *entries, std::string *problem);

// ----------------------------------------------------------------------------
// Verdict on one finished test
// ----------------------------------------------------------------------------
enum class Verdict { kPass, kKnown, kFail };

struct Judgement {
  Verdict verdict = Verdict::kFail;
  std::string why;  // for a failure, what it was
};

// The message of the test's "FAIL <test>: <message>" line, the last one of
// the log. False when the log has none.
bool failure_message(const std::vector<std::string> &log, const std::string &test, std::string *message);

// A message that names a watchdog, an assertion, a crash or a time-out
bool hard_failure(const std::string &message);

// status as wait4 returns it. A listed test is known only when it exited
// with status 1 through its own FAIL line and the message contains the
// listed outcome, or, for a hard failure, is exactly the listed outcome.
Judgement judge(int status, const std::vector<std::string> &log, const std::string &test, const KnownIssue *listed);

}  // namespace tb
