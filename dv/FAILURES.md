# Failing tests

Each test that fails on the current design is described here as a short case (stimulus, expected outcome, observed outcome) and listed with a one-line reason in `dv/tests/known_failures.txt`. Run one with `DV_FILTER='^NAME$' ./dv/run_tests.sh`; its log is in the build folder.

No test in `dv/tests/testlist` fails at present. The tests of `dv/tests/testlist_sys` below fail on the current design.

## `resp_order`: read hits behind a miss take 20 cycles

- Stimulus: four slices, 24 lines warmed into the cache, memory latency 250 to 350 cycles. On one port, a read miss on one ID, then eight single-line read hits on other IDs, 12 cycles apart, nothing else running. Repeated on every port, also with writes (a partial write miss, then partial write hits).
- Expected: every hit's first R beat at most 16 cycles after its AR is accepted (the hit-latency target), the miss's own ID kept in order behind it.
- Observed: with a miss outstanding on another ID, every read hit takes exactly 20 cycles from AR accepted to its first R beat, on every port. Without one (`perf_hit_latency`), the same hit takes 15 cycles. Order and data are right, and write hits get their B 11 to 12 cycles after their last W beat.

## `stash_classify`: a window change is not seen by the next write

- Stimulus: one, two or four slices. Each radio's window is disabled, given a new base, and enabled again (`STASHr_CFG` with EN) with new buffer size, header length, buffer count and partition. In the cycle after the enabling APB write completes, a hinted write arrives on that radio's port to a payload line of the new window, which lies outside the old one. Seeds 1 and 2 fail on the first step of the third configuration (a partial and a full-line payload write on port 3).
- Expected: the write is payload. It goes to DRAM, allocates nothing and counts nothing.
- Observed: the write is treated as ordinary. The line is allocated in AWUSER's partition (`CNT_OCCUPANCYp` and `CNT_MISSESp` one higher). With eight idle cycles between the configuration and the first access, both seeds pass, so the new window takes effect a few cycles after the APB write completes. Note that the specification states when a mask, policy or retention change takes effect (for accesses after the register write completes), but says nothing of a window change. Either the design applies the new window from the access after the write, or the specification gives the window's delay, and the test then waits it out.

## `ecc_data`: a clean line with an uncorrectable word stays valid

- Stimulus: four slices. `ERR_INJ` armed for a double-bit error (bits 131 and 168, word 2 of the low half) in the slice of a fresh line, then a read miss of that line, whose install takes the injection. A full-line read hit of the line, then a second one.
- Expected: the first hit returns SLVERR on beat 1 only, the error is logged, and the clean line is invalidated. The second read misses, fetches the line once from memory and returns OKAY with DRAM's data.
- Observed: the first hit and the log are right, but the second read hits the same line again (no memory read) and gets SLVERR on beat 1 again.

Cases found earlier and fixed in the design, kept in the list as regressions:

- `maint_directed` seeds 3, 18 and 21: with four slices, set/way commands on slices 1 to 3 raised `MAINT_DONE` but changed nothing, because `MAINT_SEL.SLICE` did not reach the walk.

- `mem_ready_pending`: the manager port dropped ARVALID, AWVALID and WVALID of transfers it had offered when memory-ready fell. The specification now follows AXI4: an offered transfer stays offered and a started W burst completes, and nothing new is offered while memory-ready is low.
- `conflict_stress`, `conflict_stress_s1`: one slice stopped after exactly 32 misses, with its replay queue full and its MSHRs waiting for select passes that the arbiter never granted. The arbiter now lets MSHR passes through.
