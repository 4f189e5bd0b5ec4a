// Simulation entry: +test=NAME +seed=N, +list for the registered tests, +list_shared for the
// tests that start from a fixture, or +serve=FIFO +fixture=NAME +seed=N +group_log=FILE
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "sme_tb.h"
#include "sme_tb_cov.h"
#include "sme_tb_shared.h"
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

  if (plusarg(argc, argv, "+list_shared")) {
    for (const TestInfo& info : test_registry())
      if (!info.fixture.empty())
        for (uint64_t seed : info.seeds)
          printf("%s %llu %s\n", info.name.c_str(), (unsigned long long)seed, info.fixture.c_str());
    return 0;
  }
  if (plusarg(argc, argv, "+list")) {
    for (const TestInfo& info : test_registry())
      for (uint64_t seed : info.seeds) printf("%s %llu\n", info.name.c_str(), (unsigned long long)seed);
    return 0;
  }

  if (const char* fifo = plusarg(argc, argv, "+serve=")) {
    const char* fixture = plusarg(argc, argv, "+fixture=");
    const char* seed_arg = plusarg(argc, argv, "+seed=");
    const char* group_log = plusarg(argc, argv, "+group_log=");
    if (!fixture || !seed_arg || !group_log) {
      fprintf(stderr, "usage: %s +serve=FIFO +fixture=NAME +seed=N +group_log=FILE\n", argv[0]);
      return 2;
    }
    if (const char* bins = plusarg(argc, argv, "+bins=")) enable_functional_coverage(bins);
    return serve_fixture(fifo, fixture, strtoull(seed_arg, nullptr, 0), group_log);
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
  return run_test(tb, name, seed, [&] {
    tb.reset();
    tb.wait_running();
    info->fn(tb);
  });
}
