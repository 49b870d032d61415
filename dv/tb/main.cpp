// Top-level testbench entry

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "env.h"
#include "loopback_dut.h"
#include "tests.h"
#include "verilated.h"
#include "verilated_dut.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

std::string plusarg(int argc, char** argv, const char* name) {
  const size_t length = strlen(name);
  for (int i = 1; i < argc; i++) {
    if (strncmp(argv[i], name, length) == 0) return argv[i] + length;
  }
  return "";
}

bool has_flag(int argc, char** argv, const char* name) {
  for (int i = 1; i < argc; i++) {
    if (strcmp(argv[i], name) == 0) return true;
  }
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  if (has_flag(argc, argv, "+list")) {
    for (const auto& [name, fn] : test_registry()) printf("%s\n", name.c_str());
    return 0;
  }
  const std::string name = plusarg(argc, argv, "+test=");
  const std::string seed_text = plusarg(argc, argv, "+seed=");
  const uint64_t seed = seed_text.empty() ? 1 : strtoull(seed_text.c_str(), nullptr, 0);
  auto found = test_registry().find(name);
  if (found == test_registry().end()) {
    fprintf(stderr, "unknown test '%s' (+list shows them)\n", name.c_str());
    return 2;
  }

  // Random initial state of every register and memory, from the seed
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(static_cast<int>(seed & 0x7FFFFFFF) + 1);
  context->fatalOnError(false);
  context->commandArgs(argc, argv);

  std::unique_ptr<Dut> dut;
  std::unique_ptr<Env> env;
  if (has_flag(argc, argv, "+loopback")) {
    // The behavioural memory shares the environment's DRAM image
    env = std::make_unique<Env>(nullptr, seed);
    const std::string kind = plusarg(argc, argv, "+plant=");
    dut = std::make_unique<LoopbackDut>(&env->ddr, seed, kind.empty() ? 0 : atoi(kind.c_str()));
    env->attach(dut.get());
  } else {
    dut = std::make_unique<VerilatedDut>(context.get());
    env = std::make_unique<Env>(dut.get(), seed);
  }

  printf("test %s seed %llu\n", name.c_str(), static_cast<unsigned long long>(seed));
  fflush(stdout);
  found->second(*env);
  if (!has_flag(argc, argv, "+loopback")) end_of_test_checks(*env);
  env->collect_faults();
  dut->finish();
#if VM_COVERAGE
  // Write the coverage counts to the file named by +verilator+coverage+file+
  context->coveragep()->write();
#endif
  // A planted fault must be found
  const bool expect_fail = has_flag(argc, argv, "+expect_fail");
  const bool passed = env->faults.empty() != expect_fail;
  printf("%s %s seed %llu: %llu bytes checked, %zu faults in %llu cycles%s\n",
         passed ? "PASS" : "FAIL", name.c_str(), static_cast<unsigned long long>(seed),
         static_cast<unsigned long long>(env->model.bytes_checked), env->faults.size(),
         static_cast<unsigned long long>(env->cycle), expect_fail ? " (faults expected)" : "");
  return passed ? 0 : 1;
}
