# Failing tests

Each test that fails on the current design is described here as a short case (stimulus, expected outcome, observed outcome) and listed with a one-line reason in `dv/tests/known_failures.txt`. Run one with `DV_FILTER='^NAME$' ./dv/run_tests.sh`; its log is in the build folder.

No test run of the review, release, boundary, err, sys, stress, cover and sc lists is known to fail on the current design (the registered slice boundary). In the last run of every seed of those lists, 140 of the 256 runs were made and 116 were not (the test plan lists them by list). The runs that failed in it are described below, with their causes in the testbench, and each passes on the fixed testbench.

Cases that fail on the current design, listed in `dv/tests/known_failures.txt` (the design is not changed for them yet):

- `win_car_exit` seeds 2, 4 and 6: a flush exit before memory-ready holds bursts until memory-ready.
  - Stimulus: memory not ready, CAR live with one way (1, 2 or 4 slices), a flush `CAR_CMD.EXIT` written in cycle 0, and 26 reads and writes accepted in cycles -4 to +2, some queued behind a 64-line read or a write whose W beats are held for 3,000 cycles.
  - Expected by the test: every burst completes within 2,000 cycles while memory stays not ready, those of lines still cached served, those of removed lines SLVERR, those accepted in cycle 1 or later SLVERR at once.
  - Observed: `FAULT 12 of 26 bursts did not complete within 2000 cycles with memory not ready` (16 and 13 in seeds 4 and 6). The waiting bursts are of lines the flush walk has already read out into the write-back buffer, which cannot drain before memory-ready, so they replay against the write-backs, and the bursts behind them on their ports wait too. Once memory-ready rises every burst completes with an allowed answer and DRAM is right. The specification does not say whether this wait is allowed.

Cases found on the registered boundary and fixed in the testbench:

- Seed 7 of every test that reads a slice through the backdoor (`wr1_walk_forward`, `wr9_parked_read`, `wr10_walk_meets_lookup`, `wr8_victim_tag_error`, `wr7_poison_hold_walk`), and `release_reset_registers` seed 2: the backdoor read another slice than the one asked for.
  - Stimulus: in `wr9_parked_read` seed 7, one slice with retention on and a one-way mask for partition 1. Sets 1 to 15 are raised to pressure 1, line L of set 0 is written and line B of set 0 is read, which evicts L into a destination set.
  - Expected: L retained in set 16, seen through the backdoor, as `CNT_RET_INSERTS` (1) shows.
  - Observed: `FAULT setup: line L was not retained` at cycle 1485. The backdoor found no valid line, pressure 0 in every set and an empty SCT in slice 0, though the counter had counted the insert. `wr1_walk_forward` seed 7 stopped at the same cycle, `wr10_walk_meets_lookup` seed 7 with `the flip did not land on A's tag in way 1` at cycle 727, `wr8_victim_tag_error` seed 7 with `no arming delay flipped L's retained entry: the test lost its aim` at cycle 78060, and `wr7_poison_hold_walk` seed 7 with `setup: set 20 has fewer than two live pointers` at cycle 2370. `release_reset_registers` seed 2, which resets the block under traffic, ended with 36 audit faults such as `slice 1 set 0 way 0 holds line 001002a00, which hashes to slice 3`.
  - Cause: each slice's bound backdoor registered its scope under the slice number that the slice captures from its pins. That register starts from a random value, so in the first cycles two instances could give the same number, and the later one replaced the earlier for good. The slice whose number was taken never registered again, because its own number never changed.
  - Fixed: the testbench keeps each instance's latest number and looks a slice up by it, and a number that two instances give finds no slice. Every run listed above passes on the fix (`wr1_walk_forward` seed 7 only after the re-aim below, because with the backdoor mended it lost its aim like seed 8), and `wr9_parked_read` seed 7 parks L's read behind the walk's write-back in 3 of 3 cases with L written back again and no ordering fault.
- `wr9_parked_read` seed 7 (the test of mutant M60) failed in CI on the registered boundary for the reason above, not because it lost its aim. With the fix, `dv/mutants/run.sh M60` (`MUTANT_JOBS=1`) ran the unmodified copy to a pass (376 s at `-O0`) and the mutated copy to a failure at cycle 2411, where `a_issue_holds_write` of the memory read path fired in the first case. The runner still printed the row as `invalid`, because it counts a test as failing unmodified when `baseline/late.log` is absent, which is so whenever no row names a test of the CI tier.
- `wr1_walk_forward` seeds 7 and 8: the whole-cache walk lost its aim.
  - Stimulus: dirty line L of set 0 retained in set 16, a clean-and-invalidate of the whole cache, a miss X of set 16 56 cycles after the start, and a read of L 9 to 12 cycles after X's fill is due, serial probes (seed 7) or parallel probes (seed 8).
  - Expected: at least one read is accepted while L's retained copy is still in set 16 and forwarded into its probing MSHR by X's select.
  - Observed: `FAULT no case forwarded L during the walk: the test lost its aim`. With serial probes, reads at offsets 9 and 10 were served from the retained copy and reads at 11 and 12 missed it and read DRAM. With parallel probes, reads at offsets 3 to 8 were served from the retained copy and reads at 9 to 12 installed L again in its home set. No offset fell between. No design check failed.
  - Fixed: the whole-cache walk now runs X 40 cycles after the start and reads L 10 to 13 cycles after X's fill. At 40 cycles every read from 9 to 14 cycles after the fill was forwarded, with both probe modes, and seeds 7 and 8 now forward L in 4 of 4 cases.
- `br2_reset_traffic` seed 1: the test did not reach the moment it aims its reset at.
  - Stimulus: five ports busy with retention on and a high memory latency, waiting up to 30,000 cycles for a cycle in which a fill half, an open write, an R beat and a B response are all in flight, to reset the block in it.
  - Expected: such a cycle within the wait, as seeds 2 to 4 find.
  - Observed: `FAULT round 0: no cycle with every channel busy` (cycles with a fill half 544, a write open 611, R 850, B 297, none of them together). The same seed passed on the design before the slice boundary was registered, whose latencies differ. No design check failed.
  - Fixed: a port that goes idle during the wait gets 20 more random requests, at most 50 times a round. Seed 1 reaches the cycle in round 0 at cycle 2036 after one top-up and passes. Seeds 2 to 4 never top up, so their stimulus is unchanged, and they pass.

Cases found earlier and fixed in the design, kept in the list as regressions:

- `mix_rand` seeds 9 (`+first_reset=1`) and 13 (`+mid_reset=1`): after a reset of one cycle, at power-up or in mid-traffic, assertions of the memory read path (`a_one_table_match`) and of the error log fired in the first cycle out of reset, on the design before the slice boundary was registered. Both passed on the design whose reset reaches every unit through two register stages until the random test's tight phase was added. With it, seed 13 stopped at cycle 64,837 on three error-log assertions (`a_ue_count_grows`, `a_ue_count_exact`, `a_valid_cleared_only_by_write`) that compare a count or flag with its value in the cycle before, which was in reset: the log was right and the checks were not. The checks now start after a cycle out of reset, and seed 13 passes.
- `release_hit_latency_kinds` seed 1: an unloaded read hit of two lines whose first beat lies in the upper 32 bytes of its first line takes 17 cycles.
  - Stimulus: four slices, 240 lines warmed by reads, then one read hit at a time with 40 idle cycles between, each kind on each of the five ports (ARID = port + 1). The failing kinds are INCR 2 x 16 bytes from offset 48 (0x24008f0 on port 0), INCR 4 x 16 bytes from offset 32 (0x2400b60) and INCR 2 x 8 bytes from offset 56 (0x2400df8), each touching two cached lines.
  - Expected: at most 16 cycles from AR accepted to the first R beat (the customer's requirements, Targets), with no memory read.
  - Observed: 17 cycles on every port, for example AR accepted at cycle 1614 and the first R beat at cycle 1631 on port 0. No memory read is made and the data is right. Single-line hits take 15 cycles when the first beat lies in the low 32 bytes of the line and 16 when it lies in the high 32 bytes, and two-line bursts from offset 0 or 16 take 15.
  - Fixed: the cause was the response crossbar, whose round robin let the next line's first half in between the two halves of the first line. After a line's first half the crossbar now takes no other slice's half for that port in the next cycle. Every kind takes at most 16 cycles.
- Slice testbench seeds 1711 and 1719 (`+requests=20000 +retention=2 +sets=2 +tags=30 +narrow=0`) and seed 1908 (`+requests=20000 +retention=2 +sets=3 +tags=30 +narrow=2 +mask_change_pct=50 +full_pct=60`): a read misses a line whose dirty retained copy is being evicted, and its memory read overtakes the write-back.
  - Stimulus: one slice, retention on with parallel probes. In seed 1711, line 0x08a344b2b (home set 0x12b) is written in part at cycle 2076 and then held as a dirty retained copy, which serves a read at 2432 through a probe. A retention-queue entry is busy from 2669. A read of the line is accepted at 2682. The retention queue empties at 2683 and the line's write-back enters the write-back buffer at 2684 and is offered from 2685. In seed 1908 the same order is seen for line 0x25ec90212 (home set 0x012): retention queue busy from 70057, read accepted at 70071, queue empty at 70072, write-back in the buffer at 70073. In seed 1719 it is line 0x3942c6c4f: queue busy from 61510, read accepted at 61522, queue empty at 61523, write-back in the buffer at 61524.
  - Expected: the read returns the data of the last write of the line (byte 3 0x1d and byte 32 0xc3 in seed 1711, byte 0 0x87 and byte 32 0xdd in seed 1908, byte 0 0x33 and byte 32 0x91 in seed 1719). Retention never changes the data an access returns, and the slice issues no memory read of a line whose write-back has not left its write-back buffer.
  - Observed: the slice offers the memory read of the line while the write-back is still in the buffer. In seed 1711 the read is taken at cycle 2687 and the write-back at 2688; in seeds 1908 and 1719 both are taken in one cycle, at 70076 and 61527. The fill brings DRAM's old line, which is returned to the read (byte 3 0x74 and byte 32 0x5b at 2721 in seed 1711, byte 0 0xcc and byte 32 0x20 at 70135 in seed 1908, byte 0 0xdd and byte 32 0xf5 at 61582 in seed 1719) and installed, so later reads hit the stale line (four more in seed 1711 before the testbench stops at ten errors, one more at 70274 in seed 1908 and at 61676 in seed 1719). All three seeds fail the same way when rerun.
  - Fixed: the retention queue dropped its victim's address from the hazard compare at the install, which can come a cycle before the victim's data reaches the write-back buffer. The victim read-outs now take part in the hazard compare until they reach the buffer, and the slice asserts that no MSHR is allocated while its line is read out or in the buffer (`a_alloc_no_write_back`, which fires on the old design in seeds 1711 and 1908). Seeds 1711, 1908, 2901 and 3503 are now runs of `dv/slice/run.sh`.
- Slice testbench seeds 2901, 2902, 2903, 2905 and 2906 (`+requests=20000 +retention=2 +sets=2 +tags=30 +narrow=0 +ready_pct=30 +mem_ready_pct=30`): the same fault, frequent when write-backs wait for the memory side.
  - Stimulus: one slice, parallel probes, ready on memory reads and write-backs 30% of cycles. In seed 2901 a read of line 0x23e01facd is accepted at cycle 21437.
  - Expected: the read returns the last written data of the line (byte 0 0x02, byte 32 0xde in seed 2901).
  - Observed: in seed 2901 the memory read of the line is taken at 21443, before its write-back with the new data (21445), and the stale fill (byte 0 0x0b, byte 32 0x0d) is returned at 21498. The other seeds fail with stale bytes at cycles 30293 (2902), 47290 (2903), 62519 (2905) and 30057 (2906), seen in the log but not traced at the ports. Every seed fails the same way when rerun.
  - Fixed by the change above; every seed passes on it.
- Slice testbench seed 3503 (`+requests=20000 +retention=2 +sets=1 +tags=40 +narrow=1 +na_pct=0 +full_pct=0 +same_line_pct=30`): the same fault met by a partial write, which leaves the stale bytes in DRAM.
  - Stimulus: one slice, parallel probes, partial allocating writes only. A one-byte write of line 0x3b20e4ea1 (byte 49) is accepted at cycle 10408 while the line's dirty copy is being evicted. Partial writes of the line follow at 10639, 10646, 11188 and 11636, and a read at 12033.
  - Expected: byte 40 of the line stays 0x0a, its value in the evicted copy, and the read at 12033 returns 0x0a there.
  - Observed: the write's memory read is taken at 10413, one cycle before the write-back of the line with byte 40 0x0a (10414), so the fill brings the old byte 0xa2. The write is merged into that stale line, which is installed, made dirty by the later writes and written back at 11076 with byte 40 0xa2. The read at 12033 and another at 12537 return 0xa2. The seed fails the same way when rerun.
  - Fixed by the change above; the seed passes on it.
- `wr9_parked_read` seeds 7 and 8: a read of line L is let go at the B of the write it parked behind while a later write of L awaits its B.
  - Stimulus: one slice, retention on, parallel probes, partition 1 allocating in way 0 only. A dirty line L of set 0 is retained in set 16. A clean of the whole cache (seed 7) or of L's 32 lines (seed 8) writes L back (W0, AW 613 to 616 cycles after the start); the DDR model answers every B 300 cycles after the last W beat and stalls AR on 20 to 55 percent of cycles. A partial write of L then misses set 0, hits the retained copy through a probe and makes it dirty again, and its memory read, issued at the home miss, parks behind W0. A read of line X of set 16 and, 106 to 115 cycles later, a read of L follow; X's fill evicts L during the walk, which writes it back again (W1).
  - Expected: no AR of L is offered or taken while a write of L awaits B.
  - Observed: W1's AW is taken 3 cycles after W0's B (cycle 918 or 921 after the start), and in 2 of 3 cases (seed 7) and 6 of 10 (seed 8) an AR of L is offered or taken while W1 awaits B, for example at cycles 2411 and 2412 for line 0x20000 in seed 8 (DDR model: "AR of line 000020000 offered while its write awaits B"). The reads still return the data the model allows.
  - Fixed: a parked read now follows every write of its line that enters the write table, and a write of a granted read's line waits for the read's AR. The test passes on the merge of the fixes, all eight seeds, with no ordering fault.
- `wr10_walk_meets_lookup` seeds 1 to 8: a tag error met by a read lookup and a walker hold in consecutive cycles is counted and logged twice.
  - Stimulus: one slice. A clean line is read into way 0 of set s, then a full-line write installs line A in way 1 with ERR_INJ.TAG armed (BIT_A 21), so the stored tag names A ^ 0x8000. A walk over (s, 1) is started (set/way or range, clean, clean-and-invalidate or invalidate) and a read of set s (a hit of way 0, or a miss) is issued from 16 cycles before to 30 cycles after the write of MAINT_CMD. In seed 1 (set/way clean, read hit), the read is accepted 11 cycles after the command's start in set 71 at cycle 2912.
  - Expected: ERR_COUNT.UNCORRECTABLE 1, one log entry (KIND 1, set s, way 1), OVERFLOW clear, the way invalid and nothing written to DRAM.
  - Observed: at three offsets in every seed (the read accepted 9 to 11 cycles after the start for set/way commands, 10 to 12 for range commands), ERR_COUNT.UNCORRECTABLE reads 2 and ERR_STATUS.OVERFLOW is set, for example ERR_STATUS VALID 1 OVERFLOW 1 KIND 1, ERR_LOC set 71 way 1 syndrome 0x01, ERR_ADDR 0x2ce91c0 in seed 1. The way is invalidated and nothing is written back.
  - Fixed: a tag error is now reported by the pass that removes its entry, so a lookup raises no report for a way the walker holds. The test passes on the merge of the fixes, all eight seeds.
- `rand_s4` and `sc_rand` seed 1, four-state in the simulator: the harness checks passed, but `a_park_wait_valid` of the memory read path fired 17 and 7 times. The property called a function that read the write table from the module, not through its arguments, and the simulator reads such values after the clock edge, as the standard allows. The table is now passed to the function, so the assertions sample it, and both tests pass.
- `wr1_walk_forward` seeds 1 to 8: after the fix of the review case (a victim forwarded into a probing miss during a walk is written back and not installed), the slice's assertion `a_victim_in_settle` fired 18 cycles after L's read was accepted. The assertion counted read-outs to the write-back buffer but only arrivals of ordinary victims, not of forwarded ones that go to the buffer as well. It now counts both. Before the fix, DRAM still held L's old data at `MAINT_DONE` of the clean and the clean-and-invalidate, and after the invalidate L was still cached dirty in set 0.
- `reset_random` seed 1: after a reset of one cycle in mid-traffic, the counters' assertion `a_misses_step` compared the cleared count with the count from before the reset, because `$past` reaches into the cycle before reset. The counter steps are now checked only after a cycle out of reset.
- `wr2_walk_tag_error` seeds 1 to 4: a tag error met first by a walk was counted four times (twice by the range walk) and set OVERFLOW, and in seed 3 the range clean-and-invalidate wrote the retained line whose meta code held the error back to DRAM. The walker now takes the tag error at its own inspection only, and invalidates the way without write-back.
- `wr4_retained_meta_error` seeds 1 to 4: a retained entry with a meta double error was invalidated without counting its pointer down, so the pointer kept a count of 1 with no line retained. The entry's record now survives the error.
- `car_retained_copy` seeds 1 to 3: CAR entry preset a window line of set 0 while its retained copy in set 1 was still valid, so the slice held two copies for 28 to 36 cycles. CAR entry now invalidates every window line in a first pass and presets the locked ways in a second.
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
