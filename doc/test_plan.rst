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
                  W, R and B back-pressure, W beats ahead of their AW, handshake
                  stability and RLAST checks, per-ID matching of R and B
APB BFM           APB4 requester; checks that PREADY is high in the first access
                  cycle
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

A test that fails is listed with a one-line reason in ``dv/tests/known_failures.txt`` and described in ``dv/FAILURES.md``; it stays in the test list. The whole list takes about 250 CPU seconds after the build, about two and a half minutes on two cores.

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

The coverage run must see each of these at least once. Each is read from the design's own signals in the testbench or from a cover property.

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

Planned tests
-------------

These features are not built yet. Their tests are planned as follows and join the test list with the feature.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Test
     - Case and expected outcome
     - Covers
   * - ``sc_one_slice``
     - Directed single-port accesses checked against the one-slice state model: pressure, thresholds, SCT pointers, retention, probe hits, victims, with each tie broken as specified and 64 idle cycles after each pressure change.
     - Unit 5
   * - ``sc_probe_modes``
     - Serial and parallel probes under hot traffic; a second request to a line still probing merges nothing and replays; a probe hit drops the fill with no lost write.
     - DR2
   * - ``sc_forward_victim``
     - A dirty retained copy evicted while a miss for it has its memory read out: the fill data is ignored and the read returns the retained data.
     - DR3
   * - ``sc_fill_wait``
     - As ``sc_forward_victim`` in parallel probe mode, with the memory read answered only after the forwarded victim: the MSHR waits for its fill, discards it and installs the forwarded line; no fill reaches a freed MSHR (model check ``fill_wait``).
     - M3
   * - ``sc_na_probe``
     - A no-allocate write (stash payload or disabled allocation) to part of a retained line, then a read: the read returns the written bytes (model check ``na_probe``).
     - M4
   * - ``sc_probe_held``
     - A partial write to a dirty retained line while a retention insert displaces it: the write is kept and reaches DRAM when the line is evicted (model check ``probe_held``).
     - M5
   * - ``sc_count_zero_reuse``
     - A pointer count reaches zero in the cycle a new retention picks that destination; the pointer stays valid and its count is one.
     - Corner case
   * - ``sc_third_set``
     - A retained line displaces a dirty retained line of a third set: the displaced line is written back, never retained, and its source pointer is decremented.
     - Corner case, DR11
   * - ``sc_limit_drain``
     - The pointer limit lowered to 0 under traffic: no new retention, old pointers drain to zero. A destination holding 16 lines of a source with two in the queue counts 18.
     - DR13, DR14
   * - ``sc_poison_forward``
     - A poisoned retained victim forwarded into an MSHR: SLVERR on the beats of the poisoned words, and the installed or written-back line stays poisoned.
     - R6, DR9
   * - ``ecc_double_dirty_retained``
     - A double-bit error on a dirty retained line: SLVERR on its beats, logged, written back with AWUSER[0], count returned.
     - Corner case, DR9
   * - ``ecc_inject``
     - Single and double errors injected in data and tag entries of each slice: correction and counts, poison, tag errors invalidating (and decrementing a retained line's pointer by the corrected source), the error log and overflow, the error interrupt.
     - Errors, DR8
   * - ``maint_clean_done``
     - A clean by set walk under traffic must not report done while a write acknowledged before the command is only in an MSHR waiting for its fill or in the retention queue: at MAINT_DONE every such write is in DRAM.
     - R2
   * - ``maint_scopes``
     - Clean, invalidate and clean-and-invalidate by range, partition, set/way and all, under traffic, checked against DRAM and hits after the command.
     - Unit 9
   * - ``car_entry_cached``
     - CAR entry with a window line already cached dirty in way 9, also with a retained copy and with a pending miss: exactly one copy afterwards, holding zeros, and the old data in DRAM when memory is ready.
     - R3
   * - ``car_miss_not_ready``
     - A miss inside the live window before memory-ready (a line lost to an error) ends with SLVERR and no hang.
     - R5
   * - ``car_exit_keep_stream``
     - CAR exit in keep mode while the three radios stream into their windows; then flush and discard exits under traffic.
     - Corner case
   * - ``stash_classify``
     - Hinted writes on each radio inside and outside its window, at every header length and buffer size: header lines allocate in the window's partition (partial lines merge with the fill), payload misses go to DRAM, payload hits update in place, reads are unaffected.
     - Unit 8
   * - ``counters_irq``
     - Occupancy, miss, hit and retention counters against the set model; CNT_CLEAR; both interrupt lines as levels, cleared by writing one.
     - Unit 10
