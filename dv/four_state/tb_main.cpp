// Top-level test entry under the SystemVerilog testbench

#include <cstdio>

#include "dpi_dut.h"
#include "env.h"
#include "svdpi.h"
#include "tests.h"

extern "C" int tb_run(const char* test, long long seed, int in_width, int out_width,
                      int expect_fail, int* passed) {
  *passed = 0;
  const auto found = test_registry().find(test ? test : "");
  if (found == test_registry().end()) {
    printf("unknown test '%s'\n", test ? test : "");
    return 0;
  }

  // Check the pin image against the testbench's
  DpiDut dut;
  if (!dut.layout_matches(in_width, out_width)) {
    printf("pin image of %d inputs and %d outputs does not match the testbench\n", in_width,
           out_width);
    return 0;
  }

  const uint64_t run_seed = static_cast<uint64_t>(seed);
  Env env(&dut, run_seed);
  printf("test %s seed %llu\n", test, static_cast<unsigned long long>(run_seed));
  fflush(stdout);
  found->second(env);
  end_of_test_checks(env);
  env.collect_faults();
  dut.finish();

  // A planted fault must be found
  const bool ok = env.faults.empty() != (expect_fail != 0);
  printf("%s %s seed %llu: %llu bytes checked, %zu faults in %llu cycles%s\n",
         ok ? "PASS" : "FAIL", test, static_cast<unsigned long long>(run_seed),
         static_cast<unsigned long long>(env.model.bytes_checked), env.faults.size(),
         static_cast<unsigned long long>(env.cycle), expect_fail ? " (faults expected)" : "");
  fflush(stdout);
  *passed = ok ? 1 : 0;
  return 0;
}
