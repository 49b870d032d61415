Microarchitecture
=================

This guide is for designers of Poteau-LLC. It describes how the units are split, the contracts at every boundary between them, and the rules that keep each line consistent. The behaviour that software and bus masters see is specified in the interface specification (``interface.rst``), which wins wherever the two differ. Types and parameters live in ``rtl/pt_pkg.sv``.

Block structure
---------------

Everything runs on one clock (``i_clk``, 600 MHz target) with one synchronous active-low reset (``i_rst_n``).

.. code-block:: text

    5 x AXI4 subordinate            APB4    mem_ready
          |                           |         |
    +-----v------------+        +-----v---+  pt_sync
    | pt_ingress x5    |<-cfg---| pt_regs |<----+
    +--+-----------^---+        +---------+
       | pt_req_xbar | pt_resp_xbar
    +--v-----------+---------------------------------+
    | pt_slice x4                                    |
    |  arbiter, tag array, state array, hazard CAM,  |
    |  replay queue, P3 decision, return queue       |
    |  pt_mshr_file  pt_data_array  pt_wbb           |
    |  pt_repl_select  pt_repl_update                |
    +--+----------------------------^----------------+
       | mem_rd, wb                 | fill
    +--v----------------------------+--+
    | pt_mem_port                      |---> AXI4 256-bit manager
    +----------------------------------+

All four slices are always instantiated. With fewer enabled slices the hash sends no request to the others, so they stay idle.

Address fields
--------------

A line address (``line_addr_t``) is PA[39:6]. The set is its low 9 bits (PA[14:6]), the tag its high 25 bits (PA[39:15]), and the data bank its low 3 bits. ``pt_pkg::slice_hash`` is the only implementation of the slice hash; every unit and model uses that definition.

Ingress to slice
----------------

``pt_ingress`` splits each AXI burst into line requests (``line_req_t``) and sends them, with the slice number from ``slice_hash``, through ``pt_req_xbar``. A read carries its reorder-buffer slot in ``tag``; a write carries its write-tracker index in ``tag[4:0]`` and the whole line's bytes with a byte mask. The ingress gathers all W beats of a line before it sends the line request, so a slice never waits for write data.

Reorder slots and tracker entries are allocated before the request leaves the ingress. The ingress's two-entry output buffer passes a request straight through when it holds none, and the request crossbar arbitrates among the ports in front of each slice's drive flop, so a request meets one register between the read splitter or the write gatherer and the slice wire. The ingress takes a request whenever its buffer has room, whatever the crossbar decides, so the crossbar's grant only steers the request into the drive flop or into the buffer.

The response crossbar captures each slice's read halves and write acks in buffers of its own and delivers at most one read half and one write ack per port a cycle, which the ingress always accepts. It arbitrates among the heads of the buffers and feeds the ingress directly, so the capture buffers take the place of an output register. A half waits at the head of its buffer only while its port serves another slice. After the crossbar takes the first half of a line from a slice, it takes no other slice's half for that port in the next cycle, so the second half follows at once when it is at the head of its buffer. Without this, the next line of the same burst could come in between and delay a first beat in the upper half by a cycle.

Every read request is answered with exactly two halves (``half`` 0 then 1, not necessarily back to back), and every write request with exactly one ``wr_ack_t``. ``err`` on a half is per 16-byte beat; on a write ack it marks SLVERR.

The request kinds are ``REQ_READ``, ``REQ_WRITE`` (allocating), ``REQ_WRITE_NA`` (no-allocate: stash payload), ``REQ_STASH`` (a stash header, allocating in ``part``), and the maintenance kinds by address.

Response order
^^^^^^^^^^^^^^

Each port returns a read burst or a write response as soon as it is ready, ahead of older ones with other IDs. Bursts with the same ID leave in acceptance order, and the beats of one burst are never interleaved with another burst's.

The reorder buffer has 64 line slots and 32 burst entries per port, both allocated and freed in acceptance order, one a cycle. A slot is freed once the R engine has left its line and both halves are in, and a burst entry once its last beat has issued. When a line request leaves, the buffer records the burst that owns its slot, and each arriving half counts down the halves its burst still waits for. The R engine sends one burst at a time. When it is free, it loads the first of these that is ready:

#. the oldest burst not yet started, once the half of its first beat is in;
#. a single-line burst, the cycle after a half of its line arrives;
#. the oldest complete burst;
#. the oldest burst not yet started, on the cycle its first half arrives.

The second and third choices take a burst only when every older burst with its ID has started. The oldest burst therefore streams as its beats become due, while a younger burst of several lines waits until all of them are in, so it never holds R while one of its own lines is missing. A beat issues the cycle after its half is written. The engine keeps the fill bits of its beat's slot in a register, the bit of the half that the beat reads first, so the issue decision does not wait for the beat's address. The fill bits of each of the three load candidates are read apart, and the choice among the candidates, which waits for the started bits, picks one pair of them at that register. A slow burst stops AR acceptance once 31 bursts or 63 line slots are held behind it, because entries are freed in order.

The write tracker keeps one entry per burst in AW order and counts the line requests a burst sends and the acks that come back. A burst is answered when its last W beat is in and the two counts are equal. Answers are picked oldest first among the bursts whose older bursts with the same AWID have been answered, and they leave through a two-entry queue. A WRAP write that starts inside a line sends that line twice, and a FIXED write sends one request per beat. A FIXED read sends one request that every beat reads from.

Zero-strobe lines, CAR window, memory-ready and stash
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A line of a write burst whose strobes are all clear is neither sent nor counted, so it completes at the ingress and counts toward the burst's B.

The synchronized memory-ready is sampled when a burst's address is accepted. A burst accepted while it is low is compared with the live CAR window in 32 KiB granules. Outside the window, a read returns every beat with SLVERR and zero data, and a write takes its W beats and returns SLVERR. Neither reaches a slice. Every line request of a burst carries the sample in ``not_ready``, and the slice decides a miss by it (Implementation rules of the pipeline).

On radio ports 1 to 3, a write with AWUSER[3] set is compared with the port's stash window (``cfg.stash[port-1]``) in 2 KiB granules, both 2 KiB halves of its 4 KiB page at once. Each line is then classified as it is sent, by the buffer size, header lines and partition that the burst took with its class:

=============================================  ================  =============
Line                                           Kind              Partition
=============================================  ================  =============
inside the window, index in its buffer below   ``REQ_STASH``     the window's
HDR_LINES
any other line inside the window               ``REQ_WRITE_NA``  AWUSER[2:0]
outside the window, or without the hint        ``REQ_WRITE``     AWUSER[2:0]
=============================================  ================  =============

Every burst is judged by the window registers as they stand in the cycle of its address handshake. ``pt_ingress_window`` registers the bounds and the buffer layout from the configuration in two stages (``WINDOW_STAGES``), the operands and then the sum of base and size, so the bounds lag the configuration by two cycles. It also compares the configuration with its first stage in every cycle and registers two flags, one for the CAR fields and ``car_live`` and one for the port's stash window. A flag is set in the cycle after a handshake when neither the handshake cycle nor the cycle before it brought a change, so the bounds of the handshake cycle were already those of its own configuration.

On each side, ``pt_ingress_class`` compares the page of every burst that needs a check with the bounds in its handshake cycle and registers the result (the early class). In the next cycle the early class holds when the flags are set and no older burst waits for a late compare. Otherwise the page is carried through two more stages, so the compare meets the bounds formed from the configuration of the handshake cycle (the late class). Each compare takes a register stage of its own, and the early one starts from the AXI address and the bounds flops. A late class is written straight into a two-entry class queue. An early class is offered at once when the queue is empty and is written behind the queue's entries when its burst does not start in that cycle, so the queue stays in burst order. A burst behind one that waits for its late class takes the late path as well. The class queue cannot overflow, because every class in it or on its way belongs to a burst that still waits in the two-entry burst queue. An assertion checks every early class against the late compare of the same page.

A burst that needs a check (accepted while memory is not ready, or hinted on a radio port) starts only when its class is offered, and takes the class at its start. Unloaded, it starts in the cycle after its handshake, like a burst that needs no check. A burst accepted in a cycle in which its window's configuration changes or in the cycle after, or behind such a burst, starts in the third cycle after its handshake at the earliest. A burst that needs no check never waits for the class queue.

The stash registers reach the ingress straight from the register file, so a burst accepted in the cycle in which the write completes sees the old window and one accepted in the next cycle the new one. ``car_live`` comes from the maintenance controller, which clears it one cycle after an exit's register write completes. The ingress therefore counts a cycle as live only when ``car_live`` is also set in the cycle after it, which gives the exit the same boundary and leaves the start of the window where ``STATUS.CAR_LIVE`` shows it. The early class takes ``car_live`` of that next cycle as it is offered, and the late class takes it through the bounds.

Slice pipeline
--------------

One operation enters per cycle at P0. Sources, highest priority first: tag-error invalidations, MSHR passes (``mop_t``), retention-queue passes, set-cooperation probes, set-walker operations, the initialization walk, the replay queue, new requests. A waiting MSHR, retention, probe or walker pass keeps its bank and the return path from every lower source. A read probe that waits only for the read hold of the poisoned-line slots (``i_read_hold``) keeps nothing, because the slots that end the hold may wait for a walker operation that needs that bank or return path.

========  =====================================================================
Stage     Work
========  =====================================================================
P0        arbitrate; bank, set and return-path reservations; tag RAM address
P1        tag RAM read or write (the 16 way RAMs), state and SCT RAM reads, hazard CAM,
          home-set pressure
P2        16-way compare, tag parity and meta SECDED, hit way, victim selection,
          destination pressures
P3        decision: hit, merge, allocate, replay; state RAM write; MSHR command
D1 to D3  data bank access, ECC, return queue
========  =====================================================================

The tag array is 16 single-port RAMs of 512 words (one a way), so a tag write touches one way and needs no write mask. Only tag-write passes write it, at P1: install, invalidate, preset, initialization. The state RAM (``slice_state_t``: the valid bit and partition of every way, dirty bits and replacement state) is four 1R1W RAMs of 128 sets, read at P1 and written at P3. A pass in P1 or P2 whose set matches an older pass's P3 write takes the written value (forwarding), so every pass sees the state of all older passes. The P2 register takes the write data of the pass in P3 whenever that pass works on the same set, written or not, because a pass that writes nothing gives its own view as write data, which is also what the RAM gave the younger pass. The forwarding select therefore needs no write enable, which is decided late in P3. For the same reason the state RAM and the SCT are written by every valid pass in P3, so the late decision drives only the write data and never a RAM write enable. The line count behind ``o_empty`` registers the P3 events and adds them one cycle later, and the empty flag is formed from the count and the pending step and registered once more at the slice's pin, so ``o_empty`` shows every event two cycles after its P3.

Tag array
^^^^^^^^^

A tag RAM word holds the 46-bit tag entry of the interface specification and, above it, a 10-bit retention record (``tag_record_t``: the retained bit and the source set). The record is written with every entry, repeats the entry's retained bit and source set for a valid line and is zero for an invalid entry. It sits in columns that the 128 x 64 macros leave unused and outside the tag parity and the meta code, so no tag error and no injection reaches it. Like the state RAM it carries no code of its own.

The hit compare gives the result of the entry's corrected meta fields, but it runs beside the tag check and the meta code instead of behind them. At P1 the lookup registers the tag and source set that the pass expects, with the tag's parity, in flops of their own (``p2_expect_tag_r``, ``p2_expect_parity_r``, ``p2_expect_src_r``). Each way compares the stored tag and parity bit with them, which fails exactly when the tag differs or its parity is broken. It takes the valid bit, retained bit and source set with the flip that the syndrome points at, and the overall parity of the meta code, which is the slowest term, picks last between the single-error and the clean case. The ways that hold the line at home or retained (``p2_home_match``, ``p2_probe_match``) are then qualified by masks formed from flops and the hazard CAM, so the hit ways take one AND-OR level after them. An assertion compares both matches with the checked and corrected entries on every lookup.

Every consumer that removes or describes an entry takes the valid bit and partition from the state RAM and the retained bit and source set from the corrected meta code, or from the record where the meta code is uncorrectable: the victim of a select pass, the erroneous way of a tag-error invalidation and a walker inspection. A retained line therefore counts its source row down however it leaves, also when its tag parity or meta code is broken, and the pointer count stays exact.

A write pass enables its way's RAM from the pass alone: the pass's way, or all 16 ways for the initialization walk. The hazard CAM decides late in P1 whether an invalidation or walker write goes ahead, and that decision gates only the write enables. A skipped write still reads its way, and nothing takes that data. Every way takes the same write data, an installed or preset line where its bit of ``p1_line_ways`` is set and an invalid entry otherwise. An install uses the allocation mask itself as ``p1_line_ways``, so a way outside the mask stores an invalid entry and the mask reaches the data without a way multiplexer. The tag RAMs and the hazard CAM each take the set from a copy of the P1 set register of their own. The copies carry ``keep``, so that the RAM address pins, row decoders and other readers of the set do not load the reservation compares that decide the write enables.

An armed tag injection flips BIT_A, and BIT_B with ``two_bits``, in the next entry written. The flip goes to one way only, the pass's way or way 0 for the initialization walk, and ``o_inj_done`` pulses two cycles after that way was written. The lookup reports the flip from flops in the cycle after the write, because the write decision comes late from the hazard CAM and the report flop sits at the slice's pin, so ARM reads clear four cycles after the entry is written, the most the specification allows. The flip mask does not wait for the CAM, because it changes only the data of a way whose write may still be skipped.

Arbiter
^^^^^^^

``pt_slice_arb`` grants one pass a cycle to the highest source whose resources are free and that no waiting higher pass holds off. Every candidate comes with the resources its pass takes (``pass_need_t``), and the arbiter reserves them in the cycle of the grant:

===============  ====================================================  ==============================
Resource         Taken by                                              Given back
===============  ====================================================  ==============================
data bank        requests and probes, selects, installs, walker        after ``DATA_RD_BUSY``,
                 read-outs and presets                                 ``DATA_WR_BUSY`` or
                                                                       ``DATA_RMW_BUSY`` cycles
read return      reads, read probes, selects, walker read-outs         after 2 cycles
return slots     reads and read probes, two slots                      as each half is queued, or
                                                                       both at P3 without a data read
write-ack slot   write requests                                        at P3, with its ack or without
WBB room         walker invalidations with write-back                  at P3
===============  ====================================================  ==============================

A data command leaves exactly four cycles after its grant, so the bank and read-return counters run from P0. A read probe may take the bank or the read return held by an earlier probe of its own request.

The grant is settled late in P0, so the units around the arbiter take it, and the outcome of P3, only as selects:

- The replay queue and the probe queue present their candidates from flops. Each queue chooses its next offer one cycle ahead from its next state, once for every combination of the events that arrive late in that cycle, and those events only select among the results. For the replay queue these events are the grant of the current offer and the completion of an entry at P3, which frees the entries of its line; for the probe queue they are the grant alone. Both queues also register the resources of their offers. The probe queue gives the arbiter the resources of its offer through a narrow multiplexer of their own, the queued offer's from that register and a direct first probe's from the push, so the bank and return checks do not wait for the wide pass multiplexer. An offer is therefore the entry that the queue's rule picks from its current state, with no added cycle, and assertions compare it with that pick every cycle.
- The first probe of a home miss is still offered straight from its P3 cycle. Its pass is taken whenever the probe queue has no offer of its own, so only its valid bit depends on the P3 decision.
- The room of the return queue (two free slots, for a read), its ready toward the MSHR answers (more than two free slots) and the room of the write-ack queue (one free slot) are flops. Their next values are computed for every combination of reservation, release, push and pop, and the actual events select one, so each credit is exact in every cycle. Both queues count their entries and reservations the same way.
- Bank, read-return, return-slot, write-ack and WBB reservations are made from the one-hot grant and the granted candidate's own resources, never from the granted pass.
- The pass into P1 is chosen by the candidates' own checks in a tree of two-way multiplexers, so the wide multiplexer does not load the grant. While no candidate may go, the pass is the new request, or zeros without one, and ``o_valid`` is low.

Hazard CAM and older passes
^^^^^^^^^^^^^^^^^^^^^^^^^^^

At P1 a pass's line address is compared with every valid MSHR (``o_valid``, ``o_addr``), every victim held by an MSHR (``o_victim_valid``, ``o_victim_addr``), every WBB entry not yet handed to the memory port, every victim read-out whose data has not yet reached the WBB (``o_cam_valid``, ``o_cam_addr`` of ``pt_slice_victim``), every replay-queue entry, every retention-queue entry, and every victim held by a retention-queue entry (``o_victim_valid``, ``o_victim_addr`` of ``pt_retq``). MSHR and victim registrations become visible the cycle after the P3 that made them, so the pass is also compared with every older pass in P2 and P3 at that moment, by line address and by chosen victim (set and way), and the result is carried with it. A pass that entered P1 just after an older pass left P3 sees that older pass's registration. This closes every gap between the lookup and the registered state: a younger pass that matches an older pass still in flight replays.

At P3 a read that matches an MSHR whose ``o_rd_mergeable`` bit is set merges as a target; a write merges its bytes when ``o_wr_mergeable`` is set. Any other match replays. The MSHR file honours a merge command issued in any cycle in which the matching mergeable bit is set.

Replay queue
^^^^^^^^^^^^

Eight entries. A request that matches a replay-queue entry joins the queue behind it, so requests to one line are performed in the order the slice accepted them. An entry is re-issued when the resource it waited for changes (an MSHR or WBB entry freed, a victim released, a full queue drained) or after a short fixed back-off, oldest first per line. While the queue is full, the arbiter takes no new request from the slice's input buffer. Internal operations keep their priority, so MSHRs always drain.

The queue offers one entry a cycle: the oldest entry whose back-off has ended, that is not in the pipeline, and that no older entry of its line blocks. The offer and its resources are registered, as described for the arbiter. An entry pushed or requeued at P3 starts its back-off and an issued entry waits for its outcome, so neither can be the next offer. An entry completed at P3 unblocks the younger entries of its line in the next cycle. A wake (an MSHR, victim, WBB, retention-queue or walker hold released) ends every back-off and also arrives late, so the queue makes each of its picks both with and without a wake, and the wake selects between them with the grant and the completion. The completion, which comes last, is the final select, so it drives one multiplexer for each bit of the offer.

The P3 outcomes depend on the MSHR file's probe result and arrive late, so they only set or clear the valid and issued bits and the back-off of the entry they name. The free entry that the next push will take loads the request in every cycle, and every free entry loads its age order, its line dependences and a fresh back-off, so a push only sets a valid bit. A completed entry's bits in the age order and dependences of the other entries are cleared in the cycle after its valid bit drops. Every reader masks those vectors with the valid bits, so the stale bits are never seen.

Implementation rules of the pipeline
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- A tag-error invalidation has the highest priority at P0, so it is taken the cycle after the error is seen and cannot race an install. It skips a way that is reserved, held by the walker or was just installed, and then reports nothing, because the pass that owns the way removes the entry and reports it.
- A select pass waits at P0 while a pass on its set is in P1 or P2, so no state write reaches its set between its state read and its victim choice.
- A waiting MSHR pass keeps its bank and the return path from lower sources. A select needs both at once, and lower sources taking one at a time could otherwise starve it while every MSHR waits for its select. The read hold stops reads and read probes at the grant but never makes a pass keep a resource.
- A younger request that matches an older pass to the same line in P2 or P3 replays if it misses or if the older pass replayed; a hit goes ahead. The victim check compares line addresses.
- A matched MSHR must still be valid at P2 and P3, or the request replays.
- Passes re-issued from the replay queue ignore replay-queue matches; only new requests join the queue behind an entry for their line.
- Data commands leave one register after P3, so the data array takes its command straight from a flop. Every command has the same offset, so bank timing is unchanged.
- A request with ``not_ready`` set is served as usual when it hits. When it misses, it never merges and never reads memory, also when an MSHR of an older request holds its line, so it never waits for memory. A write is then acknowledged with an error at P3 and never reaches the MSHR file. A read is allocated an MSHR with ``mem_err``, which answers it with errors. A request without ``not_ready`` never fails this way, whatever memory-ready does later, and its miss waits in the memory port while memory-ready is low. The slice's own copy of memory-ready takes no part in these decisions.
- The WBB free count is taken one cycle after a push, and an MSHR index reads invalid for at least one cycle between free and reuse.
- The return queue holds 16 halves.

Read hits and the return path
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every lookup that may read the data array (reads, victim selection) reserves the slice's return path for two cycles at P0, because hit or miss is known only at P3. Read data from the data array and MSHR answers share one return queue toward the response crossbar. The queue has enough room for every read already reserved, so the data array is never stalled. The queue's head register drives ``o_rd`` and is loaded whenever the crossbar has a free buffer entry (a credit): from the oldest queued half, or straight from a data half or MSHR answer pushed into the empty queue. A half therefore leaves in the cycle after the data array delivers it, as it did from the head register before the boundary had flops.

Data array
----------

Eight banks of 2048 x 288 bits, selected by set[2:0]. A line is two rows (256 data bits and 32 SECDED check bits each), at row {set[8:3], way, half}. The data array accepts one ``dop_t`` a cycle and never back-pressures; the pipeline keeps each bank's busy time:

============================  ============================================
Operation                     Bank busy, from the command cycle
============================  ============================================
``DOP_READ``                  ``DATA_RD_BUSY`` (2) cycles
``DOP_WRITE`` (whole line)    ``DATA_WR_BUSY`` (2) cycles
``DOP_WRITE_PARTIAL``         ``DATA_RMW_BUSY`` (5) cycles
============================  ============================================

Row 0 of a command is encoded and reaches its bank in the command's own cycle. Row 1 is encoded in the same cycle, with the injection flips it will take, and held in a register at its bank, which drives the macro in the next cycle. Each bank also registers, a cycle ahead, whether row 1 or a merged row of a partial write is aimed at it, so those selects, the row 1 address and the row 1 data come from flops beside the macro instead of over the wire from the array's command stages.

A read produces half 0 exactly ``DATA_RD_LAT`` (3) cycles after its command and half 1 one cycle later, each corrected, with per-word ``poison`` (uncorrectable) and ``corrected`` flags. Two reads are at least two cycles apart, so halves never collide. A partial write reads the line, corrects it, merges the masked bytes and writes both rows back. A word flagged in ``poison`` of a write, or an uncorrectable old word not fully overwritten by a partial write, is written with the uncorrectable check pattern (all check bits inverted from the correct code), so it stays poisoned.

RAM wrappers
------------

``pt_ram_1p`` and ``pt_ram_1r1w`` return read data the cycle after the read, and it must not be relied on later. A 1R1W read of the address written in the same cycle returns the old word, so the caller forwards. Under synthesis, arrays of 4,096 bits or fewer stay in flops and larger ones are tiled from the ASAP7 platform's single-port and 1R1W macros with the least placed area; every write stores a whole word. Where the macros are stacked in rows, the row read is registered one-hot, with one copy for every 8 output bits, and the output is an AND-OR of the rows. Both wrappers take this row select from one module, ``pt_ram_row_sel``. The copies carry the ``keep`` attribute, because synthesis would join equal registers and one select flop would again drive the whole output. The single-port wrapper loads its row select on every access, a write included, so that a late write enable reaches only the macros. A wrapper with a single row has no select. The data banks use eight 2048 x 39 macros each, the tag ways (56-bit words) four 128 x 64, the state array (112 bits a set) eight 1R1W 128 x 64, the SCT (512 x 60) 1R1W macros, each MSHR fill-buffer RAM (32 x 256) 1R1W macros, and each ROB half four 1R1W 64 x 64. The simulation models of those macros are in ``dv/models``.

The (72,64) code is a Hsiao code whose data columns are the 56 weight-3 bytes and the eight rotations of 0x1F, so every check bit covers 26 data bits. A poisoned word with all check bits inverted reads as uncorrectable, but one more bit flip in 16 of its 72 positions makes it decode as a corrected good word.

MSHR file
---------

32 entries. An entry holds the line address, partition, kind, up to ``MSHR_TARGETS`` (4) read targets (port, slot), the 64-byte fill buffer with its merge mask, eight poison flags, the no-allocate flag and, after its select pass, the reserved way and victim.

``pt_mshr_file`` holds the entries (``pt_mshr_entry``), the fill buffer, the command and event registers, the allocation and the error report. The memory read issue is in ``pt_mshr_mem_rd``, the pass and write-back reader with its output registers in ``pt_mshr_pass``, and the answer engine in ``pt_mshr_answer``.

Commands from P3 (``mshr_cmd_t``):

- ``MCMD_ALLOC`` takes the entry ``o_alloc_idx`` when ``o_alloc_ready`` is set. A read becomes the first target. A write's bytes go into the fill buffer under the merge mask. A write covering the whole line needs no memory read. ``noalloc`` marks the no-allocate path. ``mem_err`` marks a read with ``not_ready``, which is answered with SLVERR and never reads memory. Such an entry allocated without ``probing`` is left out of ``o_valid``, so it never enters the hazard CAM and may be allocated while another entry holds its line.
- ``MCMD_MERGE_RD`` adds a target; ``MCMD_MERGE_WR`` merges bytes. Both are honoured while the matching mergeable bit is set.

An entry is read-mergeable while it waits for its fill and has a free target slot, and write-mergeable while it waits for its fill. After the last fill beat it takes no merges; matching requests replay until the entry is freed, after which they find the installed line.

The file registers every command and every pass outcome, and the entries apply them one cycle after P3, so the P3 decision only loads a few registers. The outputs show each registered command as if it had been applied at P3, so P1 and P3 see the same view as with no register:

======================================  ====================================================
Registered command or outcome           Shown in the cycle after P3
======================================  ====================================================
``MCMD_ALLOC``                          the entry's bit set in ``o_valid`` and ``o_busy``,
                                        and its line in ``o_addr``
``MCMD_PROBE_HIT``                      the entry's bit cleared in ``o_valid``
``MCMD_MERGE_RD``, ``MCMD_MERGE_WR``    the entry's bit of the same kind cleared in
                                        ``o_rd_mergeable`` or ``o_wr_mergeable``
``MRES_SELECTED``                       the entry's bit set in ``o_resv_valid``, and in
                                        ``o_victim_valid`` with a victim
======================================  ====================================================

The addresses behind these bits are written at P3 and need no decision: the entry offered for allocation takes the line of every P3 command, and an entry waiting for its select takes the way and victim of every pass outcome that names it. The file keeps two allocation candidates, the lowest free entry with and without the one offered, and the registered ``MCMD_ALLOC`` picks between them, so ``o_alloc_idx`` and ``o_alloc_ready`` never wait for the P3 decision. The registered ``MCMD_ALLOC``, ``MCMD_PROBE_HIT`` and merge bits that build the views in the table are kept in four copies, one for each group of eight entries, because P3 reads these views by index in the same cycle and a single flop driving all 32 entries took a third of the cycle in its buffer tree. Because a merge reaches its entry a cycle late, an entry clears its mergeable bits one cycle before its line can complete, in the cycle before it sees the fill beat that completes the memory data or a forwarded half. A merge decided in the last mergeable cycle arrives together with that beat or half and is applied with it. Merges into one entry are at least three cycles apart, because the compare with older passes replays a request behind a pass to its line in P2 or P3.

Memory reads are issued in two registered stages, a round-robin pick among the entries that wait and then the read register. A picked read still belongs to its entry, so a forward or a probe hit can cancel it. The read of an allocation, or of a probe miss that releases a held read, goes from the command register straight into the read register when no picked read waits, so ``o_mrd_valid`` rises two cycles after the P3 of a miss. An entry learns that its pass or write-back was taken one cycle after the pick, and is left out of the pick in that cycle.

Flow of an allocating entry:

#. Issue ``mem_rd_t`` unless the write covers the whole line.
#. Take the two fill beats (``mem_fill_t``; ``beat`` 0 is the low half), merging under the mask.
#. Answer every read target with two halves through ``o_ret``. If a fill beat had an error, every target gets SLVERR on all beats, the line is not installed, and the merged bytes (if any) go to the WBB as a strobed write.
#. Request ``MOP_SELECT``. The pipeline answers ``MRES_SELECTED`` with the way (and the victim it held), ``MRES_NO_WAY`` (no eligible way) or ``MRES_RETRY`` (no WBB room for a dirty victim). From ``MRES_SELECTED`` the entry reports its reserved set and way and its victim's address.
#. Request ``MOP_INSTALL`` with the reserved way, the line, dirty when any byte was written, and the poison flags. The pipeline answers ``MRES_INSTALLED`` or ``MRES_REJECTED``. On rejection the pass has already written the way invalid (its victim was read out), and the entry selects again.
#. Free the entry.

With ``MRES_NO_WAY`` or the no-allocate flag, a clean line is dropped after its targets are answered and a dirty (merged) line goes to the WBB, then the entry is freed. A no-allocate write that needs no read goes to the WBB at once.

Implementation choices of ``pt_mshr_file``:

- Every no-allocate write, partial or whole, goes straight to the WBB as a strobed write with no memory read, and is never mergeable.
- An entry requests its select pass as soon as its fill completes, in parallel with answering its targets, and is freed when both the install (or write-back) and the answers are done. Answers go out one half a cycle, entries taken round-robin, each entry's targets in order.
- On a fill error or a ``mem_err`` entry every answer has both beats in error and zero data.
- An allocation of a write with ``mem_err`` is dropped, because the pipeline has acknowledged the write with an error. The pipeline never merges a request with ``not_ready`` set.
- ``MRES_RETRY`` is followed by an 8-cycle back-off.

An entry is in one of the states below.

================  ===============================================================
State             Entry
================  ===============================================================
``ST_PROBE``      allocated with ``probing``; in the hazard CAM, takes no merges
``ST_FILL``       waits for its line from memory or a forwarded victim; mergeable
``ST_DISCARD``    left the CAM after a probe hit; waits for data still on its way
``ST_SELECT`` to  select and install passes, the retry back-off and the write-back
``ST_WB_WAIT``
``ST_DONE``       waits for its answers to leave
================  ===============================================================

An ``MCMD_ALLOC`` with ``probing`` set enters ``ST_PROBE``. The entry is in the hazard CAM from the next cycle, but both mergeable bits stay low, so matching requests replay, and it requests no pass, answer or write-back. Its memory read is issued at once when ``read_now`` is set and is held otherwise. ``MCMD_PROBE_MISS`` moves the entry to ``ST_FILL``, issues a held read and makes the entry mergeable. ``MCMD_PROBE_HIT`` drops the targets and the written bytes, and ``o_valid`` falls in the next cycle. If a read or forwarded halves are still on their way, the entry waits in ``ST_DISCARD``, still counted in ``o_busy``, and drops them before it is freed.

``MCMD_FWD`` is accepted in ``ST_PROBE`` and ``ST_FILL``, and its two halves must follow on ``i_fwd`` between 3 and 16 cycles later (the victim read-out brings them 4 and 5 cycles later). Each half is merged under the bytes the entry already holds. Its poison flags are kept on words that the entry has not written whole, and a dirty victim makes the entry dirty. An entry that is still clean when its line completes with a poisoned word answers its targets and is freed without a select, so a clean line with an uncorrectable word never enters the cache again. With ``noalloc`` set on ``MCMD_FWD`` (a forward during a walk) the entry takes the no-allocate path. From ``MCMD_FWD`` on, the entry ignores memory data: a read not yet issued is never issued, and a read already issued is waited for and dropped. From the second cycle after ``MCMD_FWD`` until one cycle after the last half, ``o_alloc_ready`` and every ``o_wr_mergeable`` bit are low, so that no request bytes reach the fill buffer during a forward. A write accepted in the cycle after ``MCMD_FWD`` has left the fill buffer's read-modify-write before the first half enters it.

The 32 lines are kept in four 1R1W RAMs of 32 x 256 bits: a low and a high RAM for memory data, and a low and a high RAM for request bytes. Each entry's byte mask and eight poison flags are kept in flops. A fill beat is written whole into the memory RAM of its half, and a line read takes each byte from the request RAM where the mask is set and from the memory RAM elsewhere, so fills never merge. A write merge or a forwarded half reads the old row in the cycle after the command and writes the merged row one cycle later; a write merge is refused in the cycle after any write to the same entry. The install and write-back reader and the answer engine share the RAMs' read port and alternate when both wait, and a waiting reader makes write merges refuse for a cycle, which bounds its wait to 8 cycles. Fill beats and forwarded halves reach the entries one cycle after the ports.

A memory read whose two beats have arrived, one of them with an error, is reported once on ``o_err`` (kind ``ERR_MEM_READ``, the entry's set and line address, way 0, syndrome 2). ``o_busy`` marks every entry that is not free, and ``o_free`` marks the first cycle an entry is free again. An install pass carries in ``mop.victim`` the victim information of its ``MRES_SELECTED``. Bounded-progress checks are written as counters of waited cycles with an assertion on each counter, because the simulator used for the top-level suite does not check ``##[0:N]``.

Victims
^^^^^^^

The select pass chooses the victim at P2 with ``pt_repl_select`` from the candidates: the partition's mask as it was when the pass was at P1, minus locked ways, minus ways reserved by other MSHRs in the same set. Invalid candidates are taken first, lowest way first. At P3, if the victim is valid and dirty, the pass reads it out of the data array (``DDST_VICTIM``) into the WBB; it reserves a WBB entry for this first, or answers ``MRES_RETRY``. A victim whose tag check fails is neither read out, retained nor forwarded, but the pass still answers ``MRES_SELECTED`` with the victim's state RAM valid bit, partition and source, so that its install counts occupancy and the pointer down, and the pass reports the tag error itself. A valid victim stays hittable until its install pass writes the tag, but its address is held in the hazard CAM from P3 on, so requests to it replay.

The install pass re-checks its reserved way at P1 against the current mask and lock state. If the way has left the mask or is now locked, the pass writes the way invalid (so a victim already read out leaves no second copy) and answers ``MRES_REJECTED``.

Rules from the protocol models
------------------------------

The Murphi models in ``model/`` check the slice's line protocol and pipeline at the smallest colliding sizes. Their findings are rules of this design.

- The compare by chosen victim covers the way itself, also when the way is invalid. The pipeline meets this by holding a select pass at P0 while a pass on its set is in P1 or P2, so two selects of one set never overlap; the hazard CAM's compare of a P1 select with a P3 select is kept as a second guard.
- A new request is accepted only while the replay-queue entries plus the requests in P0 to P3 are fewer than the queue's depth, because every request in flight may replay.
- An MSHR in the probing state is in the hazard CAM (set cooperation).
- An MSHR whose line becomes complete while its memory read is out (a victim forwarded in parallel probe mode) waits for the fill and discards it before it selects, installs or is freed, because the read's ID names the MSHR (set cooperation).
- A no-allocate write that misses its home set probes the retained copies like any miss, and a probe hit updates the copy in place (set cooperation).
- A retained line chosen by a pending retention select pass is a miss for probes, because its data has already left (set cooperation).
- A write that allocates an MSHR is committed at allocation, also in the probing state; a probe hit then writes its bytes into the retained copy.
- A victim forwarded into an MSHR merges under the bytes the MSHR already holds, and makes the MSHR dirty if the victim was dirty.
- The compare with older passes replays a younger pass on any older pass to the same line that misses or replays; only a hit goes ahead.

Replacement
-----------

``pt_repl_select`` and ``pt_repl_update`` are combinational. SRRIP keeps two bits a way in ``repl[2w+1:2w]``: insert at 2, hit sets 0, the victim is the lowest-indexed candidate with the highest value, and on selection every candidate is aged by the difference between that value and 3. Tree-PLRU keeps 15 node bits in ``repl[14:0]``, node 0 the root and node n's children 2n+1 and 2n+2, a bit of 0 pointing to the lower half. The walk follows the bits but takes the other half wherever the pointed half holds no candidate. An access sets the nodes on its path to point away from its way. A policy switch reinterprets the bits.

Write-back buffer and memory port
---------------------------------

``pt_wbb`` (8 entries a slice) takes one ``wb_entry_t`` a cycle and sends its oldest unsent entry to ``pt_mem_port`` whenever it holds a credit of the port's write queue (``WB_CREDITS``). A send reads the entry's data from the RAM, and the drive flops of ``o_wb`` load it in the next cycle, so a write-back leaves two cycles after it is chosen, one a cycle at most. The memory port returns the credits in send order, each once its line has entered the write table, and each credit frees the oldest entry. Until then the entry is in the hazard CAM, also after it was sent, so a read of the line always meets the write-back in the CAM or in the write table. Sent entries still count against the buffer's 8, and the walker counts entries freed by credits. The victim read-out has priority over MSHR lines at the WBB input.

``pt_slice_victim`` keeps the addresses of up to four read-outs in read-out order until their data returns. It shows them to the hazard compare until the push into the WBB, which shows the line from the next cycle. The retention queue drops its victim's address with its install, which can come before the victim's second half, so without these a miss of the line could pass P1 in that cycle and send its memory read ahead of the write-back. A read-out started at P3 is registered with its address and enters the address FIFO and the WBB reservation count one cycle later, well before its data. The WBB credit of the next P3 adds the read-out still in that register, so no room is promised twice.

``pt_mem_port`` captures each slice's memory reads and write-backs in queues of its own (``MRD_CREDITS`` and ``WB_CREDITS`` entries) and arbitrates round-robin among the queue heads. Reads use ID {slice, MSHR} and a two-beat INCR burst of 32 bytes. A read that matches the write table waits in its slice's parking slot, so the slice's later reads and the other slices keep flowing. Writes use ID {slice, table slot}, with the slot of a 32-entry table of written lines. A line enters the table when the port takes it from the head of its slice's write-back queue, before its AW, and leaves at its B, so no gap opens between the hand-off and the AW. The write-back's credit goes back to the slice in the next cycle, and the lines of one slice enter in the order they arrived, so a line is always either in the slice's hazard compare or in the table. Any read or write of a line in the table waits for that B, and a write also waits while a read of its line has been granted and waits for AR. Only the matching slice's request waits. W beats may be issued before their AW, which AXI4 allows, so a subordinate that waits for write data before it takes the address cannot deadlock the port. AWUSER is set when any word is poisoned. Nothing new is offered on AR, AW or W while memory-ready is low; a transfer already offered stays valid until it is taken, and a W burst already started runs to its last beat, because AXI4 forbids withdrawing a valid. R is always accepted (the slice always takes fill beats), and the beat number comes from RLAST. Each slice's fill wire has drive flops of its own, loaded only with that slice's beats.

Each WBB sends at most one entry a cycle into the port's write queue, and the port takes them from there at the W rate.

Set cooperation
---------------

Set cooperation lives in each slice. ``pt_sc_pressure`` holds the 512 pressure counters in flops with the background sweep, ``pt_sc_decide`` makes the retention decision, ``pt_retq`` is the two-entry retention queue, and ``pt_sc_pkg`` has the pointer arithmetic (``sct_inc``, ``sct_dec``). The SCT rows (``sct_row_t``, 512 rows of four 15-bit slots) sit in a 1R1W RAM behind the wrapper. Like the state RAM, a row is read at P1 (address at P0) and written at P3, and the pipeline forwards a P3 write to the younger passes in P1 and P2 of the same row.

Every pass reads exactly one SCT row:

=======================  ==================================================
Pass                     SCT row read at P1
=======================  ==================================================
request, replay          the home set (destinations to probe)
MSHR select              the home set (pointer for a retention)
MSHR install             the displaced line's source set, if it is retained
retention select         the source set of the queued line (count return)
retention install        the displaced line's source set, if it is retained
walker inspect           its own set
walker invalidate        the invalidated line's source set, if it is retained
=======================  ==================================================

A home lookup matches a way that is valid, not retained and has the line's tag. A probe of destination d for home set s matches a way of d that is valid, retained, has source set s and the line's tag, and is not reserved by a pending select (its data has already left).

Pressure is updated at P3, one update a cycle: an access pass that hits its home set subtracts one, and an allocating access that misses its home set adds one. The pipeline reads p(s) at P1 and the four destination pressures of the row at P2, and later stages take the updates made since, so the decision at P3 sees the update of every older pass. The sweep reads eight counters a cycle and, after its 64th cycle, registers the minimum, the maximum, the four lowest sets by (pressure, set) and the thresholds ``hpt64`` = 64 max - a (max - min) and ``lpt64`` = 64 min + a (max - min). ``o_low_p`` follows every update of those four sets. Set s is a source when 64 p(s) > ``hpt64`` and set d a destination when 64 p(d) < ``lpt64``. Nothing is retained before the first sweep completes.

Retention is decided at P3 of an MSHR select pass whose victim is valid and not retained, with ``CTRL.RET_EN`` set and ``noretain`` clear. If the decision retains, the victim is read out to the retention queue (``DDST_RETQ``, whether clean or dirty), the queue takes the entry at P3, the home row's pointer is created or incremented in the same P3 write, and the MSHR gets ``MRES_SELECTED`` as usual. The queue entry then issues a select pass on its destination, with candidates from the line's own partition mask minus locked, reserved and held ways. That pass never retains its victim. A clean line whose read-out found an uncorrectable word is not retained, because DRAM holds a good copy: its select pass chooses no way, answers ``MRES_NO_WAY`` and returns the count, and the queue drops the line. A dirty victim goes to the WBB (``MRES_RETRY`` without a credit). A retained victim whose line has a valid MSHR is forwarded into that MSHR instead. With no candidate the pass answers ``MRES_NO_WAY``, returns the count in the source row (``sct_dec``) and the queue hands a dirty line to the WBB and drops a clean one. Otherwise an install pass writes the tag as retained with the source set and partition, the state with the line's dirty bit and the data with its poison flags, and decrements the row of a retained line it displaces.

After a home miss with valid pointers in any slot, the MSHR is allocated with ``probing`` set and ``read_now`` equal to ``CTRL.PROBE_PAR``, and the slice runs a probe pass on each valid pointer's destination in slot order. A probe that hits serves the request in place (a read from the copy to the requester, a write into the copy, which becomes dirty) and updates the destination's replacement state; its P3 sends ``MCMD_PROBE_HIT`` and the later probes of that request are dropped. After the last probe misses, ``MCMD_PROBE_MISS`` is sent. The write of a probing request is acknowledged at its allocation. Probe passes do not change pressure.

A select pass (MSHR or retention queue) whose victim is a retained line compares the victim's line address ({tag, source set}) with the valid MSHRs. On a match the pass sends ``MCMD_FWD`` for that MSHR at P3 and reads the victim with ``DDST_FWD`` and the MSHR in ``slot``; the two halves reach the MSHR file through ``i_fwd``. The entry merges them under the bytes it already holds, becomes dirty if the victim was dirty, and from then on ignores its memory data, waiting for a fill already requested before it selects, installs or is freed. A walker clean or invalidation of a line with a valid MSHR answers ``WRES_BUSY`` instead, so the walker never forwards.

While ``noretain`` is set, a forward must not move a line behind the walker: the retained copy may sit in a set the walker has not reached, while the MSHR would install it in a home set the walker has already passed. Such a forward is therefore changed in two ways:

- A dirty victim is also written back. The read-out carries ``writeback``, takes WBB room at P3 like any dirty victim (``MRES_RETRY`` without it, and then no ``MCMD_FWD``), and ``pt_slice_victim`` pushes it when its second half arrives. The halves reach the MSHR as clean.
- ``MCMD_FWD`` carries ``noalloc``, and the entry takes the no-allocate path: its targets are answered, and the line is written back whole if the request wrote into it and dropped otherwise.

The write-back is covered by the walk's drain. A way whose line a select has chosen is not held by a walk slot at the select, because a hold keeps the way out of victim selection, so the walker inspects that way later and gets ``WRES_BUSY`` until the select's install. The install comes after the read-out has reached the WBB, so the walker's last answer follows the push, and the count it takes 16 cycles later, and then the controller's snapshot of the write table, include the line.

Every pass carries the set it works on beside its line address: a probe works on a destination set for its home line, a retention-queue pass on its destination for a line whose address holds its source set, and a walker pass on the walker's set and way. The SCT (``pt_slice_sct``) is one 512 x 60 RAM. A write to the row being read in the same cycle is captured beside the RAM, and the P2 register takes the write of the pass in P3, so each pass sees the rows of all older passes. The state RAM word holds the valid bit and stored partition of every way beside the dirty bits and the replacement state. Victim selection takes its valid bits from this word, and every tag write that adds or removes a line updates them at P3, so the occupancy events and the line count behind ``o_empty`` stay exact even when a tag's meta code is uncorrectable.

The counter reads end at a flop. The set of each update is compared with a pass's sets one stage before the update is pending, and the next stage takes the new value from a copy of the pending update that the lookup keeps, so the late valid and direction of an update drive only flops. The lookup forms that copy from the pressure of the pass in P3, which is its own set's current value. The destinations are read from the RAM word of the row, without a write captured in the read cycle, because such a write comes from a pass two ahead, which the select interlock keeps off the set of a select, and every other write to that row only counts down. The entry of the victim (or of the pass's own way) is selected one-hot at P2, so the retention decision and the forwarding compare at P3 start from flops. The decision leaves out the victim's valid and retained bits, which the decision stage checks itself. A select whose victim is a retained line compares the victim's {tag, source set} with the valid MSHRs at P3, leaving out an entry that took a probe hit in the previous cycle. Only a dirty victim that is neither retained nor forwarded needs WBB room.

A home miss with a valid pointer takes an entry of a two-entry probe queue (``pt_slice_probe``); when the queue is full, the miss replays. The first probe is offered to the arbiter from that same P3, so its own P3 comes three cycles later, and later probes follow one a cycle from the queue's registered offer. A probe may use a bank or the return path reserved by an earlier probe of the same request, because at most one probe of a request reaches the data array. Later probes of a request that hit are dropped at P3.

Pressure array
^^^^^^^^^^^^^^

``pt_sc_pressure`` keeps the 512 counters in flops. An update from P3 comes with its counter's current value. Both steps of that value are formed early, the late direction picks one at the flop, and the update stays pending for a cycle before it reaches its counter. The read ports show the counters as written, and the sweep and ``o_low_p`` take the pending value on the way out, so they see the value before this cycle's update. Whether the pending update hits one of the sweep's next eight sets is registered a cycle ahead. ``o_low_dest`` flags the four lowest sets that are destinations under the next cycle's thresholds. Each low set has three registered flags, for its pressure and for both steps of it, and a registered bit that tells whether this cycle's update hits it. The update's registered valid and direction pick one flag behind the flops, because they come too late for logic in front of a flop, so the decision reads the flags one multiplexer after the flops. The sweep starts at set 0 after reset and reads sets 8b to 8b+7 in cycle b of each sweep. It runs in six registered stages:

=========  ==========================================================================
Stage      Work
=========  ==========================================================================
read       eight counters, with the registered update added
batch      rank the eight by pressure, lower set first on a tie, keep the four lowest
           in order and the highest
merge      rank those four against the four kept so far, keep the four lowest, update
           the running maximum
capture    after the last batch, take the minimum, maximum, spread and the four lowest
multiply   multiply the spread by ``SC_CFG.ALPHA``, sampled here once a sweep
publish    form ``hpt64`` and ``lpt64`` and update ``o_sweep`` whole
=========  ==========================================================================

A rank is the number of compares an entry loses, so no stage holds a chain of compares. In the merge a kept set wins a tie because it was swept earlier, which gives the order by pressure and then set without comparing set numbers. A sweep is published 5 cycles after its last read. Each set in the sweep carries its current pressure beside the one it is ranked by, and after publication ``o_low_p`` continues it, so the four lowest sets need no read ports of their own.

Retention decision and pointers
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``pt_sc_decide`` evaluates the steps of the interface specification in parallel and combines them at the end. Pairwise compares of the destination pressures pick the usable pointer of lowest pressure, the lower slot winning a tie, and the ``lpt64`` compare stays off the pick. A pointer whose count is already 18 is left out, as if its slot were above the limit; this cannot happen while the queue has room, because queued lines are counted. A new pointer takes the lowest free slot below the limit and the first qualifying low set, with count 1. ``sct_inc`` adds a line or creates a pointer, ``sct_dec`` removes a line from the slot pointing to the given destination and frees it at zero, and ``sct_update`` applies both in one read-modify-write, so a pointer at count 1 that is decremented and picked in the same write stays valid.

Retention queue
^^^^^^^^^^^^^^^

``pt_retq`` holds two entries. A push at P3 takes ``o_push_idx``, the lowest free entry, and ``o_room`` comes from flops. The entry asks for its select pass in the next cycle without waiting for its data, whose two halves arrive on ``i_data`` in any order.

==============  =================================================================
State           Leaves on
==============  =================================================================
select          pass taken (a clean line asks only when both halves are in)
select wait     ``MRES_SELECTED`` to install, ``MRES_RETRY`` to back-off,
                ``MRES_NO_WAY`` to evict
back-off        8 cycles, then select
install         pass taken, asked only when both halves are in
install wait    ``MRES_INSTALLED`` to free, ``MRES_REJECTED`` to select
evict           both halves in, then a dirty line handed whole to the WBB or a clean
                line dropped
==============  =================================================================

An entry is never freed while a half of its line is still due. A clean line asks for its select only when both halves are in, so the select carries the poison flags and a clean line with an uncorrectable word is dropped there. From the ``MRES_SELECTED`` of its select until the result of its install (or a rejection), the entry shows its way as reserved and the victim's address in ``o_victim_addr``, which the hazard CAM compares like an MSHR's victim. A write to the victim that reaches P1 in that time replays, and the compare with the select in P2 and P3 covers the cycles before the result is registered, so no write can hit the way between the select and the install. Each entry has at most one pass outstanding, and of two entries asking the older is offered first. The next offer is chosen from the next state and registered, so the pass and write-back multiplexers are driven from flops. It is chosen both with and without a push, and the push from P3 only selects between the two, so it reaches the offer registers through one 2:1 multiplexer. The ages used for that choice come from flops, an entry in use being older than one pushed in the same cycle, and a free entry loads every line offered, so the push from P3 steers neither the ages nor the data flops. The valid bit, kind and destination set of the next offer are registered beside its index, so the arbiter's grant and its bank and set checks on a retention pass start from flops.

Set walker
----------

Each slice has a set walker (``pt_set_walker``) inside it, started by the shared controller (``pt_maint_ctrl``) through the slice's ``i_walk_start`` and ``i_walk_cmd``, which the slice captures before the walker sees them. The walker works on one (set, way) at a time per hold, with up to ``WALK_SLOTS`` (4) holds of its walk in flight and ``POISON_SLOTS`` (6) more for poisoned lines (below); the hold index of an operation is 0 to 3 for the walk and 4 to 9 for poisoned lines. A hold (``o_hold_valid`` with set and way) makes the way unavailable to victim selection, like a reserved way, and to tag-error invalidation; it is raised at least one cycle before the walker offers an operation on that way. Once the walker knows the line in the way, it also raises ``o_hold_addr`` with the line's address, which the hazard CAM compares like a victim in transit, so requests to that line replay until the hold drops.

========================  ===============================================================
Operation                 Effect in the pipeline
========================  ===============================================================
``WOP_INSPECT``           reads the tag entry (meta corrected), the dirty bit and the SCT row
                          of the set; answers ``WRES_BUSY`` if the way is reserved by an
                          MSHR or the retention queue, ``WRES_ERROR`` with the entry if the
                          way's tag parity or meta code fails, ``WRES_RETRY`` to a
                          poisoned-line slot (hold 4 to 9) while an MSHR holds ``addr``,
                          else ``WRES_DONE`` with the entry
``WOP_CLEAN``             if the way holds a valid dirty line, reads it out to the WBB and
                          clears its dirty bit; ``WRES_RETRY`` without a WBB credit
``WOP_INVAL``             writes the way invalid at P1; at P3 reads the line out to the WBB
                          if ``writeback`` is set and it is dirty, decrements the source row
                          of a retained line (from ``entry``) and clears the dirty bit. The
                          pipeline takes the WBB credit at P0, because a tag write cannot
                          be retried
``WOP_PRESET``            writes the way valid with ``addr``'s tag, not retained, in ``part``,
                          marks it dirty, writes the data as zeros
========================  ===============================================================

``WOP_CLEAN`` and ``WOP_INVAL`` carry the line's address in ``addr``. If it matches a valid MSHR, they answer ``WRES_BUSY`` and do nothing, and the walker offers them again later. A request of the line in P2 or P3 does not make them busy: it passed P1 after the walker raised the line's address, so it replays, and a probe of the line always has an MSHR. Results come back in issue order and carry the hold index.

An inspection that finds a tag error in its own way answers ``WRES_ERROR`` and does not report it. The lookup keeps the entry's stored tag and syndrome for the hold index, and the walker's ``WOP_INVAL`` of the way reports the error when its write goes ahead. A ``WRES_BUSY`` answer to that invalidation leaves the kept entry in place, and a second inspection replaces it, so the error is reported once however often the way is inspected. The kept entry is dropped when its hold drops.

The pipeline tells the walker what it needs to drain: ``o_mshr_busy`` (entries in use, including those waiting to discard a fill), ``o_mshr_free`` (entries freed this cycle), ``o_retq_empty``, ``o_wbb_count`` (entries in the WBB, sent or not) and ``o_wbb_free`` (an entry freed by its credit, once its line is in the memory port's write table). The memory port reports its written lines awaiting B (``o_wr_busy``) and their release (``o_wr_free``). With these, a walker waits at the start of a command for every MSHR that was in use to be freed, and the controller waits at the end for every WBB entry and every write in the table at that moment to complete, so the maintenance guarantee holds without stopping traffic.

The controller drives ``cfg.noretain`` while a command runs, so no new retention can move a line behind the walker, ``cfg.lock_mask`` from the start of CAR entry to the end of its exit, and ``cfg.car_live`` from the end of the preset until the exit starts. With S slices and N ways, lock way k of set s in slice h holds the window line of chunk k (the window's k-th S x 32 KiB piece) whose set is s and whose slice hash is h.

Set walker implementation
^^^^^^^^^^^^^^^^^^^^^^^^^

``pt_set_walker`` keeps one way slot for each hold index. A generator gives the next (set, way) of the command to a free slot in every cycle, way by way within a set and then set by set, so up to four ways are in the pipeline at once, and no slot takes a (set, way) that another slot still owns. A slot raises its hold in the cycle after it is filled and keeps it until the slot is idle again, through every back-off. It offers ``WOP_INSPECT`` no earlier than the next cycle. When the line must be acted on, the slot raises ``o_hold_addr`` one cycle before it offers ``WOP_CLEAN`` or ``WOP_INVAL``; in the preset pass of a CAR entry the same slot then offers ``WOP_PRESET`` with the hold address changed to the window line. A clean or invalidation that read its line out (``readout`` in the answer) keeps the hold address until the slice shows the line's address on ``i_wb_push_valid`` and ``i_wb_push_addr``, because the line is then in no other compare of the hazard CAM, and only then drops the hold or goes on to the preset. A request to the line can therefore never read DRAM before the line's write-back is ordered ahead of it.

==================  ===========  ================  ===============================================
Command             Sets         Ways              Action on a valid line
==================  ===========  ================  ===============================================
clean               by scope     not skipped       ``WOP_CLEAN`` if in scope and dirty
invalidate          by scope     not skipped       ``WOP_INVAL`` without write-back if in scope
clean-invalidate    by scope     not skipped       ``WOP_INVAL`` with write-back if in scope
CAR entry, pass 1   all          0 to 15           ``WOP_INVAL`` in ways 0 to N-1 and of window
                                                   lines anywhere
CAR entry, pass 2   all          0 to 15           as pass 1, then ``WOP_PRESET`` of ways 0 to
                                                   N-1
CAR flush, discard  all          0 to N-1          ``WOP_INVAL`` with or without write-back
==================  ===========  ================  ===============================================

A way whose inspection answers ``WRES_ERROR`` is invalidated without write-back whatever the command, with the entry as inspected, so a retained copy counts its pointer down when its meta code was corrected. A CAR entry writes a dirty line back when the slice's copy of memory-ready is high in the cycle the line's slot decides, and discards it otherwise. If memory-ready rises part-way through the entry, every line decided after that is written back. It walks the slice twice, because a window line can have a retained copy in a set that the first pass reaches after the line's home set: the first pass removes every window line and empties the locked ways, and the second walks the same ways again and presets the locked ones, so a window line is preset only when the slice holds no other copy of it. The second pass inspects the unlocked ways as well, so a later inspection of the set can find a tag error that an armed injection put into a preset. A set/way command walks one way in the slice named by ``MAINT_SEL.SLICE``, and the other walkers report done after their start-up wait.

A maintenance walk skips a way only while the way is locked and CAR is live, as the slice's own configuration shows them (``cfg.lock_mask`` and ``cfg.car_live``, which leave the controller together and pass the same register stages). It takes them as they stand when it reaches each way, never from the command. A keep exit clears both. A flush or discard exit clears ``car_live`` at once and keeps the lock mask until its own walk ends, so allocation stays out of the window ways until then while maintenance already treats them as ordinary ways. An exit of any mode therefore applies to every set and way decided after it reaches the slice (cycle 5 after its write). Each set after the first starts at the lowest way not skipped, taken from a register that follows the skipped ways, and a slot that finds its way skipped when it decides does nothing, tag error included. Ways stop being skipped during a maintenance walk but never start, because a CAR entry waits for the command to finish, so a way found open stays open until its operation (``a_maint_open_way``, ``a_maint_locks_fall``). The walker records every way it passes over as skipped. If any of them is open when the pass ends, the command is walked again from the start-up wait, so an exit that lands part-way through a walk, or part-way through a set, still has every window line of the scope acted on before ``MAINT_DONE``. An exit that lands after the walk's last pass ends leaves the window lines as they were, because they were skipped throughout the walk. A flush or discard walk that follows the command finds the lines it cleaned clean and those it invalidated gone, and acts only on what is still valid: a flush writes back only lines still dirty, and a discard drops lines that the command has already written to DRAM. The CAR walks take their ways from the command's N.

An address range walks only the home sets it covers, one set per line up to all 512. The first inspection of each covered set returns the set's SCT row, which is kept in a four-entry queue when any pointer is valid, with a flag for each pointer whose destination is not itself a covered set and still counts lines. Every such destination is walked in full before the next home set. Two covered sets can point to the same destination, which is then walked twice. That is harmless, because a walk only acts on what it finds: the second visit finds the lines of the first already cleaned or removed, and acts only on a line in scope that is still dirty or still there, which the command asks for anyway. It costs time and nothing else. The window line of chunk k for slice h and set s places k above the slice bits over the base, puts s in the set index, and solves the slice hash for the bits just above the set index (``pt_walk_pkg::car_line``).

Each slot keeps its offer in a flop of its own, formed from the cycles before the offer. The walker's issue stage (``pt_walk_issue``) takes the offers of the walk's slots and of the poisoned-line slots and drives the port, and ``pt_set_walker`` keeps the sequencer, the generator and the walk's slots. The operations leave through two lanes, one for the poisoned-line slots and one for the walk's slots. Each lane picks its next operation one-hot from the next cycle's offers and registers the pick, so its operation multiplexer starts at flops. An issued operation enters its lane's two-entry output register. A slot is told only whether its lane's spare entry is free, so the slice's acceptance (``i_wop_ready``) reaches nothing but the enables of the output registers. The line address goes to a two-entry queue of the lane, whose free entries load in every cycle, so the acceptance moves only that queue's pointer and valid bits and reaches none of the address bits. The walker offers the poisoned-line lane whenever it holds an operation, so a poisoned-line operation can take the port from a walk operation that the slice has not taken yet. A walk operation can wait for a WBB credit, or for a bank or return path, and the poisoned-line operations never wait behind it. The port has one 2:1 multiplexer after the lane registers, selected by the poisoned-line lane's valid flop. The slice's results and the lines entering the WBB are registered by one cycle before use, so they stay in order. An inspection's answer is decoded once for the slot it answers: the line's address, its compares with the range bounds (a tree of per-bit greater and equal terms, six levels over the line address) and its partition compare are registered with the entry, so the decision only combines flops. A slot computes its way's window line while it raises its hold.

A ``WRES_BUSY`` answer to an inspection means the way is reserved for an install. The slot keeps the hold and inspects again after 8 cycles, and since the hold keeps every later victim selection off the way, the wait ends with that one install. A ``WRES_BUSY`` or ``WRES_RETRY`` answer to a clean, invalidation or preset keeps both holds and offers the operation again after 8 cycles. Busy means an MSHR holds the line, and while the line's address is held every new request of it replays, so no new miss of it can start and the wait ends with the MSHR in flight. Retry means that no WBB credit was free, which the write-back buffer's drain ends. Each slot asserts that it gets fewer than 255 such answers in a row.

At the start the walker registers the command and a snapshot of the busy MSHRs, and waits 8 cycles. The controller raises ``noretain`` in the cycle it starts the walk. The retention decision at P3 sees it three cycles later, behind the register file's output flop and the slice's capture flop and configuration stage, and a line pushed into the retention queue shows in ``i_retq_empty`` one cycle after its P3. The walker enters its settle two cycles after the controller's start, behind the slice's capture flop, so the 8 cycles cover every retention with 8 cycles to spare (``a_noretain_in_settle`` in ``pt_slice``, and the controller's own assertion). They also give the range span time to form, in two halves a cycle apart with the borrow registered between them. The window's base is aligned to its size, so its last line is the base ORed with the size less one. The walker runs once every MSHR of the snapshot has been freed and the retention queue is empty. After the last answer it waits 16 cycles, takes ``i_wbb_count``, counts ``i_wbb_free`` down to zero and pulses ``o_done``. The WBB frees its entries in order, so every entry held at that point, the walk's own write-backs among them, has its line in the write table when ``o_done`` rises, and the controller's wait for the table's B responses then covers them. The walk's own write-backs are in the WBB by then, because each slot waits for its line there. The 16 cycles are for a dirty victim that an install took from a way before the walker reached it. Its select read it out at P3 before the walker's inspection of that way reached P1, and the slice asserts that every read-out reaches the WBB within 8 cycles.

Poisoned lines
^^^^^^^^^^^^^^

``pt_walk_poison`` holds the six poisoned-line slots of a walker. They run beside any walk, and they invalidate a clean line in which a read for a requester found an uncorrectable word. A report from the data array (set, way, line) takes the lowest idle slot, unless a slot already has the same set, way and line. Every idle slot loads the report's set, way and line, and only the slot's state records the take, because the compare with the other slots is too late for the enables of the data registers. The slot raises ``o_hold_addr`` with the line from the next cycle, so every request to the line that reaches P1 from then on replays, and it keeps the address up until the slot is idle again.

==============  ==================================================================================
State           Leaves on
==============  ==================================================================================
wait            no walk slot and no other poisoned-line slot owns the way (a lower slot first)
hold            next cycle; the way is held from here on
inspect         ``WOP_INSPECT`` with the line in ``addr`` issued
inspect wait    ``WRES_DONE`` or ``WRES_ERROR`` to decide, ``WRES_RETRY`` to back-off (an MSHR
                holds the line), ``WRES_BUSY`` to idle (the way is reserved for an install,
                which removes the line)
decide          next cycle: invalidate if the entry has a tag error, or is valid, holds the
                reported line and is clean, else idle
invalidate      ``WOP_INVAL`` without write-back and with the inspected entry issued
inval wait      ``WRES_DONE`` to idle, any other answer to back-off
back-off        8 cycles, then inspect again
==============  ==================================================================================

The line cannot become dirty between an inspection that found it clean and the invalidation. The inspection of a poisoned-line slot answers ``WRES_RETRY`` while an MSHR holds the line, and the slot inspects again after 8 cycles. A probe, the only pass that can write the line without replaying on the hold address, belongs to such an MSHR. Once an inspection finds no MSHR of the line, none can start before the slot is idle, because every request of the line replays on the hold address. A probe that wrote into a retained copy of the line before that inspection made the line dirty, and the inspection then finds it dirty and leaves it cached and poisoned, as the specification requires. The invalidation therefore needs no write-back and takes no WBB credit. It counts down occupancy, the line count and, for a retained copy, its pointer, like a walker invalidation. A line in P2 or P3 does not make it busy (see the operations above), so requests that replay on the hold cannot keep it waiting.

A report must always find an idle slot, so every read for a requester takes a place at its grant. The slots keep ``room``, the idle slots less the reads between their grant and their end (``i_read_grant`` up, ``i_read_release`` at P3 or ``i_read_done`` down, a report taking a slot). The slice registers grants and releases before they leave it, and the walker takes a grant off the room as soon as it sees it. While the room left is zero, ``o_read_hold`` stops the grant of reads and read probes in the slice's arbiter and nothing else. Reads are at least two cycles apart and a read counts until the cycle after its data, so at most four are in flight at a grant and the hold never acts in error-free traffic; it acts only while several poisoned lines wait. A slot can only wait on a read probe, which the hold stops, when the line has a probing MSHR, and the probe queue holds two, so four slots always make progress. Their operations need no bank, return path or credit and go ahead of every walk operation. A probe stopped by the hold keeps no resource from them or from the walk, so the hold cannot deadlock. The slots' idle state is part of the slice's ``o_idle``.

The hold on reads lasts at most 4,096 cycles, because every slot is idle again within 4,096 cycles of its report. Both bounds are assertions (``POISON_LIFE_MAX``). A slot can wait for three things, each of which ends: a walk slot that owns the way, whose own retries end as described above; an MSHR of the line, which no new request can renew while the line's address is held (that MSHR may be a probing read miss whose probe the hold stops, but the probe queue admits only two probing misses, fewer than the six slots, and the miss a slot waits for was granted after that slot's own read, so the hold leaves it room; the slice checks at elaboration that ``PROBE_DEPTH`` stays below ``POISON_SLOTS``); and the walker's port, which the slice's higher passes leave within a few cycles. The longest of these is a memory read under a full read queue, some hundreds of cycles at the longest memory latency of 400 cycles.

If set cooperation chooses the line as a victim in the cycles between the read and the hold, the inspection finds the way reserved. The line then never stays in the cache: the retention queue drops a clean line whose read-out shows the uncorrectable word, and an MSHR that takes it as a forwarded victim answers its targets without installing it.

``pt_maint_ctrl`` runs one walk at a time on every enabled slice. One maintenance command and one CAR command can be held while another walk runs, and a held CAR command starts first. It raises ``noretain`` and, for a CAR entry, the lock mask at the launch, and sends the walk start two cycles later (``START_LAG``), because the configuration reaches a slice's decisions through the register file's copy, the slice's capture and the slice's own stage, and the start through the slice's capture alone, so both arrive in the same cycle. A walker reports done only when its last write-back's credit is back, which puts the line in the write table. The controller then waits 2 cycles, takes the busy write slots, and completes when every one of them has been freed.

==============  =============================================================================
Status          Behaviour
==============  =============================================================================
``maint_busy``  from a maintenance request until it completes
``car_busy``    from a CAR entry, flush or discard request until it completes
``noretain``    from the start of every walk until it completes
``lock_mask``   ways 0 to N-1 from the start of the entry walk until a flush or discard exit
                completes, or until a keep exit request
``car_live``    from the completion of an entry until an exit request
``done``        one cycle when a maintenance command, entry, flush or discard completes
==============  =============================================================================

Errors and counters
-------------------

Each slice reports four error sources a cycle (``o_err``): the data array twice (uncorrectable words of the older and of the younger half decoded in the cycle, with ``dop.addr``), the tag lookup (parity or uncorrectable meta code) and the MSHR file (fills with an error). ``o_corrected`` counts the corrected words of both halves decoded in the cycle, 0 to 8. The memory port reports write responses with an error. The register file keeps the log and counts and fills the slice field from the source. The slice fills the field of its tag and fill reports with its own number from ``i_slice_id``, and a data report's field holds the report's word count, as described below. ``ERR_INJ`` reaches the slice as ``inj_t``; the slice routes a data injection to the data array and a tag injection to the tag array, and ``o_inj_done`` pulses in the cycle after a data row's bits were flipped and two cycles after a tag entry's. The tag source leaves through a flop of its own at the slice's pin, so a tag error is reported one cycle later than the stage that picks it. The data and fill sources and ``o_corrected`` leave from the registers that form them.

Each slice reports its counter events at P3 in ``slice_evt_t``: a home hit or allocating home miss of an access when it is performed, a line installed (``occ_inc``) or removed (``occ_dec``, by displacement or any invalidation) with its stored partition, a retention install and a probe hit. A tag entry whose meta code is uncorrectable is removed without reading its valid bit or partition from the entry, so the slice keeps them in its state RAM as well, which keeps ``STATUS.EMPTY`` and the occupancy exact. Its retained bit and source set then come from the retention record beside the entry, which keeps the pointer counts exact.

Data array errors and injection
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The slice captures ``inj_t`` at its pin, and the data array forms the flip mask and its armed flag from that copy in a register stage of its own, two cycles after the register file's output flop. The first data row written afterwards by any write (either row of a whole-line write or install, or a write-back row of a partial write) is stored with BIT_A, and BIT_B when ``two_bits`` is set, inverted after encoding. When rows of several commands are written in one cycle, the oldest command's row takes the flips. ``o_inj_done`` pulses from a flop in the next cycle, and the array ignores the arming until its copy of ARM drops, so one arming corrupts exactly one row however long that copy lags the register file (``a_inject_once_an_arming``). The register file captures the pulse and clears ARM, so ARM reads clear three cycles after the flipped row is written, within the 4 the specification allows. A partial write writes its low row 4 cycles and its high row 5 cycles after its P3, and a whole-line write or an install writes its rows 1 and 2 cycles after its P3. ``o_idle`` rises no earlier than 2 cycles after the last P3 and ``STATUS.IDLE`` one cycle after it, so ARM clears at most 5 cycles after ``STATUS.IDLE`` rises, well inside the 16 cycles the specification allows.

Each decode lane reports the half it corrects, for reads of every destination and for the merge read of a partial write. A half with an uncorrectable word becomes one report of kind ``ERR_DATA_UE`` with the command's set, way and ``dop.addr`` and the syndrome of the lowest uncorrectable word. For a retained copy the command's set is the destination and ``dop.addr`` the line's own address, whether it is read by a probe or as a victim. The merge read of a partial write is decoded before the merge, so every uncorrectable word it reads is counted and reported, also one that the write covers whole and so clears. Its slice field holds the number of uncorrectable words in the half minus one, which the register file adds to the count before it replaces the field with the source slice. A partial write followed one cycle later by a read on another bank puts two halves in one cycle, so each lane has its own source: the older command's half (lane 1) goes out on the first, the younger's on the second, both registered. No report waits and none is dropped, and the corrected words of both lanes are summed into ``o_corrected`` in the same register stage.

A read for a requester (``DDST_RESP``) raises ``o_read_done`` in the cycle after its second half, and ``o_poison_valid`` with the set, way and line address when either half held an uncorrectable word. The line may be clean or dirty; the set walker finds out.

A tag error is reported by the pass that removes its entry, on ``o_err`` two cycles after that pass's P3. That stage picks the failing entry of a select or an inspection from its own copy of the P3 entry select, which keeps the load of the P3 entry select at one flop per bit. The pass is a tag-error invalidation whose write went ahead at P1, the walker's invalidation of a way whose inspection failed, or a select pass that takes a failing way as its victim, whose install then overwrites the way. A lookup raises no invalidation for a failing way that is reserved or held, because its select or its walker reports it. Because the raised invalidation is taken at P0 at once, the lookup carries the entry's stored tag and syndrome beside it through P1 to P3. Bit 0 of the syndrome is the tag parity mismatch, bits 5:1 the meta Hamming syndrome and bit 6 the overall meta parity mismatch. A walker inspection reports valid and partition from the state RAM and the retained bit and source set from the corrected meta code, or from the retention record where that code is uncorrectable.

Memory port, error log and counters
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A write response with BRESP other than OKAY is reported in the next cycle as ``ERR_MEM_WRITE``, with the slice from BID, the line address and set held in the write's table slot, way 0 and BRESP in the syndrome. ``o_wr_busy`` is the write table's valid vector, and ``o_wr_free`` pulses a slot's bit in the cycle its busy bit drops. The check of a write-back against the write table is registered: a queue head is offered only from its second cycle at the head, so its address is in the compare a cycle before the offer, and a slot released by a B blocks its line for one extra cycle. A slice that sends write-backs back to back loses no rate to this, because W takes two cycles a line.

A read is compared with the write table as it moves from its slice's read queue into the port's input queue (two entries a slice), and each entry keeps its match vector current from then on. A write whose line matches sets its slot in the vector as it enters the table, and a B clears its slot. The vector and the entry's blocked bit are flops, and each cycle they equal a compare of the read's line with the table as it stands, so a read waits for the same writes that a compare at the head of the queue would find, and the slice arbitration, the parking slot and the issue queue start from flops. Three details keep the late signals short:

- The entering and held reads are compared with every slice's offered write (the head of its write-back queue), and the write path's grant only selects the result.
- The blocked bit is formed without decoding BID. For each bit of the slot number, the match vector is ORed over the slots whose bit is 0 and over those whose bit is 1, and BID selects, for each bit, the half that cannot hold the released slot. The read stays blocked when any selected half has a match.
- A copy of each entry's valid bit enables the loads of the free entries, so the valid bits drive only the control logic.

The parking slot keeps its read's vector current in the same way, so a write of the line that enters the table while the read is parked holds the read until that write's B too. An empty parking slot copies the head's vector, with the slot of a write entering in that cycle, so its valid bit, not the late fill, selects what the vector loads. Assertions compare every held vector with the table in each cycle.

A later write of a parked read's line comes from the read's own slice, because a line lives in one slice. This happens when the MSHR that sent the read has let go of the line, as in parallel probe mode, where a probe hit drops the entry while its read may still wait behind an earlier write. The retained copy can then be evicted or cleaned, or a no-allocate write of the line can follow once the copy has gone. Such a write enters only after the B of the earlier write, so it meets the read when the read is free to go but has not yet been granted, or has been granted and waits for AR.

A granted read can no longer wait, because AXI4 does not let the port withdraw an AR. Two rules keep a write of its line out of the table from the grant to the AR handshake:

- A read that is free to go is not granted while its slice offers a write of the same line. The write can then be taken in the same cycle, and the read waits for its B. The compare with the offered line is a flop, which is safe because a queue head is offered only from its second cycle at the head.
- The read path flags, in a flop, each slice whose offered write matches a read of that slice in the issue queue or granted in the cycle, and the write path leaves that slice out of its arbitration. A read taken by AR holds the write for one cycle more.

With these, no AR leaves while a write of its line is in the table, which ``a_read_after_write`` in ``pt_mem_port`` checks at every AR. The issue queue is kept in ``pt_mem_rd_path`` itself (two entries), because the hold compares every entry.

``pt_err_log`` captures the seventeen sources straight from their wires and picks the lowest valid one: slice s source k is numbered 4s + k (older data half, younger data half, tag, fill), and the memory port is 16. A cycle can bring 41 uncorrectable and 32 corrected words, and both counts take them in one addition. The report is logged when ``ERR_STATUS.VALID`` is clear after any write-one-to-clear of the same cycle; every other report of that cycle, and any report while VALID stays set, sets OVERFLOW. The counts lag the reports by two cycles, saturate, and a write to ``ERR_COUNT`` drops the increments still on their way. ``pt_counters`` captures the four slices' events straight from their wires, sums each kind per partition in a second stage and adds the sums in a third. Each 32-bit event counter adds its sum to its low 16 bits, and the carry selects the high half plus one, which a register holds ready, so no carry runs through all 32 bits and the count is exact in every cycle. A ``CNT_CLEAR`` write is registered before it reaches the counters, because the APB access cycle arrives late and the clear drives every counter flop. In the cycle after the write, the miss, hit and retention counters read zero, the sums of that cycle's capture stage are dropped, and the counters are zeroed at its end. The counts that follow are exactly those of a clear taken in the write's own cycle.

The register file decodes PADDR in the APB setup phase into one-hot select flops, and takes PWDATA and PSTRB there as well. In the access phase each register is enabled by its own select, full strobes and its own value check, while PSLVERR is still formed from the whole decode, so the access-phase timing seen on APB is unchanged. PRDATA, and whether PSLVERR takes the write checks or the unmapped-read check, come from flops set in the setup phase alone, so PSEL and PWRITE of the access cycle reach neither the read multiplexer nor the 32 data outputs. Only PSEL and PENABLE gate PSLVERR. The decode and the setup-phase copies sit in ``pt_regs_decode``, and the control, CAR, maintenance and injection registers with their command pulses in ``pt_regs_bank``. ``pt_regs`` keeps the value checks, the stash windows, the read multiplexer, the error log, the counters and the interrupts.

PREADY is low while the block reset or either of its stages is low and in the first cycle out of reset. The stages hold it off through the output enable (``i_out_en``), and ``i_rst_n`` gates it only at the pin. The decode takes its copies in the setup phase and again in every waited access cycle, so a transfer whose setup phase met the decode in reset completes with a full decode. Only the access cycle with PREADY high writes a register that outlives the reset, because a write decoded while a reset is on its way is cleared by that reset. The slices take the configuration from a register of the register file (``cfg_t``, with the stash windows zero, because no slice reads them) and each slice its injection from a register of its own, so no logic lies between these registers and the slice wires. An ``ERR_INJ`` write withholds the arming and ignores a done for ``INJ_QUIET`` (6) cycles, because a done of the previous arming can take that long to come back through the registers on both sides of the boundary. The same write copies ``ERR_INJ_BITS`` into the armed bits that the slices receive, so a later ``ERR_INJ_BITS`` write changes what the register reads but not an injection already armed.

A legal write of ``MAINT_CMD.START``, ``CAR_CMD.ENTER`` or ``CAR_CMD.EXIT`` becomes a one-cycle pulse in ``maint_req_t`` in the cycle after the access, with the walk command built from the registers (a keep exit is sent as a flush kind with ``exit_mode`` keep). A command just issued counts as busy for two cycles, so a following write cannot start a second command before the controller shows the first. A maintenance start is also refused while a CAR walk runs. Writes of ``CAR_CTRL`` and ``CAR_BASE`` are refused on the same CAR busy flag and while CAR is live, because the ingress and the slices take the window from these registers, not from the controller's copy of the command.

Slice boundary
--------------

``pt_slice`` is laid out once as a hard block and placed four times, in the corners of the block with its port edge facing a central channel that holds the ingress, both crossbars, the memory port, the registers and the maintenance controller. Its set walker, walk issue stage and poisoned-line slots sit inside it, so the walker's holds, operations, results, drain counts and the read hold never leave the slice. Every wire between a slice and the channel runs from a flop to a flop: every slice output is driven straight from a flop, every slice input goes straight into a plain flop with no logic in front of it and no load enable, and the units in the channel keep the same rule on their side (where a load enable is allowed). Arbitration among slices or ports happens in front of the driving flop or behind the capturing flop, never between a pin and its wire.

No ready crosses the boundary. Every channel with back-pressure runs on credits: the sender holds a count of the receiver's free entries (``pt_credit_tx``), and the receiver captures the wire in a plain flop, writes its buffer from that flop and returns one credit, from a flop, for every entry it takes (``pt_credit_fifo``). A credit is back at the sender five cycles after it left at the earliest (``CREDIT_LOOP``), so a channel that must run at one transfer a cycle has at least five credits. Fills need no credit, because a slice takes every fill beat in the cycle it arrives.

==============  =========  ==================  ================  ===============================================
Channel         Direction  Payload             Credits           Receiver buffer
==============  =========  ==================  ================  ===============================================
line requests   in         ``line_req_t``      ``REQ_CREDITS``   slice input buffer, ahead of the arbiter
read halves     out        ``rd_resp_t``       ``RD_CREDITS``    response crossbar, one buffer per slice
write acks      out        ``wr_ack_t``        ``WACK_CREDITS``  response crossbar, one buffer per slice
memory reads    out        ``mem_rd_t``        ``MRD_CREDITS``   memory port, one read queue per slice
write-backs     out        ``wb_entry_t``      ``WB_CREDITS``    memory port, one write queue per slice
fills           in         ``mem_fill_t``      none              the slice's fill capture flop
==============  =========  ==================  ================  ===============================================

The memory port returns a write-back's credit only when the line has entered its write table, and the slice keeps the write-back in its hazard compare and in the walker's drain count until that credit arrives. A read of the line therefore always meets the write-back in one of the two, and a walk that ends after its last write-back's credit has every line of it in the write table, whose B responses the maintenance controller then waits for.

The slice's ports:

=========================================  =========  =====================================================
Port                                       Direction  Function
=========================================  =========  =====================================================
``i_clk``, ``i_rst_n``                     in         clock, and the block reset after its first stage
``i_slice_id``                             in         the slice's number, tied off outside, captured like configuration
``i_cfg``                                  in         configuration (``cfg_t``)
``i_mem_ready``                            in         synchronized memory-ready, for the walker's CAR entry
``i_req_valid``, ``i_req``                 in         line requests
``o_req_credit``                           out        one input-buffer entry freed
``o_rd_valid``, ``o_rd``                   out        read halves
``i_rd_credit``                            in         one crossbar read buffer entry freed
``o_wack_valid``, ``o_wack``               out        write acks
``i_wack_credit``                          in         one crossbar ack buffer entry freed
``o_mrd_valid``, ``o_mrd``                 out        memory reads
``i_mrd_credit``                           in         one memory port read queue entry freed
``i_fill_valid``, ``i_fill``               in         fill beats
``o_wb_valid``, ``o_wb``                   out        write-backs
``i_wb_credit``                            in         one write-back has entered the write table
``i_walk_start``, ``i_walk_cmd``           in         maintenance or CAR walk command (``walk_cmd_t``)
``o_walk_busy``, ``o_walk_done``           out        walk running, walk finished with its write-backs credited
``i_inj``                                  in         error injection armed for this slice
``o_inj_done``                             out        injection carried out
``o_err_valid``, ``o_err``                 out        error reports (``SLICE_ERR_SRC`` sources)
``o_corrected``                            out        corrected words this cycle
``o_evt``                                  out        counter events
``o_init_done``, ``o_idle``, ``o_empty``   out        initialization finished, nothing in flight, no valid line
=========================================  =========  =====================================================

``pt_slice`` has no parameter. Nothing inside the hard block takes the slice number as a parameter: it enters on ``i_slice_id`` and is captured like configuration, because the walker's CAR preset, the set/way selection and the error reports depend on it while one layout serves all four slices.

Configuration and injection reach each slice through a flop in the register file and a flop inside the slice. Everything the slice derives from its copy (the allocation masks, the pressure thresholds, the probe mode) is formed in a register stage of its own, so a register write reaches every decision of the slice four cycles after the APB access completes, ahead of any request whose address is accepted after that access.

The block reset reaches every flop through ``RESET_STAGES`` (2) register stages (``pt_rst_stage``): the first at the top, the second at each unit, inside the slices as in the channel. The whole block therefore enters and leaves reset on one edge, and no channel flop takes a value that a slice drove before its own reset. The AXI ready outputs and PREADY are low in every cycle in which ``i_rst_n`` or either reset stage is low, and the AXI readies stay low until every slice reports init-done from its output flop.

Channel side of the boundary
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The units around the slices keep the boundary's rule on their side. Every wire to a slice leaves a flop with no logic behind it, every wire from a slice ends in a flop, and each unit arbitrates in front of its drive flops or behind its capture flops:

==================================  =====================================================================
Slice wire                          Flop on the channel side
==================================  =====================================================================
line requests                       a ``pt_credit_tx`` for each slice in ``pt_req_xbar``, loaded from the
                                    round-robin pick among the ports
read halves, write acks             a ``pt_credit_fifo`` of each kind for each slice in ``pt_resp_xbar``,
                                    with the port arbitration behind them
memory reads, write-backs           a ``pt_credit_fifo`` of each kind for each slice in ``pt_mem_port``,
                                    with the read and write arbitration behind them
fills                               drive flops for each slice in ``pt_mem_port``
configuration, injection            one configuration register for all slices and an injection
                                    register for each slice in ``pt_regs``
memory-ready                        one register in ``pt_llc``, behind the synchronizer
walk start, walk command            the start flops and the command register of ``pt_maint_ctrl``
status, walk and injection done     capture flops in ``pt_llc`` for walk busy and done, injection done,
                                    init-done, idle and empty
error reports, corrected words      the capture stage of ``pt_err_log``
counter events                      the capture stage of ``pt_counters``
slice number                        tied off in ``pt_llc``
==================================  =====================================================================

A credit comes back five cycles after it left (``CREDIT_LOOP``). The request and read-half channels have six credits, so they run at one transfer a cycle. A slice sends at most one memory read every two cycles at the manager port's rate and one write-back every two cycles at the W rate, so four credits leave both channels room for the loop, and four write-ack credits cover a slice's share of the ports' write rate. A write-back's credit comes back only once its line is in the write table. A line that waits at the head of its queue for the B of an older write of the same line therefore keeps the credits of the write-backs behind it, and those stay in the slice, where its hazard compare still sees them.

``block_idle`` and ``block_empty``, which ``STATUS.IDLE`` and ``STATUS.EMPTY`` show and the slice-count rule of ``CTRL`` reads, need every port, every crossbar buffer, every memory port queue and every drive flop empty and every credit count of the channel at its full value, besides the captured idle or empty of every slice. A request or a write-back on its way between a slice and the channel is in no slice's own count. The slice's idle must likewise cover its input buffer and its own credit counts.

The block reset passes ``u_rst_slice``, which feeds the slices' ``i_rst_n``, and ``u_rst_channel``, which resets every unit of the channel, so the channel and the slices' own second stages leave reset on the same edge. ``unit_en`` is the AND of both stages. It holds every AXI valid and ready low, in both directions, in the ingress ports (``i_port_en``) and at the manager port, and it holds PREADY off in the register file. ``i_rst_n`` itself reaches only the pins: each handshake output is its inner signal gated by ``unit_en`` and then by ``i_rst_n`` in the last gate, so the input's fan-out stays off the units' logic and the pins are low in the two cycles before the reset reaches the units. In the first cycle of a reset, with ``i_rst_n`` low and both stages still high, a unit can take a transfer that its pin did not show. That is harmless, because the reset reaches every unit two edges later, no valid or ready pin shows the transfer, and every path from a handshake to the interrupt outputs passes at least three flops, so the register file's reset comes first. The ingress then keeps its readies low until every slice's init-done has passed its capture flop.

The unloaded read hit costs the same number of cycles as before the boundary, counted from the AR handshake in cycle 0:

===============================  =====  ==========================================================
Step                             Cycle  Against release 1.0
===============================  =====  ==========================================================
offer into the drive flop        1      as before: the splitter offers the line from the AR FIFO
                                        head, and the crossbar picks it into the slice's drive flop
slice wire into its capture      2      the ingress output register is bypassed (-1), the
                                        crossbar's output register becomes the drive flop (0), and
                                        the slice's capture flop is new (+1)
P0 in the slice                  3      as before
read half into the crossbar      --     the slice's output flop takes the place of the return
                                        queue's head register (0, in the slice)
crossbar to the reorder buffer   --     the capture buffer takes the place of the crossbar's output
                                        register (0)
===============================  =====  ==========================================================

The crossbar's arbitration in front of the drive flop starts from the read splitter's offer, which is formed from the AR FIFO head in the same cycle, so that path now carries the ports' round-robin pick and the request multiplexer as well. On the response side the reorder buffer takes its halves from the arbitration behind the capture buffers instead of from a register.

Assertions at the top check that every handshake pin is low while ``i_rst_n`` or either stage is low (``a_quiet_in_reset``), that a handshake at a pin is also one at the unit behind it (``a_port_take_inside``, ``a_manager_take_inside`` and ``a_apb_take_inside``), that a port's peer holds an offer until it is taken (``a_ar_stable``, ``a_aw_stable`` and ``a_w_stable``), that the channel drives no valid or credit onto a slice wire in reset (``a_no_slice_wire_in_reset``), and that every request credit is home once the slices have been idle and no request has left for ``CREDIT_LOOP`` cycles (``a_request_credits_home``). ``pt_credit_tx`` and ``pt_credit_fifo`` check their own counts, and ``pt_mem_port`` checks that a write-back's credit leaves only in the cycle after its line entered the table (``a_wb_credit_after_table``).

Slice side of the boundary
^^^^^^^^^^^^^^^^^^^^^^^^^^

``pt_slice`` is a shell around the pipeline (``pt_slice_core``). It holds the slice's reset stage, the configuration stage (``pt_slice_cfg``), the input buffer, the capture flops of the fills and the walk command, and the set walker with its poisoned-line slots. Every other flop at a pin belongs to the unit behind it, which drives or takes the wire directly:

=======================================  ==============================================  ==========================
Port                                     Flop at the pin                                 Cycles against release 1.0
=======================================  ==============================================  ==========================
``i_req_valid``, ``i_req``               input buffer's capture flop                     +1 to every request
``o_req_credit``                         input buffer's credit flop                      none
``o_rd_valid``, ``o_rd``                 return queue head, loaded on a credit           0
``o_wack_valid``, ``o_wack``             write-ack queue head, loaded on a credit        0
``o_mrd_valid``, ``o_mrd``               MSHR file's read register, loaded on a credit   0
``i_fill_valid``, ``i_fill``             fill capture flops, no enable                   +1 to every fill beat
``o_wb_valid``, ``o_wb``                 WBB drive flops, loaded after the data read     +1 to every write-back
``i_walk_start``, ``i_walk_cmd``         capture flops, no enable                        +1 to the walk's start
``o_walk_busy``, ``o_walk_done``         the walker's status flops                       0
``i_cfg``, ``i_mem_ready``, ``i_inj``    capture flops, then the configuration stage     +2
``o_inj_done``                           flop behind the array's and the lookup's flips  +1 for a tag flip
``o_err`` (tag source)                   report flop                                     +1
``o_err`` (data and fill sources)        the registers that form them                    0
``o_evt``, ``o_empty``                   event and empty flops                           +1
``o_init_done``, ``o_idle``              copy of the arbiter's done flop, idle flop      0
=======================================  ==============================================  ==========================

The payload flops of the requests, fills and walk commands take the pin in every cycle, so a valid pin drives only its own flop. The fill and the walk command are read only in the cycle their captured valid is set.

Each credit input is captured in the sender's credit flop before the count uses it. The senders count from ``RD_CREDITS``, ``WACK_CREDITS``, ``MRD_CREDITS`` and ``WB_CREDITS`` after reset, and a drive flop holds a valid for one cycle, one transfer a credit. A queue that is empty loads its drive flop straight from the entry pushed in the same cycle, which is also written at the tail and popped at once, so the flop replaces the register that used to show the queue's head and adds no cycle. The write-back buffer is the exception: its data sits in a RAM, so its drive flops load in the cycle after the read.

An unloaded read hit takes 9 cycles inside the slice, from the cycle the request is on ``i_req`` to the cycle half 0 is on ``o_rd``, and half 1 follows in the next cycle:

=========  ===============================================================
Cycle      Step
=========  ===============================================================
0          request on the pins, taken by the input buffer's capture flop
1          P0, the arbiter reads the capture flop through the buffer's bypass
2 to 4     P1 to P3
5          data command register
8          half 0 from the data array (``DATA_RD_LAT`` 3)
9          half 0 on ``o_rd`` from the return queue's head
=========  ===============================================================

Release 1.0 took 8 cycles over the same steps, from the request crossbar's output flop, which the arbiter read at P0 in the same cycle, to the return queue's head. The input buffer therefore adds one cycle, the read-half drive flop adds none, and the cycle taken out on the request side outside the slice keeps the unloaded hit within 16 cycles (``release_hit_latency_kinds``). Serial probes, MSHR answers and the miss path inside the slice keep their cycles, apart from the fill capture flop, which delays every fill beat by one cycle. The slice testbench checks the 9 cycles (seed 32).

The input buffer is a capture flop in front of ``REQ_CREDITS`` storage entries, and the request crossbar's ``REQ_CREDITS`` credits cover both. A request is seen at P0 in the cycle after it was on the pins, from the capture flop while the storage is empty and from the storage's head otherwise, and counts against the replay-queue limit only when the arbiter takes it. The captured request enters the storage unless the arbiter took it from the bypass. The buffer returns a credit, from a flop, in the cycle after each pop, so the credit loop is as long as before the capture flop (``CREDIT_LOOP``).

The head is picked by a one-hot select held in a flop, so the bypass adds no decode in front of P0. The storage's write enables come from the capture flop's valid and the tail pointer alone. A request popped from the bypass is still written into the free tail entry, but the tail does not move, so the late pop never reaches the enables of the storage's 3,749 bits. The channel side's read-half, write-ack, memory-read and write-back buffers are the same ``pt_credit_fifo``.

The configuration, memory-ready, injection and slice-number pins are captured in flops, and every value the slice decides on is formed from these copies in one register stage: the configuration itself, the allocation mask of each partition (the partition mask less the locked ways), the retention enable (``ret_enable`` and not ``noretain``), memory-ready, the tag injection's armed flag and flip mask, and the slice number. The data array forms its flip mask and armed flag from the captured injection in its own register stage. A change on these pins therefore reaches every decision of the slice in the same cycle, two cycles after it reaches the pins. The copies follow the pins in every cycle, in reset as well, and take no reset, so an injection armed while the block is in reset lands in the first tag entry written after it (way 0 of the first set of the initialization walk).

The slice registers ``i_rst_n`` once more with ``pt_rst_stage`` and resets everything inside it from that copy. The output valids, the credit flops, ``o_init_done``, ``o_idle`` and the walk status are all reset, so nothing leaves the slice while that copy is low (``a_quiet_in_reset``). Assertions disable on the same copy, so a testbench keeps them off until ``RESET_STAGES`` clock edges have passed in reset, because the stage holds no value before its first edge.

A few output flops also feed logic inside the slice. The unit behind each of them keeps a single gate on that load, which the layout can place at the pin:

======================================  ================================================
Output flop                             Load inside the slice
======================================  ================================================
``o_rd_valid`` (return queue)           the return queue's idle status
``o_wack_valid`` (write-ack queue)      the queue's idle status
``o_mrd_valid`` (MSHR read register)    the MSHR file's idle status
``o_wb_valid`` (write-back buffer)      the write-back buffer's idle status
======================================  ================================================

The input buffer's idle status, ``o_idle`` and the arbiter's request gate read copies of the credit flop, the walker's state and the init-done flop, and the fill error's slice number comes from a flop of its own, so those pins are driven by flops with no other load.

``o_idle`` is registered from the pipeline's idle state, an empty input buffer, no fill or walk start in the capture flops, a walker at rest and idle poisoned-line slots. The pipeline counts a sender as idle only with every credit home and nothing on its wire, so the slice is never idle while the channel still holds one of its transfers (``a_credits_home``).

Reset and initialization
------------------------

After reset each slice walks its 512 sets, writing every tag invalid and every state row to zero, and then raises ``o_init_done``. The ingress accepts nothing until ``i_accept_en`` (all slices done) is set.
