// Simulation entry: +test=NAME +seed=N, or +list for the registered tests
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "sme_tb.h"
#include "sme_tb_cov.h"
#include "verilated.h"

using namespace sme_tb;

static const char* plusarg(int argc, char** argv, const char* name) {
  size_t len = strlen(name);
  for (int i = 1; i < argc; ++i)
    if (strncmp(argv[i], name, len) == 0) return argv[i] + len;
  return nullptr;
}

int main(int argc, char** argv) {
  set_args(argc, argv);

  if (plusarg(argc, argv, "+list")) {
    for (const TestInfo& info : test_registry())
      for (uint64_t seed : info.seeds) printf("%s %llu\n", info.name.c_str(), (unsigned long long)seed);
    return 0;
  }

  const char* name = plusarg(argc, argv, "+test=");
  if (!name) {
    fprintf(stderr, "usage: %s +test=NAME [+seed=N] | +list\n", argv[0]);
    return 2;
  }
  const TestInfo* info = nullptr;
  for (const TestInfo& t : test_registry())
    if (t.name == name) info = &t;
  if (!info) {
    printf("FAIL %s: no such test\n", name);
    return 1;
  }
  const char* seed_arg = plusarg(argc, argv, "+seed=");
  uint64_t seed = seed_arg ? strtoull(seed_arg, nullptr, 0) : info->seeds.front();

  if (const char* bins = plusarg(argc, argv, "+bins=")) enable_functional_coverage(bins);

  Tb tb(seed, name);
  try {
    tb.reset();
    tb.wait_running();
    info->fn(tb);
    if (tb.checks() == 0) tb.fail("the test made no checks");
  } catch (const Failure& failure) {
    printf("FAIL %s seed=%llu: %s\n", name, (unsigned long long)seed, failure.what());
    tb.write_coverage();
    return 1;
  } catch (const std::exception& e) {
    printf("FAIL %s seed=%llu: cycle %llu: exception: %s\n", name, (unsigned long long)seed,
           (unsigned long long)tb.cycle(), e.what());
    tb.write_coverage();
    return 1;
  }
  tb.write_coverage();
  printf("PASS %s seed=%llu cycles=%llu checks=%llu\n", name, (unsigned long long)seed,
         (unsigned long long)tb.cycle(), (unsigned long long)tb.checks());
  return 0;
}
