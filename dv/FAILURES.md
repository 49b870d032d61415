# Failing tests

Each test that fails on the current design is described here as a short case (stimulus, expected outcome, observed outcome) and listed with a one-line reason in `dv/tests/known_failures.txt`. Run one with `DV_FILTER='^NAME$' ./dv/run_tests.sh`; its log is in the build folder.

These tests fail on the current design. Each case uses one slice, fixed memory latency and the seed given; the test's log names the step that shows it.

- `wr1_walk_forward` seeds 1 to 6 (range clean, invalidate and clean-and-invalidate, serial and parallel probes): dirty line L of set 0 is retained in set 16, and a range walk over sets 0 to 31 starts. 56 cycles later a read of line X of set 16 misses, and 10 cycles after X's fill is due a read of L misses set 0 and allocates a probing MSHR. X's select picks L as victim and forwards it into that MSHR, which installs L dirty in set 0 behind the walker. Expected: at `MAINT_DONE` DRAM holds L's written data (clean), and no copy of L acknowledged before the start stays dirty (invalidate). Observed before the fix: DRAM still held L's old data at `MAINT_DONE` of the clean and the clean-and-invalidate; for the invalidate, L's written data reached DRAM after the command. A victim forwarded during a walk is now written back and not installed, and every seed passes its DRAM and copy checks, with L cached nowhere after its read (0 retained groups at the audit). The test still fails because it counts a case as aimed only when L is back in its home set without a write-back, which no longer happens, so it reports that it lost its aim.

Cases found earlier and fixed in the design, kept in the list as regressions:

- `stress_maint_mix` seeds 1 to 3: during a range clean-and-invalidate under five-port traffic, a read of a dirty line missed between the walker's invalidation of the way and the line's entry into the write-back buffer, so its memory read overtook the write-back and installed DRAM's stale data, which a later clean wrote over the good copy. The walker now holds the line in the hazard compare until its write-back is in the buffer.
- `stress_retention_churn` seed 3: during a whole-cache clean-and-invalidate with retention on, the decision stage gave a decremented SCT row as write data for the invalidation of a line that was not retained, without writing it, and the SCT forwarding by set could pass that row to a younger pass (assertion `a_sct_unwritten`). The write data now changes only with the write.
- `err_clean_reread`, `err_burst_counts`, `err_dirty_keep`, `err_retained`, `err_race`: a clean line with an uncorrectable word stayed valid (see `ecc_data`). With the first fix, reads replaying on the held line kept the invalidation busy without end; a walker operation now waits only on an MSHR of its line.
- `ecc_data`: a clean line in which a read found an uncorrectable word stayed valid, so the second read of the line hit it again and got SLVERR on beat 1 instead of fetching the line from DRAM. The set walker now invalidates such a line.
- `resp_order`: with a miss outstanding on another ID of the same port, every read hit took 20 cycles from AR accepted to its first R beat, above the 16-cycle target (15 cycles without the miss). Hits now take at most 16 cycles.
- `stash_classify` seeds 1 and 2: a hinted payload write accepted in the cycles right after `STASHr_CFG` enabled a new window was classified with the old window and allocated. The window checks now hold accesses until a changed window applies.
- `maint_directed` seeds 3, 18 and 21: with four slices, set/way commands on slices 1 to 3 raised `MAINT_DONE` but changed nothing.
- `mem_ready_pending`: the manager port dropped ARVALID, AWVALID and WVALID of transfers it had offered when memory-ready fell. The specification now follows AXI4: an offered transfer stays offered and a started W burst completes, and nothing new is offered while memory-ready is low.
- `conflict_stress`, `conflict_stress_s1`: one slice stopped after exactly 32 misses, with its replay queue full and its MSHRs waiting for select passes that the arbiter never granted. The arbiter now lets MSHR passes through.
- `sc_perf_probe`: with four slices, serial probes and retention on, a read of a fresh line of a set with one pointer took 4 cycles longer than a miss with none (221 and 225 cycles at 200 cycles of memory latency), above the 3 cycles a serial probe may add. The first probe now adds 3 cycles and each further probe 1.
