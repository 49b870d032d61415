# Failing tests

Each test that fails on the current design is described here as a short case (stimulus, expected outcome, observed outcome) and listed with a one-line reason in `dv/tests/known_failures.txt`. Run one with `DV_FILTER='^NAME$' ./dv/run_tests.sh`; its log is in the build folder.

No test in `dv/tests/testlist` fails at present. These tests of set cooperation fail:

- `sc_perf_probe`: four slices, serial probes, retention on, memory latency fixed at 200 cycles. A home set of slice 0 is given 0 to 4 pointers, and a read of a fresh line of the set is timed from AR accepted to the first R beat. Expected: each serial probe adds at most 3 cycles, so a miss through k probes takes at most 3k cycles more than a miss with none. Observed: 221 cycles with no probe and 225, 226, 227 and 228 cycles through 1 to 4 probes, so the first probe adds 4 cycles. Secondary hits through 1 to 4 probes take 18 to 21 cycles.

Cases found earlier and fixed in the design, kept in the list as regressions:

- `mem_ready_pending`: the manager port dropped ARVALID, AWVALID and WVALID of transfers it had offered when memory-ready fell. The specification now follows AXI4: an offered transfer stays offered and a started W burst completes, and nothing new is offered while memory-ready is low.
- `conflict_stress`, `conflict_stress_s1`: one slice stopped after exactly 32 misses, with its replay queue full and its MSHRs waiting for select passes that the arbiter never granted. The arbiter now lets MSHR passes through.
