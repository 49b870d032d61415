Test plan
=========

Poteau-LLC is verified at its top level by a C++ testbench that drives ``pt_llc`` through its pins. It runs under Verilator for line and branch coverage, and under the simulator through its Verilator-compatible front end. Every expected value comes from the testbench's own models, written from the interface specification, never from the design.

Testbench
---------

The testbench in ``dv/tb`` contains these models:

================  ==================================================================
Model             Role
================  ==================================================================
port BFM          AXI4 manager on each subordinate port: random gaps on AR, AW and
                  W, R and B back-pressure, W beats ahead of their AW, an address
                  or a write's W beats held until a given cycle, handshake
                  stability and RLAST checks, per-ID matching of R and B
APB BFM           APB4 requester; checks that PREADY is high in the first access
                  cycle. The environment can start a write so that its access
                  cycle falls in a given cycle
DDR model         AXI4 subordinate behind the manager port: settable read and B
                  latency, back-pressure on AR, AW and W, interleaved R beats,
                  read errors on chosen lines and beats, an optional controller
                  that takes an address only after its write data; it checks
                  one-line transfers, ID reuse, a read or a second write of a line
                  whose write awaits B, and traffic while memory-ready is low
reference model   the memory image byte by byte; for each read it gives the set of
                  legal values under the ordering rules of the specification
                  (writes in flight may land in either order, same-ID writes in AW
                  order) and the legal responses (memory-ready at acceptance, fill
                  errors); when a read's byte can only have come from one write,
                  that write counts as visible from then on and as later than every
                  write finished before the read, so a stale second copy cannot
                  alternate with the current one unnoticed
set model         one set's ways and replacement bits (SRRIP and tree-PLRU as
                  specified), stepped on serial accesses; predicts the memory reads
                  and write-backs each access must cause
================  ==================================================================

The environment also checks that no ready or response is raised during reset and initialization, flags any failed design assertion, and declares a hang when a transaction stays open for 20,000 cycles. A test that must see DRAM data (after evictions, or with the cache disabled) compares the DDR model's image with the reference model. A line is pushed out of the cache from the ports by giving a spare partition a mask of one way and reading a fresh line of the set through it, way by way.

Running the tests
-----------------

``dv/run_tests.sh`` builds the testbench and runs every line of ``dv/tests/testlist`` (test name, seed, extra arguments), several at a time. ``DV_FILTER`` selects tests by a regular expression:

.. code-block:: sh

    DV_FILTER='^hot_set$' ./dv/run_tests.sh

A test that fails is listed with a one-line reason in ``dv/tests/known_failures.txt`` and described in ``dv/FAILURES.md``; it stays in the test list. The runner joins every list ``dv/tests/testlist*``. The whole suite took 2,810 CPU seconds of tests after the build in its last full run (about 17 minutes on eight cores with other jobs running).

Tests
-----

Requirements are named by their heading in the customer's requirements. Review findings are the rows of the design review table (DR1 to DR14, R1 to R6, M1 to M5).

.. list-table::
   :header-rows: 1
   :widths: 18 6 50 26

   * - Test
     - Seeds
     - What it checks
     - Covers
   * - ``selftest``
     - 5
     - The models against a behavioural memory; seeds 3 to 5 plant a data, response and ordering fault that must be caught.
     - Verification
   * - ``backdoor``
     - 1
     - DRAM changed behind the reference model is reported.
     - Verification
   * - ``model_order``
     - 1
     - The reference model refuses a read that goes back to an overwritten or unseen value after a read has shown the newer one.
     - Verification
   * - ``smoke``, ``smoke_enabled``
     - 3, 2
     - A few reads and writes, cache disabled then enabled.
     - Interfaces
   * - ``directed_disabled``, ``directed_enabled``
     - 1, 1
     - One access at a time of every kind (hit, miss, full and partial write, narrow, WRAP, FIXED, multi-line), with the memory reads each must cause.
     - Caching
   * - ``regs``
     - 1
     - Reset values, ID and VERSION, PSLVERR on unmapped and illegal writes, STATUS after initialization.
     - Registers
   * - ``regs_rules``
     - 1
     - Field widths and reserved bits, read-only and write-one-to-clear registers, and every illegal value of CAR_CTRL, CAR_CMD, MAINT_CMD and STASHr_CFG.
     - Registers
   * - ``regs_legal_values``, ``regs_legal_slices``, ``regs_legal_car``, ``regs_legal_keep``, ``regs_legal_maint``, ``regs_legal_engines``
     - 3, 2, 6, 7, 3, 2
     - Every register write rule, broken in each state that makes it illegal, with its legal neighbour accepted and taking effect. A refused write answers PSLVERR, every mapped register reads as before apart from status, counters and MAINT_DONE, and no command starts (no busy flag, MAINT_DONE or memory traffic). Covers unmapped words, partial strobes on every writable register, empty masks, SCT_LIMIT, CAR_CTRL ranges, MAINT_CMD with OP 0 or a slice not enabled, stash header lines, buffer counts and alignment, and SLICES changes with the block enabled, written enabled, holding a line or with a read in flight. Also CAR_CTRL and CAR_CMD while CAR is idle, entering, live, leaving by flush or discard, and in cycles 2 and 3 of a keep exit, and START while a whole-cache clean runs. ``regs_legal_engines`` only reports whether each engine's command refuses the other's, which the specification does not state.
     - Registers
   * - ``rand_disabled``, ``rand_stress_disabled``
     - 2, 1
     - Random traffic with the cache disabled; DRAM holds every write.
     - Caching, DR5
   * - ``rand_s1``, ``rand_s2``, ``rand_s4``
     - 2, 2, 5
     - Random traffic on conflicting sets with one, two and four slices.
     - Enabled slices
   * - ``rand_stress_s4``, ``rand_plru``, ``rand_long``
     - 3, 1, 1
     - Random traffic under back-pressure and 60 to 400 cycles of latency; PLRU; bursts up to 256 beats.
     - Interfaces, Units 1 to 4
   * - ``rand_hot``, ``rand_hot_masks``
     - 3, 2
     - Few lines shared by every port; masks rewritten under traffic.
     - DR1, DR6, R4
   * - ``hot_set``
     - 3
     - Five ports on 30 lines of three sets of one slice (1, 2 or 4 slices), every burst kind, cache enabled, disabled under traffic, then one-way masks; DRAM after eviction.
     - DR1, Invariant 1
   * - ``conflict_stress``, ``conflict_stress_s1``
     - 2, 2
     - Random traffic on four overflowing sets of every slice, or of one slice, under port and memory back-pressure, with no register writes.
     - Units 1 to 7
   * - ``one_line``
     - 3
     - Every port on one or two lines: full MSHR targets, merges, a long replay queue, a one-way mask and a disable under traffic.
     - Unit 2, Unit 3
   * - ``bank_conflict``
     - 2
     - Partial-write hits (read-modify-write) and read hits on sets of one data bank; no hit reaches memory.
     - Unit 2, Unit 6
   * - ``way_alloc``
     - 3
     - Serial accesses to one set checked way by way against the set model: a one-way partition's two lines evict each other while another partition's line stays, then random masks and policy switches; memory reads and write-backs per access.
     - Unit 4, Invariant 3
   * - ``masks_under_traffic``
     - 1
     - Random masks under partitioned traffic; hits never depend on the mask.
     - Partition way masks, DR6
   * - ``mask_churn``
     - 2
     - Masks rewritten every 3 to 20 cycles, policy switches and short disables under hot traffic; then 32 partial-write misses in one set and the mask shrunk to one way: at most one line stays and every write survives.
     - Corner case: mask shrinks, DR6
   * - ``mask_shrink_pending``
     - 1
     - 32 read misses pending when a mask shrinks to one way.
     - Corner case: mask shrinks, DR6
   * - ``review_mask_install``
     - 2
     - A mask write swept from 4 cycles before to 16 after the first of one to four fills into a full dirty set; after rewriting and evicting every line, DRAM holds the last data.
     - R4, DR6
   * - ``victim_race``
     - 2
     - Writes to every line of a full set (clean or dirty) swept around the fill whose allocation picks one of them as victim; DRAM after eviction.
     - DR1
   * - ``dr1_fixed_writes``
     - 1
     - FIXED write bursts to one absent line fetch it once.
     - DR1
   * - ``rd_wr_same_line``, ``review_rd_wr``
     - 1, 2
     - A read and a partial write of one absent line 0 to 6 cycles apart, same or different ports, with background traffic: one memory read, no lost write.
     - R1, DR1
   * - ``mshr_exhaust``
     - 2
     - 32 misses open in one slice with secondary reads and merges beyond the target limit; R and B stopped until every write tracker holds 32 bursts and the reorder buffers fill; 32 one-line reads accepted per port.
     - MSHR file, Interfaces
   * - ``all_full``
     - 3
     - MSHRs, replay queue, write-back buffer and write table of one slice full together under 400-cycle latency and manager back-pressure; DRAM after eviction.
     - Units 2, 3, 7
   * - ``all_slices_full``
     - 1
     - 128 memory reads open; every slice evicting dirty lines into a full write table.
     - Memory port
   * - ``wbb_pressure``
     - 2
     - Dirty evictions faster than memory takes them (B after 200 to 400 cycles); DRAM after eviction.
     - Unit 7
   * - ``ddr_aw_after_w``
     - 2
     - A DDR controller that takes an address only after its write data.
     - Memory port
   * - ``dr5_disabled_writes``
     - 1
     - Two full-line writes of one line with the cache disabled land in order.
     - DR5
   * - ``b_then_read``
     - 2
     - Reads from every port in the cycle after a write's B see the write, cache enabled and disabled.
     - Ordering
   * - ``same_id_order``, ``id_order_hot``
     - 1, 3
     - Same-ID order across slices with hits behind misses; two IDs on hot lines with WRAP bursts that visit a line twice and bursts over several slices.
     - Unit 1
   * - ``big_bursts``
     - 2
     - Whole-page bursts of 64 lines beside short bursts on the same ports.
     - Unit 1
   * - ``mem_error_fill``, ``mem_error_many``
     - 1, 2
     - Fill errors on one line, then on 32 lines at once on either or both beats, with partial writes merged into the failing misses; the bytes reach DRAM.
     - DR4
   * - ``slice_change``
     - 1
     - The slice count changes only when disabled, empty and idle.
     - DR7
   * - ``status_idle``
     - 1
     - STATUS.IDLE clear while an acknowledged write waits for memory or a miss is open; STATUS.EMPTY.
     - Registers, DR7
   * - ``slice_capacity``
     - 1
     - 16 lines of one slice and set stay, a 17th evicts, for 1, 2 and 4 slices.
     - Address mapping
   * - ``reset_mid_traffic``, ``reset_random``
     - 2, 2
     - Reset at random moments of random traffic, with memory ready or not; accesses offered from the first cycle are accepted in the first ready cycle, at most 600 cycles after reset; the cache enabled during initialization.
     - Reset
   * - ``mem_not_ready``
     - 1
     - SLVERR with zero data and no manager traffic before memory-ready and after it falls.
     - Memory-ready, R5
   * - ``mem_ready_fall``, ``mem_ready_toggle``
     - 1, 2
     - Memory-ready falls under traffic: accepted bursts wait and complete with OKAY, later ones get SLVERR.
     - Memory-ready
   * - ``mem_ready_pending``
     - 1
     - Memory-ready falls while AR, AW and W are offered and not taken: they stay offered until taken, as AXI4 requires. Fails: see ``dv/FAILURES.md``.
     - Memory-ready, Interfaces
   * - ``stalled_port``
     - 2
     - A port that stops taking R and B does not block the others.
     - Unit 1
   * - ``five_port_hits``
     - 1
     - Five ports of random read hits under R back-pressure.
     - DR12
   * - ``perf_hit_latency``, ``perf_hit_bandwidth``, ``perf_miss_stream``
     - 1, 1, 1
     - The three measured targets (16 cycles, 90 percent, 85 percent).
     - Targets

Cover points
------------

The coverage run must see each of these at least once. Each is a cover property bound into the design (``dv/tb/pt_cover_*.sv``), listed with its name in ``dv/coverage/cover_points.txt``, and ``make coverage`` reports every one as hit or missed (``dv/coverage/README.rst``). The tests of ``dv/tests/testlist_cover`` reach points that the other lists miss: ``reset_in_init`` (a reset during the initialization walk, then accesses from the first cycle), ``stash_disabled`` (hinted writes to a disabled cache) ``maint_all_inval`` (an invalidate of the whole cache over clean and dirty lines, which must write nothing back and leave ``STATUS.EMPTY`` set) and ``sc_zero_pick`` (``c_corner_count_zero_pick``, described below).

``sc_zero_pick`` drives corner case C1, a pointer count that reaches zero in the cycle a new retention picks that destination. It uses one slice, retention on and a memory latency of 60 cycles. The pressure of two source sets (210 and 230) is raised with retention off, and then one line of set 210 is retained into way 0 of the lowest set, so that the pointer of set 210 has a count of one. A miss of set 230 follows, whose retention insert displaces that line and frees the pointer, and a few cycles later a miss of set 210 from another port, whose retention picks the same destination. The distance between the two misses is swept over eight values, each from reset. Seed 1 uses serial probes and SRRIP with distances of 8 to 15 cycles, and seed 2 parallel probes and PLRU with 11 to 18 cycles, because a parallel probe sends the memory read without the probe's delay. The backdoor reads the pointer of set 210 in every cycle, and the test reports how many distances freed it one or two cycles before the pick. A run in which no distance does fails as having lost its aim. At every distance ``CNT_RET_INSERTS`` must rise by 2, the audit of the idle block must pass, and both SCT rows must equal the rows that the state model gives for the two accesses in serial order, which every order of the race reaches. ``sc_count_zero`` cannot reach this cycle at the 200-cycle latency of the directed set-cooperation tests.

=====================================================  ===================================
Cover point                                            Expected from
=====================================================  ===================================
32 MSHRs valid in one slice                            ``mshr_exhaust``, ``all_full``
read merge refused because the targets are full        ``one_line``, ``mshr_exhaust``
write merge into an MSHR that has read targets         ``review_rd_wr``, ``hot_set``
replay queue full, with the request input held         ``one_line``, ``all_full``
replay of a younger pass matching an older pass in     ``dr1_fixed_writes``, ``victim_race``
P2 or P3, by line and by victim
WBB full with a victim waiting (MRES_RETRY)            ``wbb_pressure``, ``all_full``
write table full; a read parked behind a write         ``all_slices_full``, ``wbb_pressure``
install rejected because its way left the mask         ``review_mask_install``
no eligible way (MRES_NO_WAY), clean and dirty line    ``hot_set``, ``mask_churn``
fill error with merged bytes; fill error on beat 1     ``mem_error_many``
only
every request kind on the no-allocate path             ``hot_set``, ``rand_disabled``
SRRIP aging by 1, 2 and 3; PLRU walk diverted at       ``way_alloc``
each level
ROB full with an AR waiting; write tracker full        ``mshr_exhaust``
a WRAP write sending one line twice                    ``id_order_hot``
W beats before their AW                                ``hot_set``, ``ddr_aw_after_w``
reset during each of: init walk, fill, write-back      ``reset_random``
memory-ready falling with a request offered on AR,     ``mem_ready_toggle``
AW or W
=====================================================  ===================================

Set cooperation
---------------

The one-slice state model (``dv/tb/sc_model.cpp``) holds, for one slice, every tag entry (valid, retained, source set, partition, dirty), the replacement bits of each set (SRRIP and tree-PLRU as specified), the 512 pressure counters, the values registered by the last sweep (minimum, maximum, both thresholds and the four lowest sets) and the SCT. It is stepped once for each accepted allocating access of a directed single-port test. For each access it predicts a home hit, a secondary hit (with its number of probes) or a miss, the victim, whether the victim is retained (slot, destination and way), which line the retention insert displaces, and so the memory reads and write-backs the access must cause.

Each access is performed alone. The test waits for the response and for ``STATUS.IDLE`` and then leaves 140 idle cycles, so that a completed sweep has seen every pressure change. Memory latency is fixed at 200 cycles, longer than two sweeps, so a miss's select pass always decides with a sweep that includes the miss's own increment. The testbench checks each prediction through the memory reads and writes at the DDR model, the read data through the reference model, the increments of the hit, miss and retention counters, the latency (a secondary hit must take under half the memory latency, and a miss more than the memory latency) and, through the backdoor, the tag entries, SCT rows and pressure of every set the test has touched.

Every top-level test on the real design ends with an audit of the idle block through the backdoor (``dv/tb/end_checks.cpp``, reading the slices through ``dv/tb/pt_audit.sv``). It checks that each slice holds at most one valid copy of a line and only lines that hash to it, that every retained copy has a live pointer from its source set to its set whose count equals the number of such lines, that no pointer is live with a count of zero and no row points twice to one set, that pressure is in range, that no valid line sits in a way outside its partition's current mask, and that while CAR is live the locked ways hold only window lines. A test that narrows a mask while the partition has lines cached opts out of the mask check. A build without the backdoor fails the audit in every test that turns retention on. Each slice's backdoor names itself by the slice number that the slice captures from its pins, and that register starts from a random value, so two slices can give the same number in the first cycles. The testbench therefore looks a slice up by the latest number its backdoor gave, and finds no slice for a number that two of them give.

System model extensions
-----------------------

The reference model also knows the CAR window. When a CAR entry completes, every line of the window is reset to zero in the model, and the window is live until the exit is written. A burst accepted while memory-ready is low must get SLVERR unless every line it touches lies in the live window; a burst that straddles the window's edge, or is accepted within 16 cycles of an exit, may get either response. A test that places the access cycle of a keep exit can give the model that cycle, and then a burst accepted in it or before sees the window live and a burst accepted later does not, as the specification states. After an invalidate or a discard exit the model accepts DRAM's older copy of a line for reads that overlap the command. A maintenance command pins the model's history at its start, and at ``MAINT_DONE`` DRAM must hold, for every line in scope, a value that a read issued at the start and finished at ``MAINT_DONE`` could return. The DDR model can answer writes of chosen lines with BRESP SLVERR, accepts AWUSER[0] only on lines where a test injected poison, and logs every poisoned write. The counter tests keep a small model of cached lines and their stored partitions with at most one line per slice and set, so it predicts every hit, miss and occupancy count exactly. These tests end with a clean-and-invalidate of the whole cache and check DRAM, the occupancy counters (zero) and ``STATUS.EMPTY``.

New tests
---------

.. list-table::
   :header-rows: 1
   :widths: 22 8 48 22

   * - Test
     - Seeds
     - What it checks
     - Covers
   * - ``sc_one_slice``
     - 6
     - Directed and random single-port accesses against the state model, with masks, ALPHA, SCT_LIMIT, policy and CNT_CLEAR changed between accesses.
     - Unit 5
   * - ``sc_rand``, ``sc_rand_stress``
     - 12, 4
     - Random retention traffic on overflowing sets with 1, 2 and 4 slices, both probe modes and both policies.
     - Unit 5
   * - ``sc_dr2``, ``sc_dr3``, ``sc_fill_wait``
     - 1 each
     - Races swept over the offset between the colliding requests, each offset from reset; data and, after the sets are flushed with retention off, DRAM. The DR3 sweep must see a forwarded victim.
     - DR2, DR3, M3
   * - ``sc_dr11``, ``sc_third_set``
     - 2, 2
     - Retention inserts that displace retained lines, including a dirty one of a third set.
     - DR11, C2
   * - ``sc_limit_drain``, ``sc_dest_full``
     - 2, 1
     - The pointer limit lowered to 0 under traffic; a destination holding 16 lines of one source.
     - DR13, DR14
   * - ``sc_na_probe``, ``sc_probe_held``
     - 1, 1
     - No-allocate writes (disabled cache, stash payload) to a retained line; a write to a retained line while an insert displaces it.
     - M4, M5
   * - ``sc_poison``
     - 1
     - A poisoned dirty line retained, read and written back; a double-bit error on a dirty retained line.
     - DR9, C5
   * - ``sc_count_zero``
     - 1
     - A destination's own miss evicting the only retained line of a source, sent from 6 cycles before to 6 cycles after that source's next miss, which retains another line: one retention insert and one retained line in the source's row.
     - Unit 5
   * - ``sc_mask_shrink``, ``sc_cfg_traffic``
     - 2, 3
     - A mask shrinking to one way with 32 misses pending; SCT_LIMIT and ALPHA changed under traffic.
     - C4
   * - ``sc_reset_traffic``, ``sc_clear_early``
     - 3, 1
     - Reset under retention traffic; CNT_CLEAR right after initialization.
     - Reset, counters
   * - ``sc_perf_probe``, ``sc_perf_hit_latency``, ``sc_perf_hit_bandwidth``, ``sc_perf_miss_stream``
     - 1, 1, 1, 2
     - The targets with four slices and retention on: at most 3 cycles per serial probe, hit latency, five-port bandwidth, streaming misses.
     - Targets
   * - ``sc_ring_trace``
     - 1
     - Miss count of a skewed ring-buffer trace with retention off and on (``dv/tests/cases/sc_ring_trace.txt``); a report, not a pass criterion.
     - Report
   * - ``counters``
     - 3
     - Waves of one access per line on random ports and partitions with random stash hints, masks rewritten during each wave; hits, misses and occupancy after every wave, CNT_CLEAR and partition invalidates.
     - Unit 10
   * - ``zero_strobe``
     - 1
     - Zero-strobe lines on absent, clean and dirty lines, cache enabled and disabled: OKAY, no memory traffic, occupancy unchanged.
     - Caching
   * - ``resp_order``
     - 1
     - On each port, a miss on one ID followed by hits on other IDs: read hits within 16 cycles of AR, write-hit B within 16 cycles; same-ID order kept.
     - Unit 1
   * - ``maint_directed``, ``maint_scopes``
     - 5, 4
     - Set/way operations on known ways of every slice and a range smaller than the cache; every scope and operation under random traffic with the done guarantee checked at MAINT_DONE.
     - Unit 9, R2
   * - ``car_boot``, ``car_entry_cached``, ``car_exit_keep_stream``
     - 6, 3, 2
     - Boot from CAR with memory-ready low, then memory-ready and each exit mode under traffic with 1, 2 and 4 slices; entry with window lines cached or pending; keep exit while the radios stream.
     - Unit 9, R3, R5, C3
   * - ``car_lost_line``
     - 3
     - A tag error injected into a window line during the CAR preset, memory not ready: reads and writes of the lost line get SLVERR with no memory traffic and allocate nothing, the error is logged, the rest of the window works.
     - R5
   * - ``stash_classify``
     - 3
     - Header, payload, ordinary and neighbour-window writes against counters and memory traffic; a partial header line merging with a pending fill; windows reconfigured.
     - Unit 8
   * - ``ecc_data``, ``ecc_tag``, ``mem_errors``
     - 2, 2, 1
     - Injected single and double errors in data and tags on fills, hits, partial write hits, victims and write-backs (AWUSER[0]); the log, overflow, counts and interrupt; memory read and write errors from four slices together.
     - Unit 6, DR8
   * - ``err_burst_counts``
     - 3
     - Single, double-word and four-word corrected errors and poisoned words in clean and dirty lines of every slice, read back to back from five ports (full line, WRAP, half, beat and word reads); then 240 short reads spread over the slices with the log empty, partial-write merges beside the error words, and dirty victims. ERR_COUNT is checked exactly after each phase, with every read counted from its responses, and so are the first error in the log (or, after the short reads, one that they found), OVERFLOW, IRQ_STATUS.ERR, ``o_irq_err`` with IRQ_ENABLE.ERR set and clear, and the write-backs with AWUSER[0].
     - Unit 6, Unit 10
   * - ``err_clean_reread``
     - 3
     - A poisoned word in a clean line: SLVERR on its beat, then reads from the other ports (one with the same ID) from the cycle after that beat, and serial reads, all OKAY with DRAM's data; one refetch, hits plus misses equal to the reads, occupancy one lower while the line is out and exact after.
     - Unit 6, Unit 10
   * - ``err_dirty_keep``
     - 3
     - A poisoned word in a dirty line: SLVERR from every port without refetch, writes into part of the word and into the other half keep it poisoned, a whole-word write clears it; a clean writes it back with AWUSER[0] and leaves a clean poisoned line that the next read drops; a poisoned victim; the log and counts.
     - Unit 6, Unit 7
   * - ``err_retained``
     - 2
     - With retention on and one slice: a dirty retained line poisoned in place stays, answers SLVERR and leaves poisoned by a clean or by eviction; once clean, the next read drops it and its pointer count falls; a double error armed while a clean line is retained lands on one of the two lines, which is dropped. Backdoor audits after each step.
     - Corner case: double-bit error on a dirty retained line
   * - ``err_race``
     - 3
     - A read of a poisoned clean line and a partial write of it from another port, 6 cycles before to 22 after, inside, beside or over the poisoned word or in the other half: the read, two later reads, the write-back's AWUSER[0], the counts and DRAM must fit one order of the two requests, and a write issued after the read has ended must find the line dropped.
     - Unit 6, Concurrent accesses
   * - ``err_same_cycle``
     - 2
     - Corrected and poisoned reads of four slices in one cycle, with the log empty and full; two slices swept 3 cycles either side of each other; a memory read error, and a tag parity error, beside poisoned reads of other slices. Counts exact, OVERFLOW, and the lowest slice logged when the reads run in step.
     - Unit 6, Unit 10
   * - ``err_saturate``
     - 2
     - Single-beat reads from five ports over four slices, each finding two corrected words, then each finding two poisoned words, until both counts pass 0xFFFF: the count is exact after every 2,000 reads and then stays at 0xFFFF; a write clears it.
     - Unit 10
   * - ``irq_sticky``, ``regs_commands``
     - 1, 2
     - IRQ_STATUS bits kept when other registers are written with ones in those bits; the PSLVERR rules of the new commands.
     - Unit 10

Second design review
--------------------

These tests drive the failing cases of the second design review and the outcomes that the interface specification now states once. They are listed in ``dv/tests/testlist_review``. Where a case needs a window of a few cycles, the test sweeps one delay over a range of cycles from reset each time (or on fresh sets), with the memory latency fixed, and reports how many steps hit the window; a sweep that never hits it fails as having lost its aim. The tests with retained lines use one slice and find retained copies and pointers through the backdoor, which reads the tag, state and SCT RAMs as stored and so can be read in any cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 8 48 22

   * - Test
     - Seeds
     - What it checks
     - Covers
   * - ``wr1_walk_forward``
     - 8
     - A dirty line L of set 0 retained in set 16 (sets 1 to 15 raised to pressure 1 first), a range walk over sets 0 to 31 or a whole-cache walk, then a miss X of set 16, 40 or 56 cycles after the start, and a read of L 6 to 15 cycles after X's fill is due, so that X's select forwards L into the read's probing MSHR during the walk. The whole-cache walk is slower, so it runs only X at 40 cycles with the read 10 to 13 cycles after the fill. On the registered boundary X at 56 cycles left it no forward at any offset, while at 40 cycles every read from 9 to 14 cycles after the fill was forwarded, with serial and with parallel probes. Seeds 1 to 3 clean, invalidate and clean-and-invalidate a range with serial probes, 4 to 6 the same with parallel probes, 7 and 8 clean-and-invalidate everything. At ``MAINT_DONE`` DRAM must hold L's data (clean), and no dirty copy of L may stay (invalidate). A step hits the window when L's read is accepted during the walk while L is retained and absent from its home set, no retained copy serves it (``CNT_RET_HITS`` unchanged), a serial read fetches nothing from DRAM, and L is cached nowhere after the read.
     - WR1, R2
   * - ``wr2_walk_tag_error``
     - 4
     - A tag bit flipped on a dirty home line (so the stored tag names another line), or two meta bits flipped on a dirty retained line, met first by a clean of everything, a range clean-and-invalidate or a partition clean. The walk writes nothing to DRAM, one tag error is logged and counted at the entry, the entry is invalid, and a retained entry's pointer is freed.
     - WR2, Errors
   * - ``wr3_retq_victim_write``
     - 2
     - A partial write of line V, held in the way that a retention insert from set 5 selects, swept from 4 cycles before to 24 after the fill that starts the insert; V clean or dirty. The write must be kept: a read back, then DRAM after V is cleaned and invalidated.
     - WR3
   * - ``wr4_retained_tag_error``, ``wr4_retained_meta_error``
     - 4, 4
     - A retained line with one pointer of count 1 gets a tag parity error or a meta double error (the tag injection is swept until it lands on the retained entry), found by a probe of its own line (seeds 1 and 2) or by a lookup of its set, dirty (odd seeds) or clean. The pointer must be freed, the error logged once, and later misses of the home set, including the line whose tag the flip produced, must read memory without a retained hit.
     - WR4, DR8
   * - ``wr5_poison_probe_write``
     - 2
     - A clean retained line with an uncorrectable word (the data injection is swept until it lands on the retained copy); a read finds it, and a partial write of the other half is swept 0 to 16 cycles after the read. When the write reached the copy through its probe, the line must stay cached, dirty and poisoned with the written bytes, and must not be written back; otherwise the write fetches the line from DRAM.
     - WR5, Errors
   * - ``car_retained_copy``
     - 3
     - A window line retained in set 1 from set 0 (dirty or clean, in way 8 or in a way that CAR locks) when CAR is entered with four ways. The copies of the line are counted through the backdoor in every cycle of the entry and may never exceed one; the window then reads as zeros with no memory traffic, and a flush exit leaves zeros in DRAM.
     - Invariant 1, R3
   * - ``bypass_victim_write``
     - 4
     - A partial write hit of line A swept around the select pass of a miss in A's set that picks A as victim, A clean or dirty: the write must be kept. Seeds 3 and 4 send two writes of the same bytes with one ID, and the second must land last. This is the counterexample of the pipeline model with the hit bypass extended to victims.
     - Model check ``bypass_victim``, DR1
   * - ``bypass_install_hit``
     - 3
     - A read or partial write of line A swept from 4 cycles before to 24 after the fill of A's own miss, so that it hits the installed tag while its compare matched A's MSHR; one memory read of A and the data of every access. One, two or four slices by seed.
     - Model detail: freed MSHR match
   * - ``err_rows``
     - 3
     - An injection armed before a partial write hit of the high half lands in the low row; a partial write hit counts a corrected word of the other row and rewrites it corrected; a write of a whole poisoned word is counted, logged and clears the poison; a whole-line write over a poisoned line counts nothing; an arming with no row written stays set until it is written to zero.
     - Errors, Registers
   * - ``cnt_no_allocate``
     - 1
     - Eight misses of one set through a one-way mask each count once though most end on the no-allocate path; with CAR live, misses of a partition whose mask holds only locked ways count nothing; misses whose mask loses its unlocked way before install count once and allocate nothing.
     - Counters
   * - ``maint_setway_displace``
     - 1
     - A set/way clean of a way whose dirty line an install displaces, swept from 0 to 32 cycles after the start: the line is in DRAM at ``MAINT_DONE`` whether the walker cleaned it or the install displaced it first, and it is written back exactly once.
     - Maintenance

The error tests that once accepted either of two readings now check the stated one: ``ecc_data`` counts the corrected word of a partial write hit exactly once, ``err_dirty_keep`` counts the poisoned word for a write into the other half, ``err_burst_counts`` counts every error word of a line for each partial-write hit, ``err_race`` counts the poisoned word exactly when the write hit the cached line, ``err_retained`` expects a retained copy's data error at its destination set and way, and the injection helper of ``ecc_data`` and ``ecc_tag`` allows ``ERR_INJ.ARM`` 16 cycles after ``STATUS.IDLE``.

Slice stress tests
------------------

These tests keep every source of one slice busy at once: five ports with random IDs and R and B back-pressure, fills, victims, retention inserts, probes and the set walker. They are listed in ``dv/tests/testlist_stress`` and are checked by the reference model on every response, by the design's assertions and by the audit of the idle block, which the retention tests also run between rounds. Wherever the block is audited idle, each ``CNT_OCCUPANCYp`` must equal the number of valid lines of partition p that the backdoor finds. Each one ends with a clean-and-invalidate of the whole cache, after which DRAM must hold every byte written, ``STATUS.EMPTY`` must be set and every occupancy counter must read zero.

.. list-table::
   :header-rows: 1
   :widths: 22 8 48 22

   * - Test
     - Seeds
     - What it checks
     - Covers
   * - ``stress_same_set``
     - 3
     - Five ports on 64 lines of three sets of one slice (two of them in one bank): hits, misses, partial, narrow and full-line writes, WRAP and FIXED reads. Eight phases, each pairing of 60 or 300 cycles of memory latency with serial or parallel probes twice, with retention on, R and B stalled in 40% of cycles in the first four phases and 80% in the rest, the masks of the four partitions in use rewritten every 40 to 200 cycles and the policy switched now and then. One, two or four slices by seed.
     - Units 2 to 5, Partition way masks
   * - ``stress_retention_churn``
     - 3
     - Five hot sets of 40 lines in every enabled slice (one or four slices), half the accesses writes so that retained lines are dirty, and later also misses in the lowest sets. ``SC_CFG`` is rewritten every 80 to 300 cycles (SCT_LIMIT 4, 2, 0, 1, 4, 3, 0, 2, 4, ALPHA from 0 to 63). The audit runs after each of eight rounds, and at least one way must be seen to go from a dirty retained line of one source to a retained line of another.
     - Unit 5, C2, Invariant 1
   * - ``stress_maint_mix``
     - 3
     - Range clean, clean-and-invalidate and invalidate, set/way clean and clean-and-invalidate, and a clean-and-invalidate of a fully written area the size of the window, each while the ports keep three requests open on the lines it touches; then CAR entry with the ports quiet, a range clean while the window is live, and a keep exit while the radios stream into the window. At each ``MAINT_DONE`` DRAM is checked against the done guarantee, and after an invalidate no copy of a line of its scope, home or retained, may stay.
     - Unit 9, R2, C3
   * - ``stress_replay_storm``
     - 3
     - Bursts of 40 requests with four IDs on absent lines of one set at 300 cycles of latency, 120 lines of six sets of one bank with partial writes, three lines sharing a one-way partition, and hits on the bank while every port stalls R and B in 85% of cycles, each phase drained and repeated five times. Every response must be OKAY, same-ID order is checked by the port models, and a transaction open for 10,000 cycles is a hang.
     - Unit 2, Unit 3, Invariant 2
   * - ``stress_mask_shrink``
     - 3
     - 32 misses (reads and partial writes) of one partition pending in one source set, behind hits of another partition, with retention on; the mask shrinks to one way at four moments, from the 12th memory read to after the first fills, each twice. Lines left outside the new mask must stay and hit, and the partition's later lines, home or retained, may only use the one way.
     - Corner case: mask shrinks, DR6

Slice boundary tests
--------------------

The revision of the slice boundary registers every wire between a slice and the rest of the block and runs its channels on credits, delays the reset by the same number of register stages in every unit, lets the configuration reach the slices a few cycles after the register write, and gives the slice its number on input pins. The top's ports do not change. These tests check the rules of the interface specification that the revision puts at risk, and the failing cases BR1 to BR3 of the design review. They are listed in ``dv/tests/testlist_boundary`` and pass on the block before the revision wherever its behaviour already meets the specification. Where a request is swept over the cycles after a register write, offset 0 is the first cycle after the APB access cycle, and the test checks that the request was offered in exactly that cycle. The memory's B latency is 400 cycles in the BR1 tests, so a second write of a line waits in the memory port for the first.

.. list-table::
   :header-rows: 1
   :widths: 22 8 48 22

   * - Test
     - Seeds
     - What it checks
     - Covers
   * - ``br1_read_behind_writeback``
     - 3
     - Lines Y and X of one slice (slice 1, 2 or 3 by seed). With the cache disabled, two writes of Y, then two writes of X, then a read of X 0 to 7 cycles after X's last B. With the cache enabled, two stash payload writes of Y, then two dirty lines X evicted by fills through a one-way mask, and reads of X 0 to 12 cycles after the fills' answers. Every read must return the new X, and no read of X may be offered while a write of it awaits B. The test reports how many reads were issued while X's write was still open at the memory (all of them in the last run).
     - BR1, Concurrent accesses
   * - ``br1_clean_behind_writeback``
     - 3
     - A range clean (clean-and-invalidate for seed 3) over 64 lines from set 480 to set 31 of the next tag, with payload writes of two lines of the range queued behind a chain of payload writes of one line of the same slice, each new write issued when the memory takes the address of the one before it. Then a whole-cache clean over dirty lines from set 0 to set 511, with the chain running from the start to ``MAINT_DONE``. DRAM must hold every covered write in the cycle ``o_irq_maint`` is first high.
     - BR1, Maintenance
   * - ``br2_reset_traffic``
     - 4
     - Four resets of one cycle or 20 to 200 cycles, each in a cycle with a fill half on the memory's R channel, a write open at the memory, a read half and a write ack on the ports, five ports busy, retention on and 300 to 400 cycles of memory latency (a whole-cache clean running before the third). While the test waits for that cycle, a port that has gone idle gets 20 more random requests, up to 50 times a round. No AXI ready is high from the first edge in reset until ``STATUS.INIT_DONE`` reads 1, polled in every other cycle. A read and a write offered on every port from the first cycle after the release are taken in the first cycle their ready is high. ``CTRL`` and ``STATUS`` read their reset state. At the end, no AW taken by the memory after a reset names a line that no port wrote after that reset, and DRAM is checked after a clean-and-invalidate of the whole cache.
     - BR2, Reset
   * - ``br2_reset_apb``
     - 3
     - Resets of 1, 2, 3, 5 and 40 cycles under traffic, one of them while a register access is in its setup phase: PREADY stays low in every cycle of reset after the first, and ``ID`` and ``CTRL`` read correctly from the first cycle after the release. Fails: see below.
     - BR2, Registers
   * - ``br3_car_slices``
     - 6
     - CAR entry before memory-ready with 4, 2 and 1 slices, flush exit for seeds 1 to 3 and discard for seeds 4 to 6. Every window line is read before memory-ready and must answer OKAY with zeros, counted per slice, and the window holds ``CNT_OCCUPANCY`` lines. Lines just outside answer SLVERR, boot writes read back, and nothing reaches the memory. At a flush's ``MAINT_DONE`` DRAM must hold the window's data, and the flush must write exactly the window's lines, each once. A discard writes nothing. Afterwards the window's lines are fetched from DRAM once each.
     - BR3, CAR
   * - ``br_cfg_mask``
     - 3
     - A partition's mask shrunk to one way other than way 0, then a full-line write, a partial write or a read of an absent line of an empty set at every offset 0 to 12 after the write. The install follows the register write, so it must use the one way, through the backdoor. One, two or four slices by seed.
     - Concurrent accesses, Partition way masks
   * - ``br_cfg_car``
     - 3
     - CAR entry before memory-ready, then at every offset 0 to 12 after the cycle ``o_irq_maint`` rises a read inside the window (OKAY, zeros) and a write outside it (SLVERR). A keep exit, then at every offset 0 to 12 after the ``CAR_CMD.EXIT`` write a read of a window line, which must answer SLVERR with zero data because the window is no longer live and memory is not ready. After memory-ready the kept lines hit and DRAM receives them at the final clean.
     - Concurrent accesses, CAR
   * - ``br_cfg_stash``
     - 3
     - A window moved by a ``STASHr_BASE_LO`` write, then a hinted full-line write at every offset 0 to 12: a payload line of the new place goes to DRAM and allocates nothing, one of the old place is an ordinary write. The window switched on and off by ``STASHr_CFG``, then a hinted partial write of a header line at every offset: it allocates in the window's partition only while the window is on. Radio 0, 1 or 2 by seed.
     - Concurrent accesses, Stash hint
   * - ``br_cfg_retention``
     - 3
     - One slice, a full source set at pressure 15 and every other set at 0. ``CTRL.RET_EN``, ``SC_CFG.SCT_LIMIT`` and ``SC_CFG.ALPHA`` switched, then a full-line write miss in the source set at every offset 0 to 12: a line is retained exactly when retention is on, the limit is above 0 and ALPHA is above 0 (``CNT_RET_INSERTS``). ALPHA reaches the thresholds only at the end of the next sweep, so a miss 0 to 12 cycles after an ALPHA write may decide either way, and a miss 150 cycles after it must follow it. ``CTRL.PROBE_PAR`` switched, then a read of a retained line at every offset: one memory read with parallel probes, none with serial probes, and one retained hit.
     - Concurrent accesses, Set cooperation

The tests were last run together with ``DV_JOBS=3 DV_TESTLIST=dv/tests/testlist_boundary ./dv/run_tests.sh`` on a shared machine under load, on the block before the revision. Every run passed but those of ``br2_reset_apb``. On the revised block ``br2_reset_apb`` passes, and ``br2_reset_traffic`` seed 1 passes since the test tops up idle ports while it waits for its busy cycle. The results of the revised block are in the next section. The table is from the run on the block before the revision:

==============================  =====  ==============================  ===============  =============
Test                            Seeds  Result                          Cycles           Wall time (s)
==============================  =====  ==============================  ===============  =============
``br1_read_behind_writeback``   1-3    pass                            42,965-43,052    82-86
``br1_clean_behind_writeback``  1-3    pass                            42,866-42,907    80-89
``br2_reset_traffic``           1-4    pass                            40,940-42,523    83-98
``br2_reset_apb``               1-3    fails (``dv/FAILURES.md``)      7,725-8,639      19-20
``br3_car_slices``              1-6    pass                            42,835-58,852    63-123
``br_cfg_mask``                 1-3    pass                            4,188            3-6
``br_cfg_car``                  1-3    pass                            58,616-63,667    74-82
``br_cfg_stash``                1-3    pass                            5,387-5,475      7
``br_cfg_retention``            1-3    pass                            13,815-14,035    13-17
==============================  =====  ==============================  ===============  =============

In that run every read of X in ``br1_read_behind_writeback`` was issued while X's write was still open at the memory, with the cache disabled and enabled. In ``br1_clean_behind_writeback`` the last B of a line of the range came 60 cycles before ``MAINT_DONE`` and the last B of a dirty line 3 cycles before it. Every CAR entry took 37,800 to 41,500 cycles, and a flush exit 8,100 to 10,800.

Reset is synchronous, so the first cycle of a reset still shows the outputs of the cycle before it, and the tests check the readies from the first edge in reset on. The specification says that every AXI ready is low while ``i_rst_n`` is low, which read literally includes that first cycle. In the last run the first cycle of reset showed an AXI ready in 15 of 16 resets of ``br2_reset_traffic`` and PREADY in all of them. On the revised block, whose reset reaches the units through two register stages, no first cycle of the 16 resets of seeds 1 to 4 showed an AXI ready or PREADY.

``make gate GATE_TEST=br3_car_slices`` runs seed 1 of ``br3_car_slices`` (four slices, two ways, flush exit, 53,564 cycles, about 39,000 of them in the entry walk) on the netlist of ``make synth``. The gate-level script always runs seed 1 and stops a test after one hour unless ``GATE_TIMEOUT`` gives more seconds. It has not been run on the netlist.

Runs on the registered boundary
-------------------------------

Every seed of the review, release, boundary, err, sys, stress, cover and sc lists (256 runs) was started on the registered boundary, two runs at a time on a shared machine, where a run's wall time was two to three times its CPU time. The review list and the first three runs of the release list ran first, on the testbench before the backdoor fix described in ``dv/FAILURES.md``. The later runs used the fixed testbench, with ``wr1_walk_forward`` and ``br2_reset_traffic`` re-aimed, and took the remaining lists in turn, one run of each list after another. 140 runs finished in the time the run had, and 116 were not run. Every failing run was run again on the fixed testbench and passed, and so did seeds 1 to 4 of ``br2_reset_traffic``, which reach their busy cycle in every round.

==========  =====  =====  =======  =======  ========  ==================================
List        Runs   Run    Passed   Failed   CPU (s)   Cause of the failures
==========  =====  =====  =======  =======  ========  ==================================
review      72     72     66       6        3,114     backdoor lookup (5), lost aim (1)
release     22     22     21       1        427       backdoor lookup (1)
boundary    31     21     21       0        674       none
err         18     6      6        0        110       none
sys         39     6      6        0        345       none
stress      15     5      5        0        211       none
cover       4      4      4        0        46        none
sc          55     4      4        0        265       none
all         256    140    133      7        5,192
==========  =====  =====  =======  =======  ========  ==================================

Of the runs that were not made, 48 belong to the CI tier (the first seed of a test, or a seed of ``dv/tests/tier_seeds``) and 68 do not. They include every seed of ``sc_dr3`` and ``sc_fill_wait``, whose sweeps were re-centred for the registered boundary before this run.

Window tests
------------

A change of a stash window or of the CAR registers applies to a burst by the cycle in which its address is accepted, not by the cycle in which the block gets to it. These tests check that rule around one register write, and the refusal of ``CAR_BASE`` writes while CAR is live or busy. They are listed in ``dv/tests/testlist_window``. Cycle 0 is the APB access cycle that completes the write. A burst accepted in cycle 0 or before is judged by the old window and one accepted in cycle 1 or later by the new one. The port BFM holds a burst's address, and a write's W beats, until a given cycle, and the environment starts the APB write so that its access cycle falls in a given cycle. The expected outcome always follows the cycle in which the address was accepted, and the test checks that the bursts met their planned cycles. A kind of burst (queued or not, read or write) that never met cycle 0 or cycle 1, or met fewer than half of its planned cycles, fails the test as having lost its aim.

A burst is queued when its port accepts it while an earlier burst of the port is still waiting: a read that is still being split into line requests, or a write whose W beats have not arrived. In the runs made, a port took at most two bursts in consecutive cycles on each channel while an earlier burst waited, so the tests place their bursts in pairs of consecutive cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 8 48 22

   * - Test
     - Seeds
     - What it checks
     - Covers
   * - ``win_car_keep``
     - 4
     - A CAR window of 1 to 3 ways with 1, 2 or 4 slices, entered before memory-ready, with boot data written to part of it, and a keep exit in cycle 0. On ports 0 and 1, two reads wait behind a 64-line read of the window and two full-line writes wait behind a write whose W beats come 120 cycles after its AW. Ports 2 to 4 each issue a read and a WRAP read, and a one-beat write and a two-line write, with nothing ahead of them. Across the seeds the pairs are accepted in every cycle from -6 to +4, and every seed has queued and unqueued pairs in cycles 0 and 1. A burst accepted in cycle 0 or before must answer OKAY, a read with the boot data, and a write must be performed. A burst accepted later must answer SLVERR with zero data and change nothing. After memory-ready every window line is read back, and after a clean-and-invalidate of the whole cache DRAM must hold exactly the performed writes.
     - Concurrent accesses, Register writes, CAR
   * - ``win_car_base``
     - 6
     - ``CAR_BASE_LO`` and ``CAR_BASE_HI`` written at two points of a CAR entry, while the window is live, and during a discard exit (seeds 1 and 3) or a flush exit (seeds 2 and 4). Seeds 5 and 6 write ``CAR_BASE_LO`` in cycle 2 of a keep exit instead. Every write, also one that repeats the current value, must return PSLVERR and leave ``CAR_BASE`` as it was. While the window is live, reads of 24 lines written in it, issued right after the refused writes, must answer OKAY with their data, and reads at the refused base SLVERR. After the exit the base takes a write.
     - Registers, CAR
   * - ``win_car_exit``
     - 8
     - A discard exit (seeds 1, 3 and 5) or a flush exit (seeds 2, 4 and 6) written in cycle 0 before memory-ready, with 1, 2 or 4 slices and a window of one way (two for seed 5). The bursts are placed as in ``win_car_keep`` and accepted from cycle -4 to +2. Their lines lie in the first sets, which the exit walk reaches first, or from set 200 on. The writes of ports 0 and 1 and one write of two of ports 2 to 4 keep their W beats until the walk has ended (discard) or, as a flush walk stops once the write-back buffers are full, until at least 3,000 cycles have passed and the early lines are gone. Every burst must complete within 2,000 cycles of its handshake or of the release of its W beats, with memory still not ready and no memory traffic. One accepted in cycle 1 or later must answer SLVERR with zero data, within 200 cycles when nothing is ahead of it. One accepted in cycle 0 or before must be served when its line is still cached as it completes (seen through the backdoor), and must answer SLVERR with zero data when the line was gone before its W beats were released. The rest race the walk, and the test accepts either answer on each line. After a discard, ``STATUS.IDLE`` must be set with memory not ready. After memory-ready rises no memory read may follow, a flush must have left the window's data in DRAM at its ``MAINT_DONE``, a discard must write nothing, and after a clean-and-invalidate of the whole cache DRAM must hold exactly the performed writes. Seeds 7 and 8 (one and four slices) make a keep exit with a window line lost to a tag flip armed behind the entry walk. Reads accepted in cycles -1 and 0 that end on the lost line, and writes of it in cycles -1 and 0 (one with its W beats 3,000 cycles late), must answer SLVERR on that line and OKAY on the others.
     - Concurrent accesses, Register writes, CAR, Memory-ready
   * - ``win_car_hit_latency``
     - 4
     - A CAR window of 1, 4, 16 or 3 ways (seeds 1 to 4) with four slices, at a random base aligned to the next power of two at or above its size and a random partition, entered in keep mode with memory-ready low for the whole test. Then one read at a time of each of the twelve burst kinds of ``release_hit_latency_kinds`` on each port, with 40 idle cycles before each, all lines inside the window and no line shared between bursts. This is done once on the preset zeros and once after full-line writes of every line read. Every read must take at most 16 cycles from its AR handshake to its first R beat and answer OKAY with the data of the reference model. The manager port must offer no AR, AW or W while the reads and writes run, and the DDR model must count no memory read or write in the whole test.
     - Targets, CAR, Memory-ready
   * - ``win_stash_cfg``
     - 4
     - One radio's window (radio 0 to 2 by seed, four slices for seed 1) changed by one ``STASHr_CFG`` write: enabled, disabled, HDR_LINES 1 to 6 and 8 to 2, BUF_SIZE 2 to 4 KiB with fewer buffers, and PART. For each change, two hinted writes (whole line or one beat) of fresh lines whose class the change alters are accepted in cycles d and d+1, for d of -6, -4, -2, -1, 0, 1 and 3. This is done once with the writes queued behind a plain write whose W beats come 20 to 70 cycles late, and once with nothing ahead of them. Two reads of window lines in the same cycles, queued behind a 16-line read when the writes are, must allocate in their own partition. Each hinted line must end as the window of its handshake cycle makes it: a header line held in the window's partition, payload written once to DRAM and not held, or an ordinary line held in AWUSER's partition, with one memory read for a partial write that allocates and none otherwise. ``CNT_OCCUPANCY`` of every partition must grow by the lines expected. The partition of a single line is read through the backdoor.
     - Concurrent accesses, Register writes, Stash hint
   * - ``win_stash_base``
     - 4
     - The same for a window moved by ``STASHr_BASE_LO`` (by 512 KiB) and by ``STASHr_BASE_HI`` (up and down by 4 GiB), with its buffer size and header length drawn by seed, so that header and payload lines become ordinary and ordinary lines become header or payload.
     - Concurrent accesses, Register writes, Stash hint

The tests were last run together with ``DV_JOBS=2 DV_TESTLIST=dv/tests/testlist_window ./dv/run_tests.sh`` on a shared machine. Every burst was accepted in its planned cycle, and every run passed except the three flush seeds of ``win_car_exit``:

==================  =====  ======  ===============  ============
Test                Seeds  Result  Cycles           CPU time (s)
==================  =====  ======  ===============  ============
``win_car_keep``    1-4    pass    61,422-70,526    20-25
``win_car_base``    1-6    pass    59,031-64,048    20-24
``win_car_exit``    1, 3,  pass    63,850-74,258    21-27
                    5, 7,
                    8
``win_car_exit``    2, 4,  fail    69,254-77,588    25-26
                    6
``win_stash_cfg``   1-4    pass    38,630-40,923    12-13
``win_stash_base``  1-4    pass    28,868-30,026    9
==================  =====  ======  ===============  ============

In the flush seeds of ``win_car_exit``, 12 to 16 of the 26 bursts stay open until memory-ready rises. The flush walk stops once the write-back buffers are full, and a burst of a line that it has already removed waits instead of answering SLVERR. Other bursts of the same port wait with it, among them 64-line reads of lines that are still cached and bursts accepted in cycle 1 or later. Once memory-ready rises, each of them completes with the answer that the rule allows. The discard and keep seeds pass.

On the block before misses took memory-ready from their burst's handshake, every seed of ``win_car_exit`` failed. In the discard seeds a read queued behind the 64-line read, of a line in set 0, stayed open until memory-ready rose, and the design's assertion against memory traffic before memory-ready then fired. In the keep seeds the lost window line answered OKAY to every burst accepted in cycle 0 or before that ended on it.

On the block whose checked bursts waited two cycles for their window class, every read of ``win_car_hit_latency`` took 17 cycles when its first beat lay in the low 32 bytes of its line and 18 when it lay in the high 32 bytes, in every seed.

A CAR entry takes 37,800 to 39,800 cycles of each CAR run, and the final clean-and-invalidate of the whole cache about 19,000 cycles of every run.

On the block before each burst took its window class at its address handshake, ``win_car_keep``, ``win_stash_cfg`` and ``win_stash_base`` failed on every seed. Every queued burst accepted in cycle 0 or before was judged by the new window. Across the keep exit, every queued read and write accepted in cycle 0 or before answered SLVERR (6 of the 24 bursts in each seed), and those writes were not performed. Every queued hinted write from cycle -6 to 0 took the class of the new stash window. Of the hinted writes with nothing ahead of them, every one accepted in cycle 0 was misclassified, and so were some from cycle -5 to -1 whose pair's first write still waited for its W beats. No burst accepted in cycle 1 or later was misclassified. ``win_car_base`` passed on that block, which already refused ``CAR_BASE`` writes while CAR was live or busy. On the block before that, seeds 1 and 2 (one locked way) failed, because the writes completed without PSLVERR and ``CAR_BASE`` read back the new value, while seeds 3 and 4 passed.

Memory-ready at the handshake
-----------------------------

These tests check that memory-ready is judged per burst when its address is accepted, also for a line that is not in the cache when the slice looks it up, and two register effects. They are listed in ``dv/tests/testlist_ready``. A window line is lost from the cache by a tag flip armed during the CAR entry, so that the preset of that line is invalidated by the first lookup of its set.

.. list-table::
   :header-rows: 1
   :widths: 22 8 48 22

   * - Test
     - Seeds
     - What it checks
     - Covers
   * - ``ready_lost_line_rise``
     - 3
     - A window line lost to a tag flip in the CAR preset, memory not ready: a read, a full-line write and a partial write of it, each accepted with memory-ready rising 1 to 6 cycles after the handshake, get SLVERR with no memory traffic and no allocation.
     - Memory-ready, CAR
   * - ``ready_lost_line_exit``
     - 3
     - A read from the start of a page up to a lost window line (22 to 64 lines), accepted while memory is not ready, with a keep CAR exit 0 to 5 cycles after the handshake: the other lines answer OKAY with their data, the lost line SLVERR, and the burst completes within 2,000 cycles while memory stays not ready.
     - Memory-ready, CAR
   * - ``ready_window_fall``
     - 3
     - Reads and partial writes of a lost window line accepted with memory ready, memory-ready falling 1 to 8 cycles after the handshake and rising later: each waits and completes with OKAY and DRAM's data.
     - Memory-ready, CAR
   * - ``regs_inj_bits_pending``
     - 3
     - ``ERR_INJ_BITS`` rewritten 2 to 9 cycles after ``ERR_INJ`` is armed, each time with bits that would change the outcome. A data injection armed for two bits of one word poisons a full-line write only in that word's 16-byte slot. A tag injection lands in the install of a read miss, and the next read of the line shows the armed bits: a tag bit gives a miss and a tag error logged at the address of the flipped tag, the parity bit one logged at the line's own address, two source bits (DOUBLE) an uncorrectable meta code, and a partition bit a corrected hit with nothing logged. A tag error must be logged with ``ERR_STATUS.KIND`` 1, the slice, set and way 0 of the entry, syndrome bit 0 set for a parity error and bits 6:1 set for a meta code error, and one uncorrectable count.
     - Errors, Register writes
   * - ``maint_keep_exit``
     - 12
     - CAR live with two locked ways and eight dirty window lines in sets 128 to 464. A clean, invalidate or clean-and-invalidate is started, and a keep exit follows 2 to 6 cycles later, before the walk reaches the written lines. The scope is a range over the whole window, the CAR partition, the set and way of one written line, or the whole cache. Seeds 1 to 12 take each operation with each scope once, with 1, 2 and 4 slices. The specification does not say when a set/way command inspects its way, so its exit follows only 2 or 3 cycles after the start, and its check takes it that the inspection comes in the fifth cycle after the exit or later. At ``MAINT_DONE`` a clean or a clean-and-invalidate must have every written line of its scope in DRAM with its data, and an invalidate must have written none of them back. After an invalidate or a clean-and-invalidate, a read of each line must miss and return DRAM's data, and over the partition or the whole cache ``CNT_OCCUPANCYp`` of the scope must read zero.
     - Maintenance, CAR
   * - ``maint_exit_walk``
     - 8
     - CAR live with two locked ways and eight dirty window lines in sets 128 to 464, with ``CAR_CTRL.EXIT`` set to flush or discard. A clean, invalidate or clean-and-invalidate of the whole cache or of a range over the whole window is started, and ``CAR_CMD.EXIT`` follows 2 to 6 cycles later, so CAR is no longer live when the walk reaches the written lines. Seeds 1 to 8 take each operation with both exit modes, each mode with both scopes, and 1, 2 and 4 slices. Both commands raise the one ``MAINT_DONE`` bit and the specification does not order them, so each ``MAINT_DONE`` is given to the command that ``STATUS.MAINT_BUSY`` or ``CAR_BUSY`` then shows done, and one ``MAINT_DONE`` counts for both when they finish together. At the command's ``MAINT_DONE`` a clean or a clean-and-invalidate must have every written line in DRAM with its data, and after an invalidate or a clean-and-invalidate the backdoor must find none of them in the cache. ``STATUS.CAR_LIVE`` must read clear right after the exit. Once both are done the cache must be empty, and each window line must hold in DRAM its written data (or zeros) after a clean of it or after a flush with a clean, DRAM's old data with no write-back after a discard with an invalidate, and either of the two otherwise.
     - Maintenance, CAR

On the block whose maintenance walks took the locked ways once at their launch, every seed of ``maint_keep_exit`` and ``maint_exit_walk`` failed: at the command's ``MAINT_DONE`` none of the written lines was in DRAM after a clean, and every one was still cached after an invalidate. On the block whose slices took the injection bits from the live ``ERR_INJ_BITS``, every rewrite of ``regs_inj_bits_pending`` took the new bits, in every seed. All three pass on every seed on the current design.

On the block whose slices judged memory-ready and the live window at P3, every seed of the first three tests failed: a lost line read with memory-ready rising 1 or 2 cycles after the handshake returned OKAY with DRAM data, full-line and partial writes were acknowledged OKAY and allocated, the burst across the keep exit never returned its last line, and a read whose memory-ready fell after its handshake returned SLVERR. With line requests carrying their burst's memory-ready, all three pass on every seed.

CAR entry while memory-ready rises
----------------------------------

These tests check which dirty copies a CAR entry writes back when memory-ready rises during the entry. They are listed in ``dv/tests/testlist_entry_ready``. Each run enters CAR with memory-ready low, writes sixteen whole window lines in sets 66 to 486 (each answered OKAY), and makes a keep exit, so that every line of the window becomes an ordinary dirty line. With the ports quiet, ``CAR_CMD.ENTER`` is written again 20 cycles after the exit, and its access cycle is cycle 0. The entry walks the sets in order and takes about 38,000 cycles, so it reaches set 64 more than 2,000 cycles after the start, and every line in sets 64 to 511 is removed or evicted long after memory-ready rises in cycle 10. A line in sets 0 to 63 may be written back or discarded.

.. list-table::
   :header-rows: 1
   :widths: 22 8 48 22

   * - Test
     - Seeds
     - What it checks
     - Covers
   * - ``entry_ready_rise``
     - 6
     - Seeds 1 to 4 enter again at the same base, with four slices and one way (``CAR_BASE`` 0x3_0162_0000, partition 0, the lowest written line 0x3_0162_1080 in set 66), four slices and three ways, two slices and one way, and two slices and two ways. Seeds 5 and 6 (four slices and one way, two slices and two ways) enter again at a new base, so that the old window's lines lie in the ways that the entry locks and are evicted rather than removed as window lines. Memory-ready rises in cycle 10. After ``MAINT_DONE`` and 2,000 quiet cycles, every line of the old window in sets 64 to 511, written or preset, must have been written exactly once on the manager port with every strobe set and must hold its dirty copy in DRAM. A line in sets 0 to 63 must be written once with its dirty copy or not at all. No other line may be written and nothing may be read. Each window must read zeros after its entry with no memory read, seeds 5 and 6 then read the old window from DRAM against the reference model, and the block must end idle with no assertion fired.
     - CAR, memory-ready
   * - ``entry_ready_low``
     - 2
     - The control of seeds 1 and 4 of ``entry_ready_rise`` with memory-ready low through the second entry. The manager port must carry nothing, DRAM must hold its old data for every window line, and the window must read zeros. Memory-ready then rises, and in the next 2,000 cycles nothing may be written.
     - CAR, memory-ready

The specification does not say whether a dirty line that an entry evicts from the locked ways while memory is not ready is written back later or discarded, so no control moves the base.

On the design whose CAR entry took memory-ready once, at its start, every seed of ``entry_ready_rise`` failed. ``MAINT_DONE`` came 38,712 to 42,438 cycles after cycle 0, and the manager port carried no write, so DRAM held none of the sixteen lines, and seeds 5 and 6 read DRAM's old data from the old window. ``entry_ready_low`` passed there. With the entry taking memory-ready at each line's decision, both tests pass on every seed. Every line of the window was written back, sets 0 to 63 included, the written lines from cycle 2,616 to 21,916, and every write-back had its B when ``MAINT_DONE`` was raised, 39,360 to 44,346 cycles after cycle 0. A run takes 82,600 to 99,006 cycles and 55 to 69 s of CPU.

Random run of every feature
---------------------------

``mix_rand`` is one random run in which every feature of the block is in use at once, so that features which the other tests exercise apart meet in the same slices. It is listed in ``dv/tests/testlist_mix``. A run has two or three segments (two in seed 1). Each segment starts with a reset, which for every segment after the first lands in mid-traffic, with a memory read error just logged and sometimes in a maintenance walk, and each has its own slice count (4, 2 or 1), policy and probe mode. Two accesses are offered in the first cycle after every reset and must be accepted within 600 cycles. Retention is on throughout.

Within a segment the five ports keep 2 to 12 requests open each, with IDs mostly from 0 to 7 so that same-ID order is exercised. They draw from three overflowing hot sets in every enabled slice (24 lines each), four pages of bursts (one above 4 GiB), the radios' ring windows and the CAR window. Every burst kind is used: whole-line, partial, narrow, FIXED and zero-strobe writes, INCR bursts of up to 64 beats over several lines, WRAP bursts that visit their first line twice, and FIXED, WRAP and narrow reads. Each 4 KiB page has a fixed partition that every access to it uses, so the stored partition of every line is known and a partition command has a known scope. Between events the traffic runs for 300 to 1,000 cycles. The events come in random order:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Feature
     - What the run does
   * - Set cooperation
     - CTRL switches between serial and parallel probes and between SRRIP and tree-PLRU. SC_CFG is rewritten with ALPHA from 0 to 63 and an SCT_LIMIT of 0 to 4 other than the one in force, so the limit changes at every write. In a tight phase of 3,000 to 6,000 cycles in every segment, nine in ten accesses go to 40 lines of two sets of one slice, with masks of two to four ways, parallel probes, and write-backs slowed by 70% AW and W back-pressure and B after 200 to 400 cycles until the write-back buffers fill, so that retained copies in the few destination sets are displaced, and wait to be read out, while their lines are wanted again.
   * - Partition masks
     - The masks of all eight partitions are rewritten to one, two, eight or random ways. Once in each run a partition's mask shrinks to one way when 32 memory reads are open, most of them misses of that partition in the hot sets, and the misses go on between two audits, so that the second audit sees the partition's new lines in that way only. The memory latency is 400 cycles while the test waits for the misses. If 32 reads are not open within 4,000 cycles, the wait is repeated once on fresh lines with the memory's AR, AW and W back-pressure off and B at its default delay. A shrink with fewer than 32 reads open fails the run.
   * - Stash
     - Three windows of random geometry (buffers of 2 to 16 KiB, 1 to 8 header lines, 1 to 8 buffers), each sometimes disabled. The radios send hinted header writes, partial and whole, and hinted payload writes of one to four lines, some into another radio's window or into the buffer past the last.
   * - Cache-as-RAM
     - In one segment the cache is enabled with memory-ready low, CAR is entered with 1 to 3 ways, and boot traffic runs inside the window while accesses outside it are refused and memory sees no transfer. Memory-ready then rises, and later the window is left in keep, flush or discard mode (by seed) while the radios stream into it.
   * - Maintenance
     - Every scope (range, partition, set/way, all) and every operation (clean, invalidate, clean-and-invalidate) at least once in each run, and one or two more range commands. A range covers up to 160 lines of the burst pages or a few dozen lines around a hot line, so that the walker visits the hot line's set and its destinations and not all 512 sets. Seed 1 leaves the command over the whole cache to its final clean.
   * - Injected errors
     - A double error in the check bits of a word of a dirty line, home or retained, stored by a partial write hit. A double error in a line installed clean by a read miss. A single error anywhere in a word. A flipped tag bit, tag parity bit, pair of meta bits or single meta bit in a line installed into a known free way.
   * - Memory errors
     - One to three lines answer reads with SLVERR on one or both beats for 300 to 1,800 cycles.
   * - Memory
     - Latency of 60 or 400 cycles or a random range between them, AR, AW and W back-pressure (up to 74% on AW and W), interleaved R beats, B after 60 to 300 cycles, and in some segments a controller that takes an address only after its data.

The reference model checks every response. Where the specification leaves an outcome free, the test narrows it as follows:

- A read of a poisoned word must get SLVERR on each beat whose bytes overlap the word, and OKAY with the line's data on every other beat. A narrow beat beside the word in the same 16 bytes may get either. SLVERR is no longer required once a write covering the whole word has been issued, a clean has written the line back or an invalidate over the line has started. A read issued after the line's write-back by an eviction, after the B of a write that covered the whole word in one beat, or after an invalidate of the line has finished must get OKAY.
- A read of a line whose memory read may have failed (the DDR model answered the line with an error up to 1,500 cycles before the read) may get SLVERR on that line's beats.
- Each injection is made at a quiet point, on a line and way that the test chose through the backdoor, and is checked there: the SLVERR beat, the log (kind, slice, set, way, address, and for a tag error the address formed from the stored tag and the parity bit of the syndrome), the counts, the interrupt, and whether the line is fetched again. A dirty line with a tag error loses its data, so the model takes DRAM's copy.
- An invalidate keeps its scope quiet from its start, or only read for the whole cache. At ``MAINT_DONE`` DRAM holds either the value it had at the start or the cached one, and no line of the scope that was not read during the command may stay. A clean must have every write acknowledged before its start in DRAM at ``MAINT_DONE``. A set/way command keeps its slice quiet, so that the way holds the chosen line when the walker inspects it.
- Window writes finish before a discard exit, and the window is only read until ``MAINT_DONE``. A read during the exit may get the window's data or DRAM's.

Wherever the block is idle between events, the test audits it. The end-of-test audit of the slices runs first. Then every line installed since the previous audit must sit in a way that its partition's mask held at some time since then (CAR presets excepted), each ``CNT_OCCUPANCYp`` must match the lines held, and no payload line that only its own radio's hinted payload writes have touched may be cached. The run ends with a clean of the whole cache with the ports quiet, after which DRAM must hold every byte written and no line may be dirty, and with the audit. Even seeds then also clean and invalidate the whole cache.

A run that misses any of the following has lost its aim and fails, with a fault that names what is missing:

- lines retained and retained copies hit with serial probes and with parallel probes (``CNT_RET_INSERTS`` and ``CNT_RET_HITS``, read at every change of ``CTRL`` and added to the mode in force), and ``SCT_LIMIT`` changed between two nonzero values while ALPHA was not zero (the lines retained under each limit are reported, not checked, because a lower limit whose slots already hold pointers may retain nothing for a while);
- a mask shrunk to one way with at least 32 memory reads open;
- a hinted write inside its radio's window;
- CAR boot traffic in the window, accesses refused outside it, and one exit;
- a command of every scope and of every operation that reached ``MAINT_DONE`` (the final clean counts for the whole cache);
- each of the four injections (dirty line, clean line, single error, tag entry);
- a read beat answered SLVERR after a memory read error;
- memory latencies of 60 and of 400 cycles;
- a reset in mid-traffic.

Every seed resets for 8 cycles at power-up and for 2 to 8 cycles in mid-traffic, unless ``+first_reset`` or ``+mid_reset`` gives the length. Seed 9 resets for one cycle at power-up, below the three cycles that the specification asks for after power-up, and seed 13 for one cycle in mid-traffic. One cycle is not drawn at random, so seed 13 keeps the case of a one-cycle reset while the error log holds an error.

The last run of the list was made on the registered slice boundary, two runs at a time on a shared machine of eight cores with a load average of about 20. Twelve seeds passed and seed 13 failed on the error log's assertions, which were then corrected (below). Seeds 8 and 10 are from a rerun after the two test changes described below, and the other seeds ran the same code up to those changes, which do not alter a run that neither hangs nor misses its aim. The times are wall and CPU seconds of the Verilator build without coverage. In the coverage build seed 1 ran the same 138,316 cycles in 456 seconds, 278 of them CPU, alone on the same machine, and the other seeds were not timed there.

====  ========  ==========  ============  =======  ======  ======  ======
Seed  Segments  Slices      CAR exit      Cycles   Wall s  CPU s   Result
====  ========  ==========  ============  =======  ======  ======  ======
1     2         2, 1        keep          138,316  307     132     pass
2     3         1, 4, 2     flush         199,796  434     186     pass
3     3         4, 2, 1     discard       185,420  456     180     pass
4     2         2, 1        keep          182,064  453     181     pass
5     2         1, 4        flush         164,107  389     155     pass
6     3         4, 2, 1     discard       201,834  474     185     pass
7     2         2, 1        keep          167,461  442     162     pass
8     2         1, 4        flush         218,055  512     224     pass
10    2         2, 1        keep          182,052  461     183     pass
11    3         1, 4, 2     flush         175,500  420     167     pass
12    3         4, 2, 1     discard       198,686  443     185     pass
9     2         4, 2        discard       165,099  306     128     pass
13    2         2, 1        keep          64,838   81      51      fail
====  ========  ==========  ============  =======  ======  ======  ======

Every seed takes longer than the two minutes that one CI run should take, at about 0.9 to 1.0 ms of CPU a cycle on that machine, and the coverage build takes about twice the CPU time. About 100,000 cycles of each run are set by the block's walks: the CAR entry takes 37,800 to 39,800 cycles with the ports quiet, and a walk over every set (a partition or whole-cache command, the final clean, and the clean-and-invalidate of even seeds) about 19,000 each. Shortening a run further means leaving one of those features to another seed.

Seed 13 stops at cycle 64,837, the first edge after its one-cycle reset in mid-traffic has passed the units, when the error log holds VALID 1, KIND 2 and one uncorrectable error from the memory read error that the test leaves in flight: ``a_ue_count_grows``, ``a_ue_count_exact`` and ``a_valid_cleared_only_by_write`` of the error log fail. With a random reset of one cycle, seed 1 stopped the same way at cycle 65,040. Seed 9, whose one-cycle power-up reset is below the specification's minimum, passes. The three assertions compared a count or flag with its value in a cycle that was in reset. They now start after a cycle out of reset, and seed 13 passes, run alone on the corrected RTL.

In the first run after the tight phase came onto the registered boundary, seeds 2, 3 and 6 failed the audit, which reported lines in slice 1 or 2 that hash to slice 3. The backdoor kept a stale registration when a slice's captured number started from another slice's value, and read that slice's tags as another's. It now selects each slice by the number that its instance registered last. Seed 8 was stopped by the hang check 20,644 cycles into a flush exit of 4,096 window lines (four slices, two ways) under 72% W back-pressure, with every port waiting. The check now allows, during a flush exit, the time that memory takes to accept the window's write-backs at its current back-pressure, and in the rerun the exit took 34,438 cycles and the seed passed. Seed 10 drew ALPHA 0 with the only lower limit it used and retained no line under it, so the aim now asks for a change of limit with ALPHA not zero.

On the design before the registered slice boundary, the run was also tried on mutant M61 of ``dv/mutants/mutants.tsv``, in which the victim read-outs drop out of the hazard compare, the cause of the stale fill that the slice testbench found. Seed 3 failed on the slice's assertion ``a_alloc_no_write_back`` 1,100 cycles into its first tight phase, and seeds 1 and 4 passed. On a copy without that assertion as well, seeds 1, 3 and 4 passed: the miss took its MSHR during the read-out, but no stale data reached a port or DRAM in those runs, so at the top level the assertion is what finds this fault. This was not repeated on the current design.

Maintenance walks and counter limits
------------------------------------

These tests give a partition command, a set/way command, the saturation of ``ERR_COUNT`` and a hit count past 16 bits short runs of their own, so that the CI tier need not take them from the long random, CAR and saturation runs, which run in ``make regress``. They are listed in ``dv/tests/testlist_walks``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 48 22

   * - Test
     - Seeds
     - What it checks
     - Covers
   * - ``walk_part_setway``
     - 3
     - One slice. 24 lines in consecutive sets belong alternately to a target partition (2 to 4) and to partition 6, and two of every four are written. Three lines of partition 6 sit in one set, two of them written. A set/way command is given on the way of one written line of that set, then a command on the target partition, both with the seed's operation (seed 1 invalidate, seed 2 clean, seed 3 clean-and-invalidate). At each ``MAINT_DONE`` a clean must have the scope's written lines in DRAM with their data, and an invalidate must have written nothing back. A clean writes each written line of its scope back once and no other line. Reads of every line afterwards must miss on the dropped lines and hit on the others, and both partitions' ``CNT_OCCUPANCYp`` must follow each step. Small range clean-and-invalidates then leave every occupancy counter at zero and every written byte in DRAM.
     - Maintenance, counters
   * - ``walk_count_limits``
     - 2
     - Four slices. Two corrected words are planted in one line of each slice, and one-beat reads of those words from all five ports then run beside whole-line write hits, until ``CNT_HITS0`` is past 16 bits and the corrected count has saturated. After every 1,500 reads ``ERR_COUNT`` must read min(2 x reads, 0xFFFF) corrected errors and no uncorrectable one, and ``CNT_HITS0`` the reads and writes so far. At the end ``CNT_MISSES0`` must be zero, nothing may be logged, and ``IRQ_STATUS.ERR`` and ``o_irq_err`` must be clear. A write of ``ERR_COUNT`` clears the saturated count, and after a final clean of every line DRAM must hold every written byte.
     - Errors, counters

Read hits against the response crossbar
---------------------------------------

``probe_hit_xbar`` (``dv/tests/testlist_probe``, seeds 1 to 5 for ports 0 to 4) times read hits of the twelve burst kinds of the latency tests with four slices, alone and beside one other read: another slice's read on the same port 1 to 4 cycles earlier, and a line read of another slice or of the same slice on another port, 3 cycles before to 3 cycles after. A hit counts as unloaded when no other burst is open from its AR handshake to its first R beat, and only such hits are held to 16 cycles. In the last run unloaded hits took 15 or 16 cycles on every port. A hit behind another slice's read on the same port took up to 19 cycles, and one behind a line read of its own slice on another port up to 18. Reads of other slices on other ports added no cycle.

Unit testbenches
----------------

Four units have testbenches of their own, run by ``make test`` through ``dv/*/run.sh``: the slice pipeline (``dv/slice``, four-state in the simulator), the set-cooperation modules (``dv/sc``, against an independent model of the sweep, thresholds, the decision steps and a scoreboard of the queue's passes), the MSHR file (``dv/mshr``: probing, probe results, forwarding with and without a read outstanding, fill errors) and the set walker with its controller (``dv/walker``, against a behavioural stand-in of the slice that checks the scope, holds, preset addresses, drains and status). Each folder's README describes its stimulus and checks.

The walker testbench also checks when a maintenance walk repeats its pass across a CAR exit. A walk must repeat its pass exactly when a way that the pass passed over as skipped is open at the end of the pass. Seeds 10 to 19 give the exit during a maintenance command, and seeds 18 and 19 (``+exit_first=1``) give it as soon as a walker holds its first way, so that it reaches the walkers in the first set of the walk. Seeds 20 to 23 (``+ready_rise``) start a CAR entry with memory-ready low and raise it when slice 0's entry walk first holds a way of a chosen set. The testbench expects a write-back of every dirty line decided while memory-ready is high and none before, and accepts either within 4 cycles of the rise. Each seed must decide dirty lines before the rise, and dirty window lines and dirty lines of the locked ways after it.

Requirements trace
------------------

Each feature, figure and rule of the customer's requirements that a user of the block relies on is listed below with the test (and its seeds) or the make target that checks it. Tests named ``release_*`` are in ``dv/tests/testlist_release`` and were written for rules that no test checked, or checked only through the data. The end-of-test audit, the port and DDR models and the reference model run in every top-level test, so a rule that they check is traced to them.

.. list-table::
   :header-rows: 1
   :widths: 28 26 46

   * - Requirement
     - Test or target
     - What it checks
   * - 2 MiB, four slices of 512 sets by 16 ways, 64-byte lines
     - ``slice_capacity``, end-of-test audit
     - 16 lines of one slice and set stay and a 17th evicts, with 1, 2 and 4 slices. Every valid line sits in the slice the hash gives.
   * - Memory-side cache, one memory image for every port
     - reference model, ``rand_s4``, ``b_then_read``
     - Every read's bytes against the legal values of the ordering rules. Reads in the cycle after a B see the write.
   * - Enabled slices 1, 2 or 4, set while disabled, empty and idle
     - ``rand_s1``, ``rand_s2``, ``slice_change``, ``status_idle``
     - Traffic with each slice count. A slice-count change is refused unless disabled, empty and idle.
   * - Eight partition masks of 1 to 16 ways, overlapping, changed under traffic
     - ``way_alloc``, ``masks_under_traffic``, ``mask_churn``, ``review_mask_install``, ``regs``
     - Victims per access against the set model. A zero mask is refused. A mask change applies to installs whose tag write follows it.
   * - Lines in ways removed from a mask stay hittable until replaced
     - ``stress_mask_shrink``, ``sc_mask_shrink``
     - Lines left outside a shrunk mask hit. New lines use the one remaining way.
   * - Five AXI4 ports, 128-bit data, 6-bit ID
     - port model, ``rand_s4``, ``directed_enabled``
     - Handshake stability, RLAST, per-ID matching of R and B, every burst kind one at a time.
   * - 40-bit addresses
     - ``release_high_address`` seed 1
     - Lines that differ only in PA[39:32] are distinct lines in the slice the hash gives. A range clean-and-invalidate of a 64 KiB block at PA[39:32] = 0x80 writes back and drops only the lines of that block. A fill error above 4 GiB logs PA[39:32]. Random bursts in the last 64 KiB below 2^40.
   * - INCR 1 to 256 beats, WRAP 2 to 16, FIXED 1 to 16, sizes of 1 to 16 bytes, unaligned
     - ``rand_long``, ``big_bursts``, ``id_order_hot``, ``dr1_fixed_writes``
     - Data of every beat through the reference model.
   * - A write covering a whole line allocates without a memory read
     - ``directed_enabled``, ``release_full_lines`` seed 1
     - Narrow, unaligned, WRAP and multi-line writes that cover whole lines read nothing. One clear strobe, a FIXED burst or half a line reads once. One home miss per line touched.
   * - 32 reads and 32 writes outstanding per port
     - ``mshr_exhaust``
     - 32 one-line reads accepted per port. The write tracker holds 32 bursts.
   * - Same-ID order across slices, bursts never interleave
     - ``same_id_order``, ``id_order_hot``, ``resp_order``, port model
     - R and B order per ID against the AR and AW order.
   * - Same-ID order of bursts refused for memory-ready
     - ``release_refused_order`` seeds 1 and 2
     - Refused reads and writes of one ID behind a miss that waits for memory-ready to rise again, and between hits of a live CAR window before memory-ready.
   * - Partition on AxUSER[2:0]
     - ``way_alloc``, ``counters``
     - Allocation and counters by partition. Hits never depend on the partition.
   * - Stash hint on AWUSER[3], radio ports only
     - ``stash_classify``, ``release_stash_edges`` seed 1
     - Hinted writes on ports 0 and 4 and unhinted writes on radio ports are ordinary.
   * - Manager port: one-line transfers, 128 reads outstanding
     - DDR model, ``all_slices_full``
     - AxLEN 1, AxSIZE 5, aligned lines, ID reuse. 128 reads open at once.
   * - Manager port: no read of a line whose write awaits B, one write per line
     - DDR model, ``wbb_pressure``, ``wr9_parked_read``
     - Checked at every offer and handshake.
   * - APB4: PREADY in the first access cycle, PSLVERR rules, PSTRB
     - APB model, ``regs``, ``regs_rules``, ``regs_commands``
     - Unmapped, illegal and partial-strobe writes refused and changing nothing.
   * - Error and maintenance-done interrupts, level, enabled per bit
     - ``irq_sticky``, ``release_disabled_hits`` seed 1
     - Both outputs follow status and enable. Clearing one bit leaves the other. ``o_irq_maint`` stays low while ``IRQ_ENABLE.MAINT_DONE`` is clear.
   * - Memory-ready input
     - ``mem_not_ready``, ``mem_ready_fall``, ``mem_ready_toggle``, ``mem_ready_pending``, ``release_not_ready`` seed 1
     - SLVERR and no memory traffic while low. Accepted bursts wait when it falls. Offered transfers stay offered. Refused hits, misses and writes change no line and no counter. A burst accepted while low stays refused after it rises.
   * - DDR latency from 60 to 400 cycles
     - ``rand_stress_s4``, ``all_full``, ``wbb_pressure``
     - Random latency over the whole range.
   * - Pressure counters 0 to 15, +1 on a miss, -1 on a hit
     - ``sc_one_slice``, ``dv/sc``
     - Pressure of every touched set through the backdoor against the state model.
   * - Thresholds from ALPHA in 1/64 steps, scanner of 8 counters a cycle
     - ``sc_one_slice``, ``sc_cfg_traffic``, ``dv/sc``
     - Retention decisions against the model. Sweep timing and registered values in the unit testbench.
   * - SCT of up to 4 pointers, limit 0 to 4, five-step decision
     - ``sc_one_slice``, ``sc_limit_drain``, ``sc_dest_full``, ``dv/sc``
     - Slot, destination and way of each retention. Slots above the limit drain.
   * - Burst splitting, slice hash for 1, 2 and 4 slices
     - end-of-test audit, ``slice_capacity``, ``release_high_address`` seed 1
     - The slice of every valid line against the testbench's own hash, PA[39:32] included.
   * - Hazard CAM and replay queue
     - ``one_line``, ``rd_wr_same_line``, ``review_rd_wr``, ``stress_replay_storm``
     - Requests meeting on one line. One memory read per line. No lost write.
   * - 32 MSHRs per slice, merges of reads and partial writes
     - ``mshr_exhaust``, ``all_full``
     - 32 misses open in a slice, never more. Merges beyond the target limit.
   * - SRRIP or tree-PLRU at run time
     - ``way_alloc``, ``rand_plru``
     - Victim of every access against the set model, with policy switches.
   * - Per-partition occupancy, hit and miss counters
     - ``counters``, ``cnt_no_allocate``, ``release_stash_edges`` seed 1
     - Every counter after each wave against a model of cached lines.
   * - Pointer counts, freed at zero, count zero as a retention picks it (C1)
     - ``sc_zero_pick``, end-of-test audit
     - Counts equal the retained lines of each pointer. A pointer freed one or two cycles before its source's retention picks the same destination leaves both SCT rows as the state model gives them.
   * - Two-entry retention queue, no cascading, dirty retained line of a third set displaced (C2)
     - ``sc_dr11``, ``sc_third_set``, ``stress_retention_churn``, ``dv/sc``
     - The displaced line is evicted and written back, never retained.
   * - Serial or parallel probes
     - ``sc_rand``, ``sc_one_slice``, ``sc_perf_probe``
     - Both modes. Memory reads per access.
   * - Retained lines keep source and partition, stay in the mask, never in locked ways
     - end-of-test audit, ``stress_maint_mix``, ``car_retained_copy``, ``release_car_retention`` seed 1
     - Tag fields through the backdoor. Locked ways hold only window lines while CAR is live. A line of a mask of ways 0 to 2 with ways 0 and 1 locked is retained in way 2. A dirty victim whose mask holds only locked ways is written back, not retained, and its pointer is freed.
   * - (72,64) SECDED, tag parity, poisoning, error log
     - ``ecc_data``, ``ecc_tag``, ``err_burst_counts``, ``err_dirty_keep``, ``err_clean_reread``, ``err_same_cycle``
     - SLVERR beats, log fields, counts, poisoned write-backs.
   * - Double-bit error in a dirty retained line (C5)
     - ``sc_poison``, ``err_retained``
     - The line stays, answers SLVERR and is written back poisoned.
   * - Write-back buffer of 8, read-after-write-back order
     - ``wbb_pressure``, ``all_full``, DDR model
     - Dirty evictions faster than memory takes them. DRAM after eviction.
   * - Stash windows: buffers of 2 to 16 KiB, headers of 64 to 512 bytes, up to 2,047 buffers
     - ``stash_classify``, ``release_stash_edges`` seed 1
     - Header and payload lines at every buffer and header boundary, the last buffer, the lines just outside, a base above 4 GiB, a disabled window.
   * - Header lines allocate in the window's partition, payload bypasses, partial headers merge with the fill
     - ``stash_classify``, ``release_stash_edges`` seed 1
     - Memory reads and writes and counters per write. Payload in DRAM. Payload and header write hits in place.
   * - Payload writes racing a fill or a write-back of their line, a header line whose fill fails
     - ``sc_na_probe``, ``release_payload_races`` seed 1
     - A payload write from 6 cycles before to 30 after a read miss of its line, and from 40 to 100 cycles after the read whose fill evicts its dirty line. Later reads and DRAM hold the payload. A partial header line whose fill fails answers OKAY, reaches DRAM and installs nothing.
   * - CAR: 1 to 16 locked ways, aligned window, zeroed preset
     - ``car_boot``, ``car_retained_copy``, ``release_car_edges`` seeds 1 to 3
     - Windows of 1, 2, 3, 4, 5 and 16 ways, 5 of them in two slices. A base aligned to half the next power of two is refused. Occupancy of the window.
   * - CAR entry writes back dirty window lines and locked ways when memory is ready, discards them otherwise
     - ``car_entry_cached``, ``entry_ready_rise`` seeds 1 to 6, ``entry_ready_low`` seeds 1 and 2
     - DRAM and the manager port's writes after the entry, with memory-ready high from the start, rising in cycle 10 of the entry, or low throughout.
   * - CAR: SLVERR and no memory traffic outside the window before memory-ready
     - ``car_boot``, ``car_lost_line``, ``release_car_edges`` seeds 1 to 3
     - The first and last window lines answer, the lines just below, just past and at the end of the aligned block get SLVERR. Window traffic, stash header and payload writes included, never reaches memory, before or after memory-ready.
   * - CAR: no allocation when a mask holds only locked ways
     - ``cnt_no_allocate``, ``release_car_edges`` seeds 1 to 3
     - Reads and writes take the no-allocate path and count nothing.
   * - CAR exit keep, flush or discard under traffic, keep while the radios stream (C3)
     - ``car_boot``, ``car_exit_keep_stream``, ``stress_maint_mix``, ``release_car_edges`` seeds 1 to 3
     - DRAM after flush. Either copy during discard. A keep exit unlocks the ways for the next burst.
   * - Clean and invalidate by range, partition, set/way and all
     - ``maint_directed``, ``maint_scopes``, ``stress_maint_mix``, ``maint_setway_displace``, ``walk_part_setway``
     - DRAM and absent lines at ``MAINT_DONE`` against the done guarantee.
   * - Partition maintenance reaches retained copies, which keep their partition
     - ``release_part_maint_retained`` seeds 1 and 2
     - A clean-and-invalidate or invalidate of one partition removes its home and retained copies, frees their pointers, writes back exactly its dirty lines, and leaves another partition's retained copies in place.
   * - Maintenance beside stash traffic
     - ``release_stash_maint`` seeds 1 and 2
     - A clean-and-invalidate of the windows' partition or of the first buffers' range while the radios fill later buffers. At ``MAINT_DONE`` the header lines written before the start are in DRAM and no longer cached.
   * - Maintenance skips the locked ways while CAR is live
     - ``regs_commands``, ``stress_maint_mix``, ``release_car_maint`` seed 1
     - A whole-cache clean-and-invalidate and a range clean with memory ready. A set/way invalidate of a locked way, range invalidates inside the window and an invalidate of the CAR partition before memory-ready, and a range clean-and-invalidate inside the window after it, each leaving every written window line with its data and no memory traffic.
   * - Disabled cache: no allocation, cached lines still hit and are written back by maintenance
     - ``directed_disabled``, ``hot_set``, ``release_disabled_hits`` seed 1
     - No memory read for a cached line, two for two reads of an absent one, counters, one write-back per dirty line.
   * - Registers and reset values
     - ``regs``, ``regs_rules``, ``release_reset_registers`` seeds 1 to 3
     - Every register at its reset value after power-up, and after a reset under traffic with every register changed, CAR live (seed 2) or a CAR entry running (seed 3), an error logged and both interrupt bits set. Afterwards way 0 is unlocked and the old window is plain memory.
   * - Unloaded read hit at most 16 cycles
     - ``perf_hit_latency``, ``sc_perf_hit_latency``, ``resp_order``, ``release_hit_latency_kinds`` seed 1
     - AR accepted to first R beat, for one-line reads on port 0, and for narrow, unaligned, WRAP, FIXED and two-line reads on every port. Fails: see ``dv/FAILURES.md``.
   * - Each serial probe at most 3 cycles
     - ``sc_perf_probe``
     - Misses and secondary hits through 0 to 4 probes.
   * - Five ports of read hits receive 90% of their R beats
     - ``perf_hit_bandwidth``, ``sc_perf_hit_bandwidth``, ``release_hit_bandwidth_unaligned`` seed 1
     - Worst port over 4,000 cycles, for line reads. The same reads at 16-byte aligned addresses are reported only.
   * - Two ports of streaming misses keep memory R 85% busy at 150 cycles
     - ``perf_miss_stream``, ``sc_perf_miss_stream``
     - Memory R channel over 6,000 cycles.
   * - Miss count of a skewed ring-buffer trace, retention on and off
     - ``sc_ring_trace``
     - A report, not a pass criterion.
   * - Invariant: one copy per slice, retained copies reachable with exact counts
     - end-of-test audit, ``car_retained_copy``
     - Every idle block at the end of every test. Every cycle of a CAR entry.
   * - Invariant: every request answered once, same-ID order
     - port model, hang check, ``stress_replay_storm``
     - An open transaction after 20,000 cycles is a hang.
   * - Invariant: no allocation outside the mask or in a locked way, no memory traffic while memory-ready is low
     - end-of-test audit, DDR model
     - Every test.
   * - Mask shrinks to one way with 32 misses pending (C4)
     - ``mask_shrink_pending``, ``sc_mask_shrink``, ``stress_mask_shrink``
     - Every write survives. Later lines use the one way.
   * - Reset under traffic, access in the first cycle after reset
     - ``reset_mid_traffic``, ``reset_random``, ``reset_in_init``, ``sc_reset_traffic``, ``release_reset_registers``, ``br2_reset_traffic``
     - Accepted in the first ready cycle. APB read and written in the first cycle after reset. No ready before ``STATUS.INIT_DONE`` and no stale write in DRAM after a reset.
   * - Zero-strobe lines, writes to a line whose fill failed
     - ``zero_strobe``, ``mem_error_fill``, ``mem_error_many``
     - No traffic for zero strobes. Failed fills answer SLVERR and the written bytes reach DRAM.

The release tests were last run together with ``DV_TESTLIST=dv/tests/testlist_release DV_JOBS=2 ./dv/run_tests.sh`` on a shared machine with a load average of 16 to 19, and took 941 seconds of test time in all. Every test that enters CAR spends 39,000 to 51,000 cycles in the entry walk. ``release_car_edges`` was run again on its own after its stash writes were added, and its cycle counts are from that run.

===================================  ====  ==========================  ======  =============
Test                                 Seed  Result                      Cycles  Wall time (s)
===================================  ====  ==========================  ======  =============
``release_high_address``             1     pass                        20,778  26
``release_reset_registers``          1     pass                        4,089   6
``release_reset_registers``          2     pass                        42,749  50
``release_reset_registers``          3     pass                        6,935   10
``release_car_edges``                1     pass                        41,660  65
``release_car_edges``                2     pass                        53,496  81
``release_car_edges``                3     pass                        43,486  78
``release_stash_edges``              1     pass                        5,804   15
``release_disabled_hits``            1     pass                        5,089   10
``release_not_ready``                1     pass                        3,540   8
``release_full_lines``               1     pass                        2,683   5
``release_part_maint_retained``      1     pass                        24,317  70
``release_part_maint_retained``      2     pass                        24,299  61
``release_car_maint``                1     pass                        57,668  130
``release_hit_latency_kinds``        1     fails (``dv/FAILURES.md``)  4,766   17
``release_refused_order``            1     pass                        1,431   5
``release_refused_order``            2     pass                        38,511  82
``release_payload_races``            1     pass                        9,584   14
``release_car_retention``            1     pass                        45,066  88
``release_hit_bandwidth_unaligned``  1     pass (a report)             19,977  44
``release_stash_maint``              1     pass                        22,387  45
``release_stash_maint``              2     pass                        22,376  31
===================================  ====  ==========================  ======  =============

Two rules have no top-level test. Event counters wrap at 32 bits, and a test would need more than 4 x 10^9 counted accesses. ``PPROT`` is ignored, but the APB model always drives it to zero, so a test needs a change of the model. Some requirements describe structure or timing that the ports do not show. The 600 MHz clock is checked by ``make synth`` and ``make pnr``, and the two-cycle tag lookup, the scanner of 8 counters a cycle and the two-entry retention queue are checked by the unit testbenches (``dv/slice``, ``dv/sc``). At the top level they show only through the latency targets and the retention decisions.

Limits of the specification found by the trace:

- A keep exit sets ``STATUS.CAR_BUSY`` for a few cycles (``release_car_edges`` reports 4 cycles after the start of the EXIT write) and raises no ``MAINT_DONE``. ``CAR_CTRL`` writes are illegal while CAR_BUSY is set. The specification says that the locks are released at once, but not whether a keep exit shows CAR_BUSY, so you should poll it before you rewrite ``CAR_CTRL``.
- How many line requests a FIXED burst makes, and a WRAP burst that visits its first line twice, is not specified, and the hit and miss counters count line requests. ``release_full_lines`` reports a FIXED write of 4 beats to one absent line as 4 home misses, and a WRAP write of 16 beats that writes every byte of its first line in two visits as 5 home misses for 4 lines, with one memory read of that first line.
- The bandwidth target names random 64-byte read hits but not their alignment. Line-aligned reads meet it (``perf_hit_bandwidth``), but when each read starts at a random 16-byte offset, so that three in four span two lines, the worst port receives 54.8% of its R beats (``release_hit_bandwidth_unaligned``).
- ``ERR_INJ`` takes an arming for a slice that is not enabled, which then never fires. The specification gives no rule for it.
- With the cache disabled, a write to a cached line is covered both by "every write goes to DRAM" and by "lines already cached still hit". ``release_disabled_hits`` accepts either and checks the data. In the last run every such write was performed in the cache.
- A burst accepted while memory is not ready that straddles the edge of the live CAR window is not covered by the specification, and the reference model accepts either response.
