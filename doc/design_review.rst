Design review
=============

The microarchitecture was reviewed before design work by reviewers who had no part in it. They worked concrete cases through the plan and reported only faults they could show. A second review of the plan added the cases R1 to R6. The Murphi models then found the cases M1 to M5, each a rule the plan did not state. C1 to C5 are the corner cases of the requirements, which the reviewers worked without finding a fault. The set walker, the poisoned-line slots, the probe queue and the retention queue were added later and reviewed the same way, by a reviewer who read only the requirements, the microarchitecture and the interface specification; that review found WR1 to WR6. M6 and M7 come from the pipeline model once it let a hit go ahead of an older pass to its line. A third review of the same units, working cases through the interface specification and the microarchitecture, found WR7 to WR10. The revision of the slice boundary, which registers every wire between a slice and the rest of the block, was reviewed in the same way and found BR1 to BR3. Two faults found at the top level, a ``CAR_BASE`` write accepted while CAR was live and window checks made when a burst left its address queue, led to a review of every rule that ties a register write, a command or memory-ready to a cycle or to a burst's handshake, and then of the fixes themselves. It found HR1 to HR7. HR8 came from a top-level latency measurement of the HR1 fix, and a review of every value that a walk or an injection takes once and uses later found HR9 to HR12. Each row gives the failing case, its severity, the fix that was made to the plan (or the reason for none), and the test or run that covers it. Tests are named as in ``dv/tests/testlist``; models are in ``model/``.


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
     - ``sc_dr2`` (serial and parallel probes, reads and full-line writes); line model check ``dr2``
   * - DR3
     - A dirty retained copy is evicted while a miss for the same line has its memory read out; the fill installs older DRAM data.
     - high
     - A victim whose line has a live MSHR is forwarded into it, and the MSHR ignores its memory data.
     - ``sc_dr3``, ``sc_fill_wait`` (timing offsets swept, forwarding seen in both probe modes); line model checks ``dr3`` and ``fill_wait``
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
     - ``mask_shrink_pending``, ``mask_churn``, ``review_mask_install``, ``sc_mask_shrink``; the CAR half by ``car_entry_cached`` (entry with fills pending)
   * - DR7
     - A slice-count change while a write sits in a write-back buffer sends a later read to another slice, which returns stale data.
     - medium
     - The slice count changes only while the cache is disabled, empty and idle; otherwise PSLVERR.
     - ``slice_change``
   * - DR8
     - A bit flip in a retained line's source index makes an invalidation decrement the wrong pointer.
     - medium
     - SECDED over the tag entry's valid, retained, source and partition fields beside the tag parity.
     - ``ecc_tag`` injects single and double flips into tag entries (parity and meta code) and checks the invalidation, the log and the counts. A flip in the source index of a retained line is not tested on its own.
   * - DR9
     - A victim's uncorrectable error is known only after retention was decided; the insert would re-encode bad data as good.
     - medium
     - Victims carry per-word poison into the retention queue and the write-back buffer, and inserts write the uncorrectable pattern.
     - ``sc_poison`` (a poisoned dirty line retained, then read and written back with AWUSER[0]), ``err_dirty_keep``, ``err_retained``
   * - DR10
     - Victim selection plus retention decision in P3 is too deep for 1.667 ns at the slow corner.
     - medium
     - Victim selection moves to P2 from registered inputs.
     - Built; ``make synth`` times it. The victim selection now uses balanced find-first trees and no longer appears among the failing paths; the block as a whole still misses 1.667 ns on the netlist (known issue).
   * - DR11
     - A retention insert as one pass needs a second tag access, and the displaced retained line's source SCT row is never read.
     - medium
     - Inserts are a select pass and an install pass; the install reads the displaced line's source row at P1 and writes at P3.
     - ``sc_dr11``, ``sc_third_set``; pipeline model check ``dr11``
   * - DR12
     - Two read hits on different banks in adjacent cycles deliver four halves in three cycles to a return path that takes one a cycle.
     - low
     - Every read lookup reserves the return path for two cycles at P0.
     - ``five_port_hits``, ``perf_hit_bandwidth``
   * - DR13
     - After the pointer limit is lowered, a hot set keeps retaining into its old pointers, so a limit of 0 does not stop retention.
     - low
     - Slots at or above the limit are probed and counted down but never chosen.
     - ``sc_limit_drain``, ``sc_cfg_traffic``
   * - DR14
     - A destination holding 16 lines of one source with two more in the retention queue needs a count of 18.
     - low
     - The pointer count ranges from 0 to 18.
     - ``sc_dest_full``
   * - R1
     - Read A of absent line X enters P0 in cycle 0 and partial write C to X in cycle 2. C searches the CAM at P1 while A is in P3, then at P2 no longer sees A, so C allocates a second MSHR.
     - high
     - The P1 comparison covers every older pass in P2 and P3 at that moment, so no gap remains between a pass and the registered state.
     - ``rd_wr_same_line``, ``review_rd_wr``; pipeline model check ``dr1_line``
   * - R2
     - A clean by set walker reports done while an acknowledged write is still in an MSHR whose fill has not returned, or in the retention queue.
     - high
     - The specification requires every write acknowledged before the command to be in DRAM at done.
     - ``maint_scopes`` (every scope and operation under traffic, with the done guarantee checked at ``MAINT_DONE``), ``maint_directed``
   * - R3
     - CAR entry presets a window line that is already cached in another way, leaving two copies.
     - high
     - Entry removes every window line from the cache, its retained copies and pending misses before the preset.
     - ``car_entry_cached`` (window lines cached clean, dirty, retained or pending at entry)
   * - R4
     - A mask change between victim selection and install leaves a victim that was already moved out still valid in its home set.
     - medium
     - A rejected install pass writes its way invalid before selecting again.
     - ``review_mask_install`` (mask write swept around one to four fills); model checks ``reject_invalid`` and ``line_reject_invalid``
   * - R5
     - A miss inside the live CAR window before memory-ready waits for ever for a memory read that may not be issued.
     - high
     - While memory-ready is low a miss is answered with SLVERR and allocates nothing.
     - ``mem_not_ready`` (outside CAR), ``car_boot`` (accesses inside and outside the live window before memory-ready), ``car_lost_line`` (a window line lost to an injected tag error misses before memory-ready: SLVERR, no memory traffic, nothing allocated)
   * - R6
     - Poison is lost when a retained victim is forwarded into an MSHR whose fill buffer has no poison flags.
     - medium
     - Each MSHR keeps eight poison flags, used for answers, installs and write-backs.
     - ``sc_dr3`` and ``sc_fill_wait`` forward victims; ``sc_poison`` retains a poisoned line. A poisoned victim that is forwarded is not tested on its own.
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
     - ``sc_fill_wait``; line model check ``fill_wait``
   * - M4
     - A no-allocate write that misses its home set goes to DRAM while a retained copy stays stale.
     - high
     - No-allocate writes probe retained copies and update a hit in place.
     - ``sc_na_probe`` (disabled cache and stash payload); line model check ``na_probe``
   * - M5
     - A probe hits a retained line already chosen by a retention select, whose data has left.
     - high
     - A probe treats such a line as a miss.
     - ``sc_probe_held``; line model check ``probe_held``
   * - C1
     - A pointer count reaches zero in the cycle a new retention picks that destination.
     - corner case
     - The SCT has one read-modify-write port with forwarding, so the decrement and the increment of one pointer in one cycle leave it valid.
     - ``sc_zero_pick``
   * - C2
     - A retained line displaces a dirty retained line of a third set.
     - corner case
     - The displaced line is written back, never retained again, and its own pointer is counted down by the install pass.
     - ``sc_third_set``, ``stress_retention_churn`` (with the retention limit and ALPHA changed under traffic)
   * - C3
     - CAR exits in keep mode while the radios stream.
     - corner case
     - A keep exit releases the locks at once; the window's lines become ordinary dirty lines.
     - ``car_exit_keep_stream``
   * - C4
     - A mask shrinks to one way with 32 misses pending.
     - corner case
     - Victims are chosen at fill time under the current mask (DR6).
     - ``mask_shrink_pending``, ``sc_mask_shrink`` and ``stress_mask_shrink`` (with retention on)
   * - C5
     - A double-bit error hits a dirty retained line.
     - corner case
     - The line keeps its poison through retention and is written back with AWUSER[0] set.
     - ``sc_poison``, ``err_retained`` (a clean and a dirty retained line with a double-bit error: the clean copy is invalidated and its pointer counted down, the dirty one written back poisoned)
   * - WR1
     - A dirty line L is retained in set d from home set s, with d above s, and a clean or invalidate walk passes s. A read of L then misses s and allocates a probing MSHR, an MSHR of another line picks L as its victim in d, and L is forwarded into the waiting miss, which installs it dirty in s behind the walker. ``MAINT_DONE`` is raised with the write not in DRAM, and an invalidate leaves the line cached.
     - high
     - While a walk runs, a dirty victim forwarded into an MSHR is also read out to the write-back buffer, reaches the MSHR as clean and is not installed, so the MSHR answers its targets and drops the line. The walker's inspection of the victim's way answers busy until the select's install, which comes after the write-back has entered the buffer, so the walk's write-back drain includes it.
     - ``wr1_walk_forward`` (range and whole-cache clean, invalidate and clean-and-invalidate, serial and parallel probes); MSHR unit testbench ``fwd_walk``
   * - WR2
     - A tag entry with a parity error, or a meta double-bit error on a dirty retained line, is held by a walker slot before any lookup sees it. The slot forms a wrong address from it, and its clean writes the line over an unrelated DRAM line.
     - high
     - The inspection checks its way's tag parity and meta code and answers with an error. The walker then invalidates the way without write-back, and the error is logged once, by the walker's invalidation of the way, because other passes do not report an error in a way the walker holds.
     - ``wr2_walk_tag_error``; walker unit testbench (tag-error inspections)
   * - WR3
     - Between a retention-queue select on set d, which picks line V in way w, and its install, a write to V hits w and is acknowledged. The install overwrites w and the write is lost.
     - high
     - None needed for this case: the queue keeps the victim's address from the select's P3 until the install or its failure, and the hazard compare checks it, as for MSHR victims. A later soak of the slice testbench found that a dirty victim's data can still be on its way to the WBB in the cycle after the install, when a miss of the line could take an MSHR and read DRAM ahead of the write-back. The victim read-outs now take part in the hazard compare until they reach the WBB.
     - ``wr3_retq_victim_write`` (the write swept around the select); slice testbench seeds 1711, 1908, 2901 and 3503 and the slice assertion ``a_alloc_no_write_back`` for the read-out
   * - WR4
     - A retained line with count 1 gets a tag parity error or a meta double-bit error. The tag-error invalidation takes no retained bit or source set from the damaged entry, so no pointer is counted down, and the pointer is never freed.
     - high
     - Each tag RAM word also holds a record of the retained bit and source set, outside the entry's codes, and every invalidation of a retained line counts its source pointer down from the record, whatever its cause.
     - ``wr4_retained_tag_error`` (parity), ``wr4_retained_meta_error`` (meta double-bit error); slice testbench seeds 22 to 24 (tag injections under traffic)
   * - WR5
     - A clean retained line L holds an uncorrectable word. A poisoned-line slot holds L and inspects it clean, and a miss allocated before the hold then completes its probe and writes L. The invalidation writes L back and removes it, where the specification keeps a dirty poisoned line cached.
     - medium
     - The slot's inspection answers retry while an MSHR holds the line. Once none does, every request to the line replays on the held address, so nothing can make it dirty, and the invalidation needs no write-back.
     - ``wr5_poison_probe_write`` (a write reaching the poisoned copy through a probe, swept over 17 offsets)
   * - WR6
     - CAR entry presets a window line in its home set while a retained copy of it in a later set is still valid, so the slice holds two copies until the walker reaches that set.
     - medium
     - Entry walks every way twice: the first pass removes window lines and empties the locked ways, the second presets them.
     - ``car_retained_copy`` (one copy checked every cycle); walker unit testbench (no other valid copy at any preset)
   * - M6
     - With the hit bypass, a write hit goes ahead of an older select pass whose victim is its line. The write lands after the victim was read out, and the install that replaces the victim loses it.
     - high
     - None needed in the design: the compare of DR1 by chosen victim already sends the younger request to replay, so the bypass applies only past passes that work on the line itself. The model now states that rule.
     - ``bypass_victim_write``; pipeline model check ``bypass_victim``
   * - M7
     - With the hit bypass, a hit can follow an install of its own line that frees the MSHR it matched at P1.
     - medium
     - None needed in the design, which already replays a request whose matched MSHR is freed before its P3. The model now states that rule.
     - ``bypass_install_hit``; pipeline model
   * - WR7
     - A clean or flush walk runs while SCT pointers are valid. Reads of six clean lines with uncorrectable words fill every poisoned-line slot, so the read hold rises. A read miss offers its probe, finds no return-queue room and keeps the read-return path from every lower source. The walker's next operation is a clean of a dirty line, which needs that path and is never granted. The slots' inspections wait behind it, so no slot frees, and the probe's MSHR, every read of the slice and ``MAINT_DONE`` hang.
     - high
     - The specification requires every read to be answered and ``MAINT_DONE`` to be raised. A read probe stopped only by the read hold keeps no bank or return path, and the poisoned-line slots send their operations through a lane of their own, ahead of the walk's.
     - ``wr7_poison_hold_walk`` (range clean and clean-and-invalidate over 13 dirty ways of every set, a home set with three pointers, 40 attempts a seed of six poisoned reads and a miss in drawn shapes, serial and parallel probes, R stalled or not). It passed before the fix as well. The read hold is not visible at the ports, so the test cannot show that the hold acted; read hits issued beside the attempts waited more than 60 cycles in 13 to 24 of the 40 attempts of a seed, before and after the fix. The slice testbench forces the hold in its read-hold case (seed 28), which failed before the fix, with the clean never taken, and passes after it. Mutant rows M55 and M56 cover the walker's lanes.
   * - WR8
     - A dirty line A takes a tag flip at its install, and the first lookup of its set is a fill's select, which picks A's way. The tag-error invalidation is skipped because the way is now reserved. A select that read A out would write it over an unrelated DRAM line at the corrupt address, and a retained victim with a corrupt tag or source could be forwarded into the wrong MSHR.
     - high
     - The specification now says that a way whose tag check fails is never read out, written back or forwarded, also when a fill or a retention insert has chosen it as its victim. The install still counts occupancy and the retained copy's pointer down, and one flipped entry is counted once and logged at most once.
     - ``wr8_victim_tag_error`` (dirty and clean, home and retained victims, with and without a pending miss of the line that the flipped tag names). The design already met this case before the fix: no line reached DRAM, the pending miss got its own data, occupancy and pointer counts stayed exact, and the error was counted once. The slice testbench's directed cases for the home victims and for the walker hold (seeds 25 to 27) saw the flipped entry reported twice before the fix and once after it. Mutant rows M57 and M58 covered the report path until the lookup's split rewrote their lines and they left the table.
   * - WR9
     - A read parked in the memory port behind write W0 of its line waits only for the writes that blocked it when it parked. A later write-back W1 of the line enters the write table while the read is parked, and the read is issued while W1 awaits its B.
     - medium
     - The specification says that the block never has two writes of one line outstanding and never reads a line while a write of it awaits its B. A parked read follows every write of its line that enters the table, and a write of a granted read's line waits for the read's AR.
     - ``wr9_parked_read`` (cache disabled, stash payload writes, dirty victims, and a dirty retained victim written back during a walk while a read of its line waits). The DDR model checks both rules at every AR and AW, when it is offered and when it is taken. Before the fix, the last stimulus broke the read rule in 8 of 13 cases. In the others the later write merges into the read's miss in the slice and never reaches the memory port while the read waits, and they passed before the fix too. ``mem_order`` of ``make formal`` proves the read rule without bound on the memory port, with writes entering while a read is queued or parked; it failed on the design before the fix. Mutant rows M59 and M60 cover the parking slot.
   * - WR10
     - A tag error sits in (s, w). A read of s raises its invalidation one cycle before a walker slot holds (s, w). The invalidation is skipped for the hold, and the slot's own inspection reports the same error again, so ``ERR_COUNT.UNCORRECTABLE`` goes up by 2 and OVERFLOW is set for one flip.
     - medium
     - One flipped entry is counted once and logged at most once, whichever pass finds it first. A tag error is reported by the pass that removes its entry.
     - ``wr10_walk_meets_lookup`` (set/way and range walks, read hits and misses, ``MAINT_CMD`` written from 16 cycles before to 30 cycles after the read). Before the fix it failed at three consecutive offsets in every seed, with ``ERR_COUNT.UNCORRECTABLE`` at 2 and OVERFLOW set.
   * - BR1
     - Cache disabled, lines Y and X of one slice. A second write of Y waits at the head of the memory port's queue for that slice, behind an older write of Y that awaits its B. The write-back buffer sends X on credits behind it, so X is now in neither the slice's hazard compare nor the memory port's write table. A read of X misses, its AR leaves before X's AW, and DRAM returns the old X. The same gap lets ``MAINT_DONE`` rise before a queued write-back is in DRAM.
     - high
     - A write-back stays in the slice's hazard compare and in the walker's drain count until the memory port returns its credit, and the memory port returns it only once the line has entered its write table.
     - ``br1_read_behind_writeback`` (cache disabled and enabled, the read of X issued 0 to 12 cycles after X's write-backs were queued behind two writes of Y), ``br1_clean_behind_writeback`` (range and whole-cache clean while the slice's queue is held by a chain of writes of one line, DRAM checked in the cycle ``o_irq_maint`` rises), ``br1_queued_write_back`` (cache disabled, a write-back of X queued behind a second write-back of Y that waits for Y's slow B, a read of X after X's B)
   * - BR2
     - A one-cycle reset in mid-traffic reaches the units outside the slices one edge before the slices. The flops at the slice boundary capture an init-done, a credit and a write-back that a slice drove before its own reset. The AXI readies rise for a cycle while the slices clear their memories, a credit counter ends one above its limit and later overruns an input buffer (a lost request and a hung port), and a stale write-back reaches DRAM after the reset.
     - high
     - The reset reaches every unit, inside and outside the slices, through the same number of register stages, so the whole block enters and leaves reset on one edge.
     - ``br2_reset_traffic`` (one-cycle and long resets with fills, write-backs, read halves and write acks in flight, retention on; no ready during reset or before ``STATUS.INIT_DONE``, an access on every port taken in the first cycle its ready is high, no memory write after a reset of a line that no port wrote since); every seed reaches its aimed moment, since the test tops up idle ports while it waits for it
   * - BR3
     - One slice layout serves all four slices while the slice number is a parameter. With the set walker inside the slice, a CAR entry with four slices presets lines of slice 0's hash in every slice. The window's lines of slices 1 to 3 are never preset, boot reads get SLVERR, and a flush exit writes zeros over slice 0's lines. RTL simulation, the gate-level test and both equivalence checks pass.
     - high
     - The slice number enters the slice on input pins, tied off outside it and captured like the configuration.
     - ``br3_car_slices`` (1, 2 and 4 slices, every window line read before memory-ready, flush and discard exits), which is also meant to run on the synthesized netlist (``make gate GATE_TEST=br3_car_slices``), not yet done
   * - HR1
     - Memory not ready, CAR live. A read and a write of the window wait in their ports' address queues behind a 64-line read and behind a write whose W beats are late, and a keep exit completes in cycle 0. The ingress compared each burst with the window only when it left the queue, so both answered SLVERR and the write was lost, though they were accepted inside the live window.
     - high
     - Each burst that needs a class (accepted while memory is not ready, or hinted) takes it from the window registers of its handshake cycle. The class waits in a queue in burst order until the burst starts.
     - ``win_car_keep`` (cycles -6 to +4, queued and not), ``win_car_exit`` (flush and discard exits); every seed failed before the fix. Mutant row M80.
   * - HR2
     - A hinted write to a payload line waits behind a plain write with late W beats, and a ``STASHr_CFG`` write that enables the window completes in cycle 0. The write was classified by the window of the cycle it left the queue, and its lines by the layout of the cycle each was sent, so it became payload though it was accepted before the window existed.
     - medium
     - As HR1, with the buffer layout carried in the class, so every line of a burst is classified by the layout of its handshake cycle.
     - ``win_stash_cfg``, ``win_stash_base``; every seed failed before the fix. Mutant rows M78 and M79.
   * - HR3
     - CAR live. ``CAR_BASE_LO`` and ``CAR_BASE_HI`` writes complete with PSLVERR low and move the ingress's window, while the slices keep the old window's lines locked; reads of the live window then answer SLVERR.
     - high
     - ``CAR_BASE`` writes are refused, like ``CAR_CTRL`` writes, while CAR is live or busy.
     - ``win_car_base`` (failed before the fix), ``regs_legal_car``, ``regs_legal_keep``
   * - HR4
     - A window line not in the cache (lost to a tag error). A read of it accepted while memory is not ready got DRAM data once memory-ready rose before its lookup, a burst ending on it that was accepted before a keep exit never completed, and a window miss accepted while memory was ready failed with SLVERR when memory-ready fell. The slice judged memory-ready and the live window at P3, three cycles after the ingress.
     - high
     - Line requests carry ``not_ready`` from their burst's handshake. A miss of such a request fails without memory traffic (an error ack, or an MSHR that only answers with errors and stays out of the hazard CAM); a request accepted while memory was ready always waits for memory.
     - ``ready_lost_line_rise``, ``ready_lost_line_exit``, ``ready_window_fall``, ``win_car_exit`` seeds 1, 3, 5, 7 and 8; every seed failed before the fix. Slice testbench runs with ``+not_ready_pct``. Mutant rows M75 and M77.
   * - HR5
     - ``ERR_INJ_BITS`` is rewritten two cycles after ``ERR_INJ`` is armed, before the armed write lands. The slices form their flip masks from the live register, so the injection flips the new bits, where the specification says the write takes effect for the next arming.
     - medium
     - The register file copies ``ERR_INJ_BITS`` when ``ERR_INJ`` is armed, and the slices take the bits from the copy. ``ERR_INJ_BITS`` reads back what was written.
     - ``regs_inj_bits_pending`` (data and tag injections, rewrites 2 to 9 cycles after the arming); every seed failed before the fix
   * - HR6
     - CAR live, dirty window lines. A clean of the whole cache starts and a keep exit follows two cycles later. The maintenance controller takes the locked ways once at its launch, so the walk skips the window lines, and ``MAINT_DONE`` rises with them not in DRAM.
     - medium
     - The walker takes the locked ways from the slice's configuration as it reaches each set, and walks the command again when a way it passed over locked has been unlocked by its end.
     - ``maint_keep_exit`` (every operation and scope, 1, 2 and 4 slices); every seed failed before the fix. Walker testbench seeds 10 to 12.
   * - HR7
     - The pressure array takes ``SC_CFG.ALPHA`` in the stage before it forms the thresholds, so a sweep whose thresholds are formed in cycle 4 after the write still uses the old alpha, against the specification's cycle 4.
     - low
     - The specification now says cycle 5.
     - Read in the RTL only; no test measures the cycle.
   * - HR8
     - Memory not ready, CAR live, four slices, ports quiet. A read hit of the window takes 17 or 18 cycles from AR accepted to the first R beat, for every burst kind on every port, against the target of 16, because the burst waits two cycles for its class.
     - medium
     - The page is compared at the handshake with the bounds as they stand. The result is taken in the next cycle when the window configuration had not changed over the cycles that the bounds lag, and otherwise the page takes the two-stage compare, as before. A checked burst then starts in the cycle after its handshake, as an unchecked one does.
     - ``win_car_hit_latency`` (12 burst kinds on 5 ports, WAYS 1, 3, 4 and 16); every seed failed before the fix
   * - HR9
     - CAR live with dirty window lines and a flush or discard exit mode. A clean of the whole cache starts, and the exit follows two cycles later. The exit's walk waits for the clean, and the clean skipped the ways that were still locked for the exit, so ``MAINT_DONE`` of the clean rose with none of the lines in DRAM, though CAR was no longer live. After a discard the data was lost.
     - high
     - A maintenance walk skips a locked way only while CAR is live. The ways stay locked for allocation until the exit's walk ends.
     - ``maint_exit_walk`` (flush and discard, the three operations, range and whole cache); every seed failed before the fix. Walker testbench exits during a command.
   * - HR10
     - Memory not ready. A CAR entry starts, and memory-ready rises a few cycles later. The walker samples memory-ready once, when it starts, so every dirty line that the entry evicts afterwards is dropped rather than written back, although the interface specification says dirty copies are written back when memory is ready.
     - medium
     - Each operation of a CAR entry takes the slice's memory-ready as it stands when the operation is decided, for the window lines it removes and the lines it evicts from the locked ways. The interface specification says that a dirty copy is written back if memory-ready is high when it is removed, and that a copy removed within a few cycles of the rise may go either way.
     - ``entry_ready_rise`` (WAYS 1 to 3 with two and four slices, and an entry at a new base that evicts the old window's lines) and the control ``entry_ready_low``; walker testbench seeds 20 to 23. Every ``entry_ready_rise`` seed and walker seed failed before the fix
   * - HR11
     - A maintenance command runs and ``CAR_CMD.ENTER`` is written during it. In the one cycle between the command's end and the entry's launch, ``noretain`` is low, so a slice can retain a line in the middle of the pair.
     - low
     - None. Data stays correct, because the entry's walk waits for the retention queue; only ``CNT_RET_INSERTS`` can differ from a count that assumes no retention. Listed as a known issue.
     - Read in the RTL only
   * - HR12
     - A flush or discard exit raises ``MAINT_DONE`` in the cycle its lock mask clears, but the slices' allocation masks follow four cycles later, so a miss looked up in those cycles does not allocate in the former window ways.
     - low
     - None. The specification says that the ways are unlocked when ``MAINT_DONE`` is raised; the four cycles are listed as a known issue.
     - Read in the RTL only
