Design review
=============

The microarchitecture was reviewed before design work by reviewers who had no part in it. They worked concrete cases through the plan and reported only faults they could show. A second review of the plan added the cases R1 to R6. The Murphi models then found the cases M1 to M5, each a rule the plan did not state. Each row gives the failing case, its severity, the fix that was made to the plan (or the reason for none), and the test or run that covers it. Tests are named as in ``dv/tests/testlist``; models are in ``model/``.

Rows whose feature is not built yet say so. Their rule is in the interface specification and their case is in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Two writes to an absent line one cycle apart (a FIXED burst) both miss the CAM, because the older pass registers its MSHR only at P3; two MSHRs install the line and a write is lost. A write hitting a line just chosen as victim is lost the same way.
     - high
     - A pass is compared at P1 with every older pass still in P2 and P3, by line address and chosen victim; the younger replays.
     - ``dr1_fixed_writes``, ``victim_race``, ``hot_set``; pipeline model checks ``dr1_line`` and ``dr1_victim``
   * - DR2
     - A request still probing retained copies is not in the CAM, so a second request allocates another MSHR; a merged write is dropped with a fill after a probe hit.
     - high
     - The MSHR is allocated at the home miss in a probing state that takes no merges and answers, installs and evicts nothing.
     - Line model check ``dr2`` (serial and parallel probes). RTL not built yet (set cooperation).
   * - DR3
     - A dirty retained copy is evicted while a miss for the same line has its memory read out; the fill installs older DRAM data.
     - high
     - A victim whose line has a live MSHR is forwarded into it, and the MSHR ignores its memory data.
     - Line model checks ``dr3`` and ``fill_wait``. RTL not built yet (set cooperation).
   * - DR4
     - A partial write merged into a miss is acknowledged; the fill returns an error and is dropped with the write.
     - high
     - On a fill error reads get SLVERR and the merged bytes go to DRAM as a strobed write.
     - ``mem_error_fill``, ``mem_error_many``
   * - DR5
     - With the cache disabled, two full-line writes to one line leave on different IDs before the first B; DRAM may keep the older.
     - high
     - The memory port's write table holds a write, not only a read, of a line whose earlier write awaits B.
     - ``dr5_disabled_writes``, ``ddr_aw_after_w``; line model check ``dr5``
   * - DR6
     - A mask shrinks, or CAR locks ways, after a fill reserved its way; the install lands outside the mask or in a locked way.
     - medium
     - Victims are chosen at fill time, and the install pass re-checks its way against the current mask and locks, writing the way invalid and selecting again on rejection.
     - ``mask_shrink_pending``, ``mask_churn``, ``review_mask_install``; the CAR half is not built yet
   * - DR7
     - A slice-count change while a write sits in a write-back buffer sends a later read to another slice, which returns stale data.
     - medium
     - The slice count changes only while the cache is disabled, empty and idle; otherwise PSLVERR.
     - ``slice_change``
   * - DR8
     - A bit flip in a retained line's source index makes an invalidation decrement the wrong pointer.
     - medium
     - SECDED over the tag entry's valid, retained, source and partition fields beside the tag parity.
     - The tag code is built; error injection and retention are not, so no test yet.
   * - DR9
     - A victim's uncorrectable error is known only after retention was decided; the insert would re-encode bad data as good.
     - medium
     - Victims carry per-word poison into the retention queue and the write-back buffer, and inserts write the uncorrectable pattern.
     - Poison write path built in the data array; retention not built yet.
   * - DR10
     - Victim selection plus retention decision in P3 is too deep for 1.667 ns at the slow corner.
     - medium
     - Victim selection moves to P2 from registered inputs.
     - Built; ``make synth`` times it. The path still misses 1.667 ns by 148.6 ps on the netlist (known issue).
   * - DR11
     - A retention insert as one pass needs a second tag access, and the displaced retained line's source SCT row is never read.
     - medium
     - Inserts are a select pass and an install pass; the install reads the displaced line's source row at P1 and writes at P3.
     - Pipeline model check ``dr11``. RTL not built yet (set cooperation).
   * - DR12
     - Two read hits on different banks in adjacent cycles deliver four halves in three cycles to a return path that takes one a cycle.
     - low
     - Every read lookup reserves the return path for two cycles at P0.
     - ``five_port_hits``, ``perf_hit_bandwidth``
   * - DR13
     - After the pointer limit is lowered, a hot set keeps retaining into its old pointers, so a limit of 0 does not stop retention.
     - low
     - Slots at or above the limit are probed and counted down but never chosen.
     - Not built yet (set cooperation).
   * - DR14
     - A destination holding 16 lines of one source with two more in the retention queue needs a count of 18.
     - low
     - The pointer count ranges from 0 to 18.
     - Not built yet (set cooperation).
   * - R1
     - Read A of absent line X enters P0 in cycle 0 and partial write C to X in cycle 2. C searches the CAM at P1 while A is in P3, then at P2 no longer sees A, so C allocates a second MSHR.
     - high
     - The P1 comparison covers every older pass in P2 and P3 at that moment, so no gap remains between a pass and the registered state.
     - ``rd_wr_same_line``, ``review_rd_wr``; pipeline model check ``dr1_line``
   * - R2
     - A clean by set walker reports done while an acknowledged write is still in an MSHR whose fill has not returned, or in the retention queue.
     - high
     - The specification requires every write acknowledged before the command to be in DRAM at done.
     - Not built yet (maintenance); case in the test plan.
   * - R3
     - CAR entry presets a window line that is already cached in another way, leaving two copies.
     - high
     - Entry removes every window line from the cache, its retained copies and pending misses before the preset.
     - Not built yet (CAR); case in the test plan.
   * - R4
     - A mask change between victim selection and install leaves a victim that was already moved out still valid in its home set.
     - medium
     - A rejected install pass writes its way invalid before selecting again.
     - ``review_mask_install`` (mask write swept around one to four fills); model checks ``reject_invalid`` and ``line_reject_invalid``
   * - R5
     - A miss inside the live CAR window before memory-ready waits for ever for a memory read that may not be issued.
     - high
     - While memory-ready is low a miss is answered with SLVERR and allocates nothing.
     - Built in the slice; ``mem_not_ready`` covers the path outside CAR. CAR not built yet; case in the test plan.
   * - R6
     - Poison is lost when a retained victim is forwarded into an MSHR whose fill buffer has no poison flags.
     - medium
     - Each MSHR keeps eight poison flags, used for answers, installs and write-backs.
     - Flags built in the MSHR file; forwarding not built yet; case in the test plan.
   * - M1
     - Two select passes of one set in adjacent cycles pick the same invalid way, because the older one's reservation is registered only after its P3.
     - high
     - The compare by chosen victim covers the way itself, also an invalid one; a select pass is held at P0 behind a pass on its set in P1.
     - Pipeline model check ``dr1_victim``; ``victim_race``
   * - M2
     - The replay queue overflows when every request accepted in the last four cycles replays.
     - medium
     - New requests are accepted only while queue entries plus requests in P0 to P3 are below the depth.
     - Pipeline model check ``replay_credit``; ``one_line``, ``conflict_stress``
   * - M3
     - A line forwarded into an MSHR in parallel probe mode is complete while its memory read is out; the fill later reaches a freed entry.
     - medium
     - The entry waits for its fill and discards it before it selects, installs or is freed.
     - Line model check ``fill_wait``. Not built yet (set cooperation).
   * - M4
     - A no-allocate write that misses its home set goes to DRAM while a retained copy stays stale.
     - high
     - No-allocate writes probe retained copies and update a hit in place.
     - Line model check ``na_probe``. Not built yet (set cooperation).
   * - M5
     - A probe hits a retained line already chosen by a retention select, whose data has left.
     - high
     - A probe treats such a line as a miss.
     - Line model check ``probe_held``. Not built yet (set cooperation).
