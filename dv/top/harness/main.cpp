#include <cstdio>
#include <cstdlib>
#include <memory>
#include <sstream>

#include "Vmft_top.h"
#include "tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

static std::string plusarg(VerilatedContext* context, const char* name, const char* fallback) {
  std::string match = std::string(name) + "=";
  const char* value = context->commandArgsPlusMatch(match.c_str());
  if (!value || !*value) return fallback;
  return std::string(value).substr(match.size() + 1);
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto top = std::make_unique<Vmft_top>(context.get(), "top");

  std::string tests = plusarg(context.get(), "test", "basic");
  uint64_t seed = std::strtoull(plusarg(context.get(), "seed", "1").c_str(), nullptr, 0);
  Config config;
  config.map_cache = plusarg(context.get(), "map_cache", "1") != "0";
  config.hot_cold = plusarg(context.get(), "hot_cold", "1") != "0";
  config.read_disturb = plusarg(context.get(), "read_disturb", "1") != "0";
  config.compare_log = plusarg(context.get(), "compare", "");
  config.cuts = unsigned(std::strtoul(plusarg(context.get(), "cuts", "0").c_str(), nullptr, 0));
  bool verbose = plusarg(context.get(), "verbose", "0") != "0";
  unsigned scale = unsigned(std::strtoul(plusarg(context.get(), "scale", "1").c_str(), nullptr, 0));

  std::vector<std::string> names;
  std::stringstream list(tests);
  for (std::string name; std::getline(list, name, ',');)
    if (!name.empty()) names.push_back(name);

  unsigned passed = 0, failed = 0;
  for (const std::string& name : names) {
    auto it = test_table().find(name);
    if (it == test_table().end()) {
      printf("FAIL %s: no such test\n", name.c_str());
      ++failed;
      continue;
    }
    uint64_t test_seed = seed;
    for (char ch : name) test_seed = test_seed * 131 + uint8_t(ch);
    Bench bench(context.get(), top.get(), test_seed, config);
    bench.test_name = name;
    bench.verbose = verbose;
    bench.scale = scale ? scale : 1;
    std::string aborted;
    try {
      it->second(bench);
    } catch (const TestAbort& abort) {
      aborted = abort.why;
    }
    if (bench.errors == 0 && aborted.empty()) {
      printf("PASS %s (%llu cycles)\n", name.c_str(), (unsigned long long)bench.cycle);
      ++passed;
    } else {
      printf("FAIL %s (%u errors%s%s, %llu cycles)\n", name.c_str(), bench.errors, aborted.empty() ? "" : ", stopped: ",
             aborted.c_str(), (unsigned long long)bench.cycle);
      ++failed;
    }
    fflush(stdout);
  }
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
