// Test runs: one test on its own, or a fixture built once and forked for each test that shares it
#pragma once

#include <cstdint>
#include <functional>
#include <string>

#include "sme_tb.h"

namespace sme_tb {

// Runs body on tb and prints the PASS or FAIL line; returns the exit code of the run
int run_test(Tb& tb, const std::string& name, uint64_t seed, const std::function<void()>& body);

// Builds the fixture on one simulation, then forks a copy for each test that run_tests.sh asks
// for on the FIFO. Returns at "quit", and each copy exits with its test's code.
int serve_fixture(const std::string& fifo, const std::string& fixture, uint64_t seed, const std::string& group_log);

}  // namespace sme_tb
