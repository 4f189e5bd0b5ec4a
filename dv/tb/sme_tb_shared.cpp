// Test runs and the fork server of the shared fixtures
#include "sme_tb_shared.h"

#include <fcntl.h>
#include <poll.h>
#include <signal.h>
#include <sys/prctl.h>
#include <sys/resource.h>
#include <sys/time.h>
#include <sys/wait.h>
#include <unistd.h>

#include <chrono>
#include <cstdio>
#include <fstream>
#include <map>
#include <sstream>
#include <vector>

#include "Vsme_top.h"
#include "sme_tb_cov.h"

namespace sme_tb {

int run_test(Tb& tb, const std::string& name, uint64_t seed, const std::function<void()>& body) {
  try {
    body();
    if (tb.checks() == 0) tb.fail("the test made no checks");
  } catch (const Failure& failure) {
    printf("FAIL %s seed=%llu: %s\n", name.c_str(), (unsigned long long)seed, failure.what());
    tb.write_coverage();
    return 1;
  } catch (const std::exception& e) {
    printf("FAIL %s seed=%llu: cycle %llu: exception: %s\n", name.c_str(), (unsigned long long)seed,
           (unsigned long long)tb.cycle(), e.what());
    tb.write_coverage();
    return 1;
  }
  tb.write_coverage();

  // run_all.sh reads this form of the line to match each miss against the known issues
  if (!tb.missed_targets().empty()) {
    std::string missed;
    for (const std::string& text : tb.missed_targets()) missed += (missed.empty() ? "" : ", ") + text;
    printf("FAIL %s seed=%llu cycles=%llu checks=%llu: targets missed: %s\n", name.c_str(),
           (unsigned long long)seed, (unsigned long long)tb.cycle(), (unsigned long long)tb.checks(),
           missed.c_str());
    return 1;
  }
  printf("PASS %s seed=%llu cycles=%llu checks=%llu\n", name.c_str(), (unsigned long long)seed,
         (unsigned long long)tb.cycle(), (unsigned long long)tb.checks());
  return 0;
}

namespace {

using Clock = std::chrono::steady_clock;

double seconds(const timeval& time) { return double(time.tv_sec) + double(time.tv_usec) / 1e6; }

void write_file(const std::string& path, const std::string& text) {
  std::string temporary = path + ".tmp";
  {
    std::ofstream out(temporary);
    out << text;
  }
  rename(temporary.c_str(), path.c_str());
}

std::string read_text(const std::string& path) {
  std::ifstream in(path);
  std::stringstream text;
  text << in.rdbuf();
  return text.str();
}

struct Request {
  std::string name, log, time, rc, coverage, bins;
  unsigned timeout = 0;
};

bool parse(const std::string& line, Request& request) {
  std::istringstream in(line);
  std::string verb;
  in >> verb >> request.name >> request.log >> request.time >> request.rc >> request.timeout >> request.coverage >>
      request.bins;
  return verb == "run" && !in.fail();
}

struct Child {
  Request request;
  Clock::time_point start;
};

}  // namespace

int serve_fixture(const std::string& fifo, const std::string& fixture, uint64_t seed, const std::string& group_log) {
  Clock::time_point server_start = Clock::now();
  const TestInfo* maker = nullptr;
  for (const TestInfo& info : test_registry())
    if (info.fixture == fixture && !maker) maker = &info;
  if (!maker) {
    printf("FAIL no test starts from fixture %s\n", fixture.c_str());
    return 2;
  }

  // Read and write, so that the FIFO never reads as closed between two writers
  int fd = open(fifo.c_str(), O_RDWR | O_CLOEXEC);
  if (fd < 0) {
    printf("FAIL cannot open %s\n", fifo.c_str());
    return 2;
  }

  // Build
  Tb tb(seed, fixture);
  std::shared_ptr<void> object;
  std::string build_error;
  try {
    tb.reset();
    tb.wait_running();
    object = maker->make(tb);
  } catch (const Failure& failure) {
    build_error = failure.what();
  } catch (const std::exception& e) {
    build_error = strf("cycle %llu: exception: %s", (unsigned long long)tb.cycle(), e.what());
  }
  uint64_t built_cycle = tb.cycle();
  if (build_error.empty())
    printf("BUILT %s seed=%llu cycles=%llu checks=%llu\n", fixture.c_str(), (unsigned long long)seed,
           (unsigned long long)built_cycle, (unsigned long long)tb.checks());
  else
    printf("FAIL fixture %s seed=%llu: %s\n", fixture.c_str(), (unsigned long long)seed, build_error.c_str());
  fflush(stdout);
  fflush(stderr);
  std::string build_log = read_text(group_log);

  rusage usage{};
  getrusage(RUSAGE_SELF, &usage);
  double wall = std::chrono::duration<double>(Clock::now() - server_start).count();
  write_file(fifo + ".time", strf("%.3f %.3f %.3f\n", wall, seconds(usage.ru_utime), seconds(usage.ru_stime)));
  write_file(fifo + ".ready", "");

  // Requests, one line each
  std::map<pid_t, Child> children;
  std::string pending;
  bool quitting = false;
  while (!quitting || !children.empty()) {
    // Finished tests: their time and exit code, the code last because run_tests.sh waits on it
    int status = 0;
    pid_t pid;
    while ((pid = wait4(-1, &status, quitting ? 0 : WNOHANG, &usage)) > 0) {
      auto found = children.find(pid);
      if (found == children.end()) continue;
      const Request& done = found->second.request;
      double run_wall = std::chrono::duration<double>(Clock::now() - found->second.start).count();
      int code = 1;
      if (WIFEXITED(status))
        code = WEXITSTATUS(status);
      else if (WIFSIGNALED(status))
        code = WTERMSIG(status) == SIGALRM ? 124 : 128 + WTERMSIG(status);
      write_file(done.time, strf("%.3f %.3f %.3f\n", run_wall, seconds(usage.ru_utime), seconds(usage.ru_stime)));
      write_file(done.rc, strf("%d\n", code));
      children.erase(found);
      if (quitting && children.empty()) break;
    }
    if (quitting) continue;

    pollfd waiting{fd, POLLIN, 0};
    if (poll(&waiting, 1, 200) <= 0) continue;
    char buffer[4096];
    ssize_t count = read(fd, buffer, sizeof buffer);
    if (count <= 0) continue;
    pending.append(buffer, size_t(count));

    size_t end;
    while ((end = pending.find('\n')) != std::string::npos) {
      std::string line = pending.substr(0, end);
      pending.erase(0, end + 1);
      if (line == "quit") {
        quitting = true;
        break;
      }
      Request request;
      if (!parse(line, request)) {
        fprintf(stderr, "fixture server: bad request '%s'\n", line.c_str());
        continue;
      }
      const TestInfo* info = nullptr;
      for (const TestInfo& test : test_registry())
        if (test.name == request.name) info = &test;

      // A failed build or a test of another fixture fails without a fork
      std::string refusal;
      if (!build_error.empty())
        refusal = "shared build of " + fixture + " failed: " + build_error;
      else if (!info || info->fixture != fixture)
        refusal = "test does not start from fixture " + fixture;
      if (!refusal.empty()) {
        write_file(request.log, build_log + strf("FAIL %s seed=%llu: %s\n", request.name.c_str(),
                                                 (unsigned long long)seed, refusal.c_str()));
        write_file(request.time, "0 0 0\n");
        write_file(request.rc, "1\n");
        continue;
      }

      fflush(stdout);
      fflush(stderr);
      Clock::time_point start = Clock::now();
      pid_t server = getpid();
      pid_t child = fork();
      if (child < 0) {
        write_file(request.log, build_log + strf("FAIL %s seed=%llu: fork failed\n", request.name.c_str(),
                                                 (unsigned long long)seed));
        write_file(request.time, "0 0 0\n");
        write_file(request.rc, "1\n");
        continue;
      }
      if (child > 0) {
        children[child] = {request, start};
        continue;
      }

      // The forked test: its own log, which starts with the build's lines, and its own limit.
      // It ends with the server, so that a stopped run leaves no test behind.
      prctl(PR_SET_PDEATHSIG, SIGKILL);
      if (getppid() != server) _exit(1);
      close(fd);
      int log = open(request.log.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
      if (log < 0) _exit(2);
      dup2(log, 1);
      dup2(log, 2);
      close(log);
      fputs(build_log.c_str(), stdout);
      tb.set_test_name(request.name);
      tb.note("starts from fixture %s, built once for the tests of seed %llu by cycle %llu", fixture.c_str(),
              (unsigned long long)seed, (unsigned long long)built_cycle);
      if (request.coverage != "-") tb.set_coverage_file(request.coverage);
      if (request.bins != "-") set_functional_coverage_file(request.bins);
      alarm(request.timeout);
      int code = run_test(tb, request.name, seed, [&] { info->body(tb, object.get()); });

      // The copy must not run the destructors, because Verilator's context would wait for the
      // threads of its pool, which exist only in the server
      tb.top().final();
      fflush(stdout);
      fflush(stderr);
      _exit(code);
    }
  }
  close(fd);
  return 0;
}

}  // namespace sme_tb
