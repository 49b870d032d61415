# Failing tests

Each test that fails on the current design is described here as a short case (stimulus, expected outcome, observed outcome) and listed with a one-line reason in `dv/tests/known_failures.txt`. Run one with `DV_FILTER='^NAME$' ./dv/run_tests.sh`; its log is in the build folder.

- `wr4_retained_tag_error` seeds 1 to 8: a retained line L (home set 60, destination set 0, way 0, masks of one way) gets a tag parity error or a meta double error, and a lookup finds it. The pointer of set 60 must be counted down and later home misses of set 60 must read memory. The design counts the pointer down in every seed (every audit of the test finds the counts exact), but the test itself fails. The line it reads as L's flipped tag (0x3023C) is the pusher B, which is legitimately cached in set 60. With a probe of L (seeds 1, 2, 5, 6), L's refetch displaces B, and B is retained into set 0 way 0, so the entry, the pointer count of 1 and the retention hit that the test reports belong to B.

Cases found earlier and fixed in the design, kept in the list as regressions:

- `stress_maint_mix` seeds 1 to 3: during a range clean-and-invalidate under five-port traffic, a read of a dirty line missed between the walker's invalidation of the way and the line's entry into the write-back buffer, so its memory read overtook the write-back and installed DRAM's stale data, which a later clean wrote over the good copy. The walker now holds the line in the hazard compare until its write-back is in the buffer.
- `stress_retention_churn` seed 3: during a whole-cache clean-and-invalidate with retention on, the decision stage gave a decremented SCT row as write data for the invalidation of a line that was not retained, without writing it, and the SCT forwarding by set could pass that row to a younger pass (assertion `a_sct_unwritten`). The write data now changes only with the write.
- `err_clean_reread`, `err_burst_counts`, `err_dirty_keep`, `err_retained`, `err_race`: a clean line with an uncorrectable word stayed valid (see `ecc_data`). With the first fix, reads replaying on the held line kept the invalidation busy without end; guard inspections now come right before it.
- `ecc_data`: a clean line in which a read found an uncorrectable word stayed valid, so the second read of the line hit it again and got SLVERR on beat 1 instead of fetching the line from DRAM. The set walker now invalidates such a line.
- `resp_order`: with a miss outstanding on another ID of the same port, every read hit took 20 cycles from AR accepted to its first R beat, above the 16-cycle target (15 cycles without the miss). Hits now take at most 16 cycles.
- `stash_classify` seeds 1 and 2: a hinted payload write accepted in the cycles right after `STASHr_CFG` enabled a new window was classified with the old window and allocated. The window checks now hold accesses until a changed window applies.
- `maint_directed` seeds 3, 18 and 21: with four slices, set/way commands on slices 1 to 3 raised `MAINT_DONE` but changed nothing.
- `mem_ready_pending`: the manager port dropped ARVALID, AWVALID and WVALID of transfers it had offered when memory-ready fell. The specification now follows AXI4: an offered transfer stays offered and a started W burst completes, and nothing new is offered while memory-ready is low.
- `conflict_stress`, `conflict_stress_s1`: one slice stopped after exactly 32 misses, with its replay queue full and its MSHRs waiting for select passes that the arbiter never granted. The arbiter now lets MSHR passes through.
- `sc_perf_probe`: with four slices, serial probes and retention on, a read of a fresh line of a set with one pointer took 4 cycles longer than a miss with none (221 and 225 cycles at 200 cycles of memory latency), above the 3 cycles a serial probe may add. The first probe now adds 3 cycles and each further probe 1.
