// ============================================================================
// tests.h : test registry of the top-level suite
// ============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace tb {

struct TestCase {
  std::string name;
  std::function<void()> body;  // throws TestFailure
  bool long_run = false;       // left out of "all", run by name or by "long"
};

std::vector<TestCase> &registry();

struct Register {
  Register(const std::string &name, std::function<void()> body, bool long_run = false) {
    registry().push_back({name, std::move(body), long_run});
  }
};

}  // namespace tb
