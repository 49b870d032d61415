Physical design
===============

Poteau-LLC is laid out in the ASAP7 PDK with its SRAM macros, at one clock of 1,667 ps. The four slices hold most of the cells and RAM macros, so the slice is laid out whole as a hard block and placed four times in the layout of the whole block, one slice in each corner around a central channel that holds the rest of the logic. Every wire between a slice and that channel runs from a flop to a flop. Every unit is also laid out alone at full size, and every module lies inside at least one of these layouts. This guide describes the flow, the floorplans, the results and the paths that limit them. The README summarizes the sign-off figures.

Synthesis and timing
--------------------

You synthesize and time the whole block with ``make synth``. It synthesizes the block at the slow corner, with every net held to the cells' slew limit of 320 ps as the layout's repair holds it, and times the netlist with an ideal clock and wires estimated by fan-out. It then times hold at the fast corner. Synthesis runs on 4 threads, because the netlist depends on the thread count. On commit dde6153 it gave these figures:

===========  =================================================================================================================
Figure       Value
===========  =================================================================================================================
Cells        1,184,867 (278,869 registers), and 696 macros
Area         1,152,550 um2, of which 976,941 um2 in macros
Setup at WC  +40.3 ps, no failing endpoint
Hold at BC   +10.4 ps, no failing endpoint
Run time     20 min, beside a layout and a CI run
===========  =================================================================================================================

The worst endpoints are the memory port's ``bresp_rep_r`` from ``i_m_bid`` (+40.4 ps), the lookup's ``p3_r`` from the state array's segment select (+53.3 ps), the tag RAMs into the tag report (+55.3 ps) and the MSHR pass's ``mop_r`` into the walker's issue (+58.3 ps). The lookup's ``p3_entry_sel_r`` into the retention queue's ``offer_dest_r``, which missed by 106.6 ps before, meets by 79.7 ps. Its logic is unchanged, and the path ran through cells with fan-outs of 69 and 32.

A run on the same RTL with the slew limit left to the libraries missed setup by 149.2 ps, on the memory port's read-queue select into ``head_blocked_r``, whose flop drove 39 loads at a slew of 534 ps. Before that, without the changes below, the miss was 154.3 ps on 294 endpoints:

- The slice's probe offer into the replay queue's issue and the walker's issue (−154.3 and −77.8 ps) ran through the arbiter's bank checks, which waited on the probe queue's choice between its queued offer and a push's direct offer. The arbiter now makes the checks for both offers from their own flops and selects with a kept copy of the offer's valid flop, the replay queue selects its precomputed picks by the grant last, and the walker port's fields are selected by a kept copy of its valid flop.
- The reset input reached the write ingress's registers through the gating of every handshake (−102.9 ps). The reset input now gates only the handshake pins, and the units take an enable from the two registered reset stages.
- The APB access reached every event counter's clear (−84.3 ps in one run). The clear is now registered in the counters, with the same counts at the ports.

Single paths move by up to about 190 ps between runs whose RTL differs elsewhere, because the buffering of late, wide-fan-out signals differs, and a path with less slack than that can fail in another run.

Running the layout
------------------

``make pnr`` takes each layout of ``syn/layouts.txt`` through synthesis, the stock OpenROAD flow with the router, a check of the flow's reports (``syn/check_layout.sh``) and an equivalence check of the routed netlist against the RTL. Every layout reads ``syn/config.mk`` and ``syn/pt_llc.sdc``. You lay out a few of them with ``make pnr LAYOUTS="rob wbb"``, and the slice alone (about 224,000 cells and 164 macros) with ``make pnr LAYOUTS=slice``. The tools behind each step and their settings are described in ``tools/README.rst``.

The whole block is laid out by ``make pnr LAYOUTS=top`` once the slice has finished. The slice's layout is written out as an abstract (LEF, with M7 obstructed only by the slice's own M7 wires, and Liberty timing models at both corners) and placed as a hard block in each of the four slices. The logic outside the slices is laid out flat around them, and the final GDS takes each slice's own layout.

A finished layout must have every net routed, no router DRC violation, no negative setup or hold slack at the slow (WC) and fast (BC) corners, and a routed netlist that is equivalent to the RTL. Every port has separate minimum and maximum delays, and every endpoint must be timed.

To try the whole block before the slice has finished, set ``PNR_BLOCK_STAGE`` to a stage of the slice's flow (``4_cts``, say). The abstract is then written from that stage's database with wires estimated from the placement, into ``build/pnr/slice/abstract_STAGE/``, so that it is never taken for the abstract of the finished slice. Such an abstract carries no GDS, and the GDS merge of the whole block fails on the empty slices.

Slice floorplan
---------------

The slice's ports get 80% of the cycle outside the slice (``syn/pt_llc.sdc``), so that the wire to the channel keeps most of the cycle and the slice has 333 ps at each port. That budget holds only if the register of every port stands at its pin. The slice's floorplan is built for this in three steps.

The pins lie on the east edge, which faces the channel in the whole block. They take M4 and M6, at least 0.45 um apart on each layer (``IO_PLACER_H`` and ``PLACE_PINS_ARGS`` in ``syn/config.mk``), so that the port bits spread over the whole edge. With one layer and pins on every other track they had crowded into its top 300 um.

The RAM macros are placed by ``syn/slice_macros.tcl`` instead of the macro placer. The 64 data RAMs fill the west of the core in four tiers, two banks to a tier. The eight macros of a bank stand in pairs whose pin edges face a 20 um channel between them, and the pairs stand back to back. The 64 tag RAMs stand east of them in four columns of 16 (one column for each row of sets, the ways stacked), paired the same way, with the 12 state and SCT register files below them and the 24 fill-buffer register files above. Stacked macros stand 21 M4 pitches (1.008 um) apart, because the router left an M4 spacing violation and an M5 short at the pins next to every abutment of two tag RAMs. Each RAM is raised by less than a track pitch so that its M4 pins lie on the M4 tracks, which the router's pin access needs. The east of the core, about 150 um wide, holds no macro, so the logic and the pin wiring have that strip to themselves. The macro placer still runs after the script, and finds every macro fixed.

After pin placement and before global placement, ``syn/boundary_flops.tcl`` finds for every port the registers that it drives or that drive it. When there are at most two (``BOUNDARY_MAX_REGISTERS``) and no macro among them, it places them FIRM on the free sites nearest the pin, each in a slot as wide as the widest flop so that a later resize still fits, and the placer puts the logic around them. A port whose path reaches more registers is left to the placer. ``REPORTS_DIR/boundary_flops.rpt`` lists every port with its registers, the logic cells on its path and how far its register was moved.

The core utilization is 46%, which gives a die of 782.4 um on a side.

Whole-block floorplan
---------------------

The whole block's core is sized from the slice's abstract (``syn/config.mk``): a slice in each corner, a macro halo inside the core edge, a channel of 300 um between the two columns and a gap of 20 um between the rows. ``syn/block_place.tcl`` places the slices in the corners, R0 in the west column and MY in the east one, so that every pin edge faces the channel. No slice is mirrored about a horizontal axis, because that would move its pins on M4 and M6 off the tracks of one of the two layers, whatever the slice's height. Each slice is then moved by the least distance that puts its pins on the tracks of both layers. The halos round the slices are soft, because detailed placement refused the tap and end cells that the tap step had put under hard ones (DPL-0033). The block's own pins lie on the top and bottom edges at the channel's ends, and the other RAMs are left to the macro placer in the channel. The placer can leave two of them closer than its halo, and such RAMs are then moved apart as Macro pin edges describes.

The slice's abstract obstructs M1 to M6 over the whole slice and takes its M7 obstructions shape by shape from the slice's own M7 wires (``syn/block_obs.tcl`` and ``syn/block_abstract.sh``). The grid of the whole block (``syn/pdn_blocks.tcl``) runs M7 straps every 10.8 um over the slices and drops vias onto each slice's M6 straps where M7 is free. With the flow's own abstract, which obstructs M7 over the whole slice, the grid could not reach the slices' M6 straps.

Results
-------

The slice was laid out on commit 336d769, whose slice RTL is the current one, and the whole block on commit a0bb454 with that slice in all four places, on 4 and 6 layout threads on a machine shared with other runs. The slice is signed off. The whole block routes with no violation, is equivalent to the RTL and meets hold, but misses setup at both corners:

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells
     - Macros
     - Setup WC / BC
     - Hold WC / BC
     - DRC
     - Equivalent
     - Wall time
     - Peak memory
   * - slice (``make pnr LAYOUTS=slice``)
     - 279,343
     - 164
     - 45.3 / 186.2
     - 44.4 / 18.3
     - 0
     - yes, about 150 s
     - 25 min for the flow
     - 5.7 GB
   * - whole block (``make pnr LAYOUTS=top``)
     - 506,973 with the slices as 4 blocks
     - 4 slices, 40 register files
     - **−552.3** / **−24.8**
     - 59.7 / 24.7
     - 0
     - yes
     - about 75 min from synthesis to the equivalence, on a loaded machine
     - 6.6 GB

Slack is in ps at the slow (WC) and fast (BC) corners at 1,667 ps. Every net of both layouts is routed. The units laid out alone, most of them on earlier RTL, are listed at the end of this guide.

Slice
-----

The slice on commit 336d769 meets every check. Its RTL is that of the current slice:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells after synthesis
     - 221,712 cells (52,257 registers), 274,871 um2 with the 164 RAM macros
   * - Clock tree
     - 52,457 sinks, latency 715.3 to 745.1 ps, skew 29.8 ps
   * - Router
     - no violation at the end (35,018 after the first round), every signal net routed
   * - Final layout
     - 279,343 cells and 164 macros, 286,478.8 um2
   * - Setup
     - +45.3 ps at WC and +186.2 ps at BC, no failing endpoint
   * - Hold
     - +44.4 ps at WC and +18.3 ps at BC, no failing endpoint
   * - Equivalence
     - equivalent to the RTL, with the 164 RAMs compared at their pins
   * - Run time
     - 25 min for the flow on 4 threads, at a peak of 5.7 GB, on a machine shared with other runs

The worst setup path at WC runs from the slice's ``tag_err_r`` to an ``o_err`` pin, as in the layout of commit 6fa4597 (+64.9 ps), whose RTL differs in the set walker's memory-ready, the arbiter's two views of the probe offer, the replay queue's late grant select and the walker port's kept valid copy. The flow is deterministic: the same RTL and settings gave the same figures in two runs. The layout of commit 8b2de80, which had the lookup's change without the set walker's, met every check by only +5.7 ps at WC, with the tag RAM read into ``p3_r`` as its worst path (1,067 ps of logic through 16 gates, against 1,080 ps through 19 on commit d574251). The lookup compares the expected tag, its parity and the expected source set, registered at P1, with each stored entry beside the tag check, and the retention queue chooses its next offer with and without a push, so the late push from P3 only selects. The worst setup slack of the slice has moved by up to about 250 ps between runs of slightly different RTL.

The flow's settings for the slice come from its earlier layouts:

- With the RAMs left to the macro placer, the pins on M4 alone and the port registers left to the placer, the port registers stood up to 825 um from their pins behind chains of up to 23 buffers, setup missed by 497.4 ps after the clock tree, and global routing did not converge. This led to the floorplan of Slice floorplan.
- With the stacked tag RAMs abutting, the router left 73 violations, one at each abutment. The gap between stacked macros removed them.
- At the timing repair's default area price, every repair step stopped with setup failing and most of the core empty (RSZ-9933). On the same RTL the slice missed setup by 132.5 ps at that price and met it by 82.7 ps with the price of ``tools/README.rst``.

Whole block
-----------

The whole block on commit a0bb454 takes the slice of commit 336d769 as its hard block in all four slices, with the slice's final GDS in each. It routes with no violation, is equivalent to the RTL with the slices and RAMs compared at their pins (44 boxes), and meets hold at both corners (+59.7 ps at WC, +24.7 ps at BC). It misses setup by 552.3 ps at WC on 810 endpoints and by 24.8 ps at BC on 2, worst from ``i_rst_n`` to ``o_m_wvalid``, and the report check finds 84 endpoints that are not timed. The final layout holds 506,973 cells and 44 macros in 2,524,505.6 um2 with the slices. The clock tree reaches the slices' clock pins early to balance their own latency (792.2 to 1,443.9 ps, skew 651.7 ps).

The hold of the slice inputs is repaired again on the extracted wires after detailed routing (``tools/pnr_routed_hold.tcl``). The slice's timing model gives its inputs a hold time of about 450 ps at BC, and the repairs on estimated wires before routing had left 97 of them (the memory port's ``fill_r`` into ``i_fill`` and ``i_mrd_credit``) 3.2 ps short in the layout of commit 3d016d4, also with twice the hold margin. In this layout the routed design started at +4.1 ps, and one round of the repair took it to +24.7 ps. The repair leaves setup alone, because the clock misses by more than a tenth of its period.

The reset input now gates only the handshake pins, so the paths from it into the channel's registers (−637.0 ps into ``fill_r`` in the layout of commit 3d016d4) are gone, and the worst failing paths run from it to the handshake outputs, which the specification requires it to gate in the same cycle. The failing groups of the layout of commit 3d016d4 below show the paths that still need registers in the RTL; their figures are of that layout, which missed setup by 846.7 ps at WC and 168.7 ps at BC.

The 84 untimed endpoints are bits of the error log's ``slice_err_r``. Each slice ties 21 bits of ``o_err`` to constants, so its timing model has no arc to those pins, and the register bits that they feed have no path that reaches them.

In the layout of commit 3d016d4 the failing endpoints fell into 185 groups at WC and 9 at BC. At BC only the AXI and APB outputs that the reset input gates fail (−168.7 ps from ``i_rst_n`` to ``o_s_rvalid``). The worst groups at WC lie in the channel and at the block's own ports:

===============================================  ================================  =========  ======  ===========================  ========
Start                                            End                               Endpoints  Slack   Logic / buffers / wire (ps)  Distance
===============================================  ================================  =========  ======  ===========================  ========
``i_rst_n``                                      ``o_s_rvalid``                    5          −846.7  87 / 1,209 / 119             1,647 um
``u_resp_xbar.g_buffer.u_rd_buf.stored_r``       ``o_prdata``                      2          −766.2  345 / 1,306 / 143            1,092 um
``u_mem_port.u_rd.issue_valid_r``                ``o_pslverr``                     1          −741.1  420 / 1,277 / 123            791 um
``i_rst_n``                                      ``o_s_awready``                   5          −656.8  81 / 1,047 / 98              80 um
``i_psel``                                       ``u_regs.u_decode.pstrb_full_r``  1          −655.2  133 / 1,429 / 182            674 um
``u_regs.u_decode.o_sel_car_base_lo``            ``o_prdata``                      8          −651.4  439 / 1,122 / 149            763 um
``i_rst_n``                                      ``u_mem_port.fill_r``             1,051      −637.0  179 / 1,387 / 148            803 um
``u_regs.u_err_log.slice_valid_r``               ``u_regs.u_err_log.entry_r``      59         −631.6  386 / 1,654 / 153            415 um
``g_port.u_ingress.u_rob.u_r_fifo.head_r``       ``o_s_rdata``                     451        −535.4  118 / 1,362 / 106            696 um
``i_m_rdata``                                    ``u_mem_port.fill_r``             1          −432.0  47 / 1,384 / 82              637 um
``i_m_bid``                                      ``u_mem_port.bresp_rep_r``        29         −331.8  344 / 965 / 102              790 um
===============================================  ================================  =========  ======  ===========================  ========

The APB read data and PSLVERR are formed in the same cycle as the access from state across the channel (the response crossbar's read buffer, the memory port's read issue and the register decode) through the register file's read multiplexer, with the 500 ps port budget on the path. The block reset input gates the AXI valid and ready outputs and the memory port's fill registers in the same cycle, up to 1.6 mm away. The error log's capture feeds its log entry through 10 gates and 60 buffers. The ROB's read FIFO reaches the R data outputs over 0.7 mm, and the memory port takes ``i_m_rdata`` and ``i_m_bid`` through logic 0.6 to 0.8 mm from the pins. These paths need registers in the RTL.

Seven groups (764 endpoints) have a slice port at one end. In each the wire between the slice pin and a register of the channel runs 1.0 to 1.4 mm, because that register stands with the logic it serves rather than at the slice:

==================================  ==============================================  =========  ======  ===========================  ========
Start                               End                                             Endpoints  Slack   Logic / buffers / wire (ps)  Distance
==================================  ==============================================  =========  ======  ===========================  ========
``u_req_xbar.g_slice.u_tx.data_r``  slice ``i_req``                                 443        −586.0  0 / 1,919 / 122              1,382 um
``u_maint_ctrl.walk_cmd_r``         slice ``i_walk_cmd``                            143        −348.4  0 / 1,706 / 114              1,043 um
``u_regs.slice_cfg_r``              slice ``i_cfg``                                 160        −332.4  0 / 1,702 / 118              1,168 um
``slc_mem_ready_r``                 slice ``i_mem_ready``                           1          −151.2  0 / 1,529 / 106              1,039 um
slice ``o_rd``                      ``u_resp_xbar.g_buffer.u_rd_buf.capture_r``     11         −120.6  0 / 1,487 / 80               1,068 um
``u_rst_slice.rst_n_r``             slice ``i_rst_n``                               1          −85.8   11 / 1,424 / 122             1,295 um
slice ``o_err``                     ``u_regs.u_err_log.slice_err_r``                5          −84.5   0 / 1,405 / 82               1,019 um
==================================  ==============================================  =========  ======  ===========================  ========

These wires need the registers of the channel to stand at each slice's pins, as ``syn/boundary_flops.tcl`` does inside the slice, or a pipeline register on the wire with its credit count raised.

The groups come from ``syn/failing_paths.tcl``, which you run as the flow's ``RUN_SCRIPT`` in the layout's flow folder after ``make pnr``. It writes every group to ``6_final_failing_paths.rpt`` in the reports folder.

Data array
----------

The data array, laid out alone, fails setup at the slow corner by 133.3 ps on 312 endpoints, all into its RAM macros or out of its ports. The paths are mostly buffers on wires of 500 to 1,100 um across the 64 macros:

===============  ====================  =========  ======  ===========================  =========
Start            End                   Endpoints  Slack   Logic / buffers / wire (ps)  Skew (ps)
===============  ====================  =========  ======  ===========================  =========
``stage_r``      data RAM ``wd_in``    31         −133.3  294 / 1,079 / 278            −17
``i_dop``        data RAM ``wd_in``    198        −120.2  168 / 769 / 272              −19
``dec_r``        data RAM ``wd_in``    10         −101.0  521 / 509 / 362              −226
``i_dop``        data RAM ``addr_in``  62         −85.4   122 / 821 / 246              −5
``stage_r``      ``o_dres``            3          −57.4   164 / 679 / 277              −12
``i_dop``        data RAM ``ce_in``    4          −54.8   180 / 540 / 221              −222
``raw_r``        ``dec_r``             1          −33.5   836 / 445 / 247              −67
``inj_taken_r``  data RAM ``wd_in``    2          −22.3   303 / 700 / 346              −207
``i_dop``        data RAM ``we_in``    1          −15.4   87 / 656 / 146               −234
===============  ====================  =========  ======  ===========================  =========

Inside the layout of the whole slice the data array meets the clock.

Macro pin edges
---------------

The RAM macros have every signal pin on one vertical edge, on every other M4 track, and their own M4 supply rails end 0.1 um inside that edge. ``syn/macro_edges.tcl`` runs after macro placement and prepares each macro in four steps:

1. Each RAM that the macro placer left closer to another macro than the halo (``MACRO_PLACE_HALO``) is moved by the least distance that clears it, together with its cell halo (``syn/macro_spacing.tcl``). Side by side, two pin edges that face each other need twice the halo and two backs may touch. Corner to corner, the halo must be kept in x or in y. RAMs stacked in one column only must not overlap. Vertical moves are whole M4 pitches, so that the pins stay on their tracks. Macros that a floorplan script placed FIRM, such as the slice's RAMs and the slices themselves, stay where they are.
2. A macro whose pin edge faces another macro or the core edge across less than 4 um is flipped. None was in these runs, because the placer already turns each pin edge to its halo.
3. Each macro is shifted so that its pins lie midway between M5 tracks (``syn/macro_pins.tcl``).
4. An M5 routing blockage 1 um deep is put along every pin edge, so that the router leaves each pin on M4 and drops its via outside the blockage instead of onto the pin next to the rail ends.

The state array, which had 13 to 37 violations at these pins with the placement alone, now routes with none, and so does the slice with its 164 macros. The whole block, where the macro placer had left two of port 4's reorder-buffer RAMs with their pin edges 1.5 um apart, had 68 router violations between them without the first step and now routes with none. The final DEF leaves the blockages out.

Unit layouts
------------

The table holds every unit laid out alone at full size, on the RTL before the registered slice boundary. Slack is in ps at the slow (WC) and fast (BC) corners at 1,667 ps. Run time is the wall time of ``make pnr`` for the row (synthesis, layout and equivalence) on a shared machine, with 1 layout thread for the data and state arrays.

======================  ======  ======  ==========  ==================  =============  ===  ==========  ========
Layout                  Cells   Macros  Area (um2)  Setup WC / BC       Hold WC / BC   DRC  Equivalent  Run time
======================  ======  ======  ==========  ==================  =============  ===  ==========  ========
data array              49,181  64      226,192.3   **−133.3** / 390.8  52.9 / 23.4    0    yes         70 min
state array             1,851   8       2,499.2     683.1 / 853.8       88.9 / 40.9    0    yes         5 min
SCT                     1,061   4       1,274.5     749.4 / 876.0       89.3 / 41.2    0    yes         —
fill buffer             19,027  24      5,085.5     241.7 / 464.4       71.1 / 31.7    0    yes         —
data bank               2,639   8       27,862.8    320.1 / 728.5       109.8 / 66.3   0    yes         —
tag array               10,434  64      24,728.0    116.2 / 557.6       60.4 / 45.2    0    yes         —
slice lookup            37,472  76      31,596.2    273.4 / 700.9       46.6 / 15.2    0    yes         8 min
MSHR file               59,409  24      10,328.5    516.1 / 869.9       65.2 / 12.2    0    yes         7 min
ingress                 36,815  8       7,018.2     245.3 / 573.7       57.0 / 31.9    0    yes         —
reorder buffer          19,614  8       4,589.4     526.5 / 865.5       63.8 / 31.5    0    yes         —
write-back buffer       21,871  0       3,091.8     594.4 / 884.9       91.6 / 42.1    0    yes         —
memory port             36,787  0       4,519.4     244.2 / 450.0       79.9 / 36.1    0    yes         5 min
memory read path        16,652  0       1,938.0     393.3 / 796.5       75.3 / 34.3    0    yes         3 min
memory write path       17,531  0       1,933.1     214.6 / 440.0       89.0 / 41.0    0    yes         —
write table             5,087   0       657.9       866.7 / 1,023.3     88.7 / 41.2    0    yes         —
ingress read            1,919   0       192.3       328.6 / 508.0       76.6 / 34.8    0    yes         —
ingress write           5,988   0       826.1       101.7 / 399.9       77.3 / 34.3    0    yes         —
ingress window          947     0       137.2       240.3 / 465.2       65.7 / 30.2    0    yes         —
ingress skid            82      0       11.5        908.2 / 1,040.2     92.4 / 43.0    0    yes         —
write tracker           5,191   0       724.2       592.2 / 891.0       73.3 / 34.4    0    yes         —
request crossbar        27,469  0       3,772.8     175.3 / 428.9       88.8 / 37.0    0    yes         —
response crossbar       10,043  0       1,204.5     155.4 / 419.1       98.7 / 45.2    0    yes         —
slice arbiter           6,546   0       658.7       25.0 / 346.4        89.8 / 39.7    0    yes         2 min
slice FIFO              385     0       53.1        737.4 / 961.3       94.7 / 43.6    0    yes         —
slice control           9,766   0       1,049.5     36.6 / 349.4        78.3 / 44.6    0    yes         2 min
probe queue             6,655   0       895.1       280.0 / 479.8       88.6 / 41.0    0    yes         —
victim path             4,165   0       487.3       106.8 / 397.8       75.1 / 34.1    0    yes         —
hazard CAM              11,611  0       1,232.7     114.0 / 394.7       123.0 / 58.4   0    yes         —
replay queue            22,065  0       3,117.3     404.3 / 796.0       88.5 / 40.8    0    yes         —
return queue            17,668  0       2,688.8     329.7 / 758.5       88.8 / 40.7    0    yes         —
MSHR entry              952     0       113.7       454.1 / 564.9       88.8 / 41.1    0    yes         —
replacement select      474     0       44.9        86.8 / 388.8        175.5 / 126.5  0    yes         —
SECDED decoder          518     0       62.4        42.2 / 366.4        170.2 / 125.1  0    yes         —
pressure array          17,393  0       2,412.3     38.5 / 347.6        67.7 / 31.1    0    yes         —
retention decision      648     0       62.5        89.7 / 385.8        179.5 / 130.1  0    yes         —
retention queue         7,112   0       893.5       570.4 / 879.3       84.9 / 39.5    0    yes         1 min
registers               12,159  0       1,730.1     151.9 / 418.1       71.3 / 35.6    0    yes         2 min
maintenance controller  1,949   0       267.7       622.5 / 908.7       81.2 / 36.3    0    yes         —
set walker              11,380  0       1,548.4     471.1 / 591.0       66.7 / 27.4    0    yes         2 min
synchronizer            11      0       2.5         1,038.5 / 1,107.6   90.1 / 41.6    0    yes         —
======================  ======  ======  ==========  ==================  =============  ===  ==========  ========

Cell counts include the buffers that the flow adds. The rows were laid out at different times:

- The slice lookup, set walker, memory read path, slice arbiter, memory port, slice control, MSHR file, registers and retention queue were laid out last, with the pin-edge blockages of Macro pin edges below, three or four layouts at once on one thread each (run time is the flow's).
- These rows were laid out without the timing repair's raised area price (``tools/README.rst``).
- The data array and state array were laid out with the blockages on the RTL before the fixes of the last design review, which changed the lookup's tag-error reports, the arbiter's read-hold credit, the set walker's operation lanes and the memory port's parking.
- The other rows are older, and their run time was not recorded.

The slice lookup, which had 11 router violations at the pins of its register-file macros before the blockages, now routes with none.

The registered boundary makes these rows stale, and each is laid out again, one at a time on one thread: ``wbb``, ``ingress_rd``, ``ingress_wr``, ``ingress_skid``, ``req_xbar``, ``resp_xbar``, ``slice_fifo``, ``slice_lookup``, ``return_queue``, ``regs``, ``maint_ctrl``, ``set_walker``, ``mem_port``, ``ingress``, ``mshr_file`` and ``data_array``. Each result appears in ``build/pnr/NAME/check.txt`` and ``equiv.txt``. The rows laid out again so far:

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells
     - Macros
     - Area (um2)
     - Setup WC / BC
     - Hold WC / BC
     - DRC
     - Equivalent
     - Run time
   * - write-back buffer (``wbb``)
     - 23,653
     - 0
     - 3,378.0
     - 738.7 / 957.2
     - 83.5 / 33.9
     - 0
     - yes
     - 8 min

Gate-level test
---------------

``make gate`` runs the synthesized netlist of the whole block from ``make synth``. Both runs below took the netlist of commit dde6153 (1,184,867 cells), beside a layout and a CI run:

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make gate``
     - passed. The netlist leaves reset from unknown register values with every control output known for 200 cycles (four-state), and ``smoke`` passes on it (two-state)
   * - ``make gate GATE_TEST=br3_car_slices``
     - passed. The reset check passes again, and the flush exit writes 4,096 lines, none outside the window and none twice, in 10,318 cycles (142 s with the build)

Before the first clock edge the interrupt outputs ``o_irq_err`` and ``o_irq_maint`` are still unknown. The reset check reports them there and requires every control output to be known only from the end of reset. On release 1.0 ``perf_hit_latency`` also passed on the netlist, with 15 cycles.
