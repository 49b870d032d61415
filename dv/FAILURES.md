# Failing tests

Each test that fails on the current design is described here as a short case (stimulus, expected outcome, observed outcome) and listed with a one-line reason in `dv/tests/known_failures.txt`. Run one with `DV_FILTER='^NAME$' ./dv/run_tests.sh`; its log is in the build folder.

No test in `dv/tests/testlist` fails at present.

Cases found earlier and fixed in the design, kept in the list as regressions:

- `mem_ready_pending`: the manager port dropped ARVALID, AWVALID and WVALID of transfers it had offered when memory-ready fell. The specification now follows AXI4: an offered transfer stays offered and a started W burst completes, and nothing new is offered while memory-ready is low.
- `conflict_stress`, `conflict_stress_s1`: one slice stopped after exactly 32 misses, with its replay queue full and its MSHRs waiting for select passes that the arbiter never granted. The arbiter now lets MSHR passes through.
- `sc_perf_probe`: with four slices, serial probes and retention on, a read of a fresh line of a set with one pointer took 4 cycles longer than a miss with none (221 and 225 cycles at 200 cycles of memory latency), above the 3 cycles a serial probe may add. The first probe now adds 3 cycles and each further probe 1.
