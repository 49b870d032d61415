# Failing tests

Each test that fails on the current design is described here as a short case (stimulus, expected outcome, observed outcome) and listed with a one-line reason in `dv/tests/known_failures.txt`. Run one with `DV_FILTER='^NAME$' ./dv/run_tests.sh`; its log is in the build folder.

No test in `dv/tests/testlist` fails at present. The tests of `dv/tests/testlist_sys` below fail on the current design.

## `resp_order`: read hits behind a miss take 20 cycles

- Stimulus: four slices, 24 lines warmed into the cache, memory latency 250 to 350 cycles. On one port, a read miss on one ID, then eight single-line read hits on other IDs, 12 cycles apart, nothing else running. Repeated on every port, also with writes (a partial write miss, then partial write hits).
- Expected: every hit's first R beat at most 16 cycles after its AR is accepted (the hit-latency target), the miss's own ID kept in order behind it.
- Observed: every read hit takes exactly 20 cycles from AR accepted to its first R beat, on every port, also the first hit after an idle period. Order and data are right, and write hits get their B 11 to 12 cycles after their last W beat.

## `maint_directed` seeds 3, 18 and 21: set/way commands on slices 1 to 3 do nothing

- Stimulus: four slices, one set of slice 3 (seed 3), 1 (seed 18) or 2 (seed 21) filled serially so that line i sits in way i, odd ways dirty. Then `MAINT_CMD` with SCOPE 2 and `MAINT_SEL` naming that slice, set and way: clean of way 3, invalidate of way 5, clean-and-invalidate of way 7, each waited for with `MAINT_DONE`.
- Expected: after the clean, way 3's data is in DRAM and the line still hits. After the invalidate, a read of way 5's line misses and returns DRAM's older data. After the clean-and-invalidate, way 7's data is in DRAM and a read misses.
- Observed: `MAINT_DONE` is raised each time, but nothing happens: DRAM is not written, and both lines still hit with the newer data. The same sequence on slice 0 (seeds 1, 2, 6, 12, 15, with one, two and four slices) passes.

## `ecc_data`: a clean line with an uncorrectable word stays valid

- Stimulus: four slices. `ERR_INJ` armed for a double-bit error (bits 131 and 168, word 2 of the low half) in the slice of a fresh line, then a read miss of that line, whose install takes the injection. A full-line read hit of the line, then a second one.
- Expected: the first hit returns SLVERR on beat 1 only, the error is logged, and the clean line is invalidated. The second read misses, fetches the line once from memory and returns OKAY with DRAM's data.
- Observed: the first hit and the log are right, but the second read hits the same line again (no memory read) and gets SLVERR on beat 1 again.

Cases found earlier and fixed in the design, kept in the list as regressions:

- `mem_ready_pending`: the manager port dropped ARVALID, AWVALID and WVALID of transfers it had offered when memory-ready fell. The specification now follows AXI4: an offered transfer stays offered and a started W burst completes, and nothing new is offered while memory-ready is low.
- `conflict_stress`, `conflict_stress_s1`: one slice stopped after exactly 32 misses, with its replay queue full and its MSHRs waiting for select passes that the arbiter never granted. The arbiter now lets MSHR passes through.
