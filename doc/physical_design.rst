Physical design
===============

Poteau-LLC is laid out in the ASAP7 PDK with its SRAM macros, at one clock of 1,667 ps. The four slices hold most of the cells and RAM macros, so the slice is laid out whole as a hard block and placed four times in the layout of the whole block, one slice in each corner around a central channel that holds the rest of the logic. Every wire between a slice and that channel runs from a flop to a flop. Every unit is also laid out alone at full size, and every module lies inside at least one of these layouts. This guide describes the flow, the floorplans, the results of every run and the paths that limit them. The README summarizes the sign-off figures.

Synthesis and timing
--------------------

You synthesize and time the whole block with ``make synth``. It synthesizes the block at the slow corner and times the netlist with an ideal clock and wires estimated by fan-out, and then times hold at the fast corner. The last run, on the registered boundary with the credit receiver's capture flop and the register file's decode on its wake-up flop, gave these figures:

==========================  ==============================================================================
Figure                      Value
==========================  ==============================================================================
Cells                       1,176,154, and 696 macros
Area                        1,151,424 um2, of which 976,941 um2 in macros
Setup at WC                 **−88.7 ps** on 1 endpoint (TNS −88.7 ps)
Hold at BC                  +10.1 ps, no failing endpoint
Run time                    18 min on 3 threads and 1.8 min of hold timing, on a loaded machine
==========================  ==============================================================================

The failing endpoint is the memory port's ``u_rd.head_blocked_r``, behind a read queue's select ``sel_r`` with a fan-out of 39 and 20 gates. The same path met the clock by 38.5 ps in the run before, which shows how far single paths move between runs. The next paths had 17.1 ps (the MSHR pass command into the write-ack queue's reservation) and 25.1 ps (the state array's segment select into the lookup's ``p3_r``).

The run before it, without the register file's change, failed by 67.7 ps on 32 endpoints. All of them started at the block's reset input, which reached the APB ready (``o_pready``) through two gates, and the ready enabled the register writes, so ``i_rst_n`` reached the stash windows' ``win_r`` through 7 gates and the 500 ps input budget. The register file now decodes an access on its wake-up flop alone and holds ``PREADY`` and ``PSLVERR`` off with the output enable. That run gave 1,153,179 cells and hold +10.4 ps, and its next units were the memory port (+38.5 ps), the slice core (+54.3 ps), the port ROB (+77.2 ps) and the port window (+91.0 ps).

On release 1.0 the same target gave 1,046,770 cells, setup +31.7 ps (the retention queue's offer register) and hold +10.1 ps.

Single paths move by up to about 150 ps between synthesis runs of nearly the same netlist, because the buffering of late, wide-fan-out signals differs. A path with less slack than that can therefore fail in another run.

Running the layout
------------------

``make pnr`` takes each layout of ``syn/layouts.txt`` through synthesis, the stock OpenROAD flow with the router, a check of the flow's reports (``syn/check_layout.sh``) and an equivalence check of the routed netlist against the RTL. Every layout reads ``syn/config.mk`` and ``syn/pt_llc.sdc``. You lay out a few of them with ``make pnr LAYOUTS="rob wbb"``, and the slice alone (about 190,000 cells and 164 macros) with ``make pnr LAYOUTS=slice``. The tools behind each step and their settings are described in ``tools/README.rst``.

The whole block is laid out by ``make pnr LAYOUTS=top`` once the slice has finished. The slice's layout is written out as an abstract (LEF, with M7 obstructed only by the slice's own M7 wires, and Liberty timing models at both corners) and placed as a hard block in each of the four slices. The logic outside the slices is laid out flat around them.

A finished layout must have every net routed, no router DRC violation, no negative setup or hold slack at the slow (WC) and fast (BC) corners, and a routed netlist that is equivalent to the RTL. Every port has separate minimum and maximum delays.

To try the whole block before the slice has finished, set ``PNR_BLOCK_STAGE`` to a stage of the slice's flow (``4_cts``, say). The abstract is then written from that stage's database with wires estimated from the placement, into ``build/pnr/slice/abstract_STAGE/``, so that it is never taken for the abstract of the finished slice. Such an abstract carries no GDS, and the GDS merge of the whole block fails on the empty slices.

Slice floorplan
---------------

The slice's ports get 80% of the cycle outside the slice (``syn/pt_llc.sdc``), so that the wire to the channel keeps most of the cycle and the slice has 333 ps at each port. That budget holds only if the register of every port stands at its pin. The slice's floorplan is built for this in three steps.

The pins lie on the east edge, which faces the channel in the whole block. They take M4 and M6, at least 0.45 um apart on each layer (``IO_PLACER_H`` and ``PLACE_PINS_ARGS`` in ``syn/config.mk``), so that the 2,690 port bits spread over the whole edge. With one layer and pins on every other track they had crowded into its top 300 um.

The RAM macros are placed by ``syn/slice_macros.tcl`` instead of the macro placer. The 64 data RAMs fill the west of the core in four tiers, two banks to a tier. The eight macros of a bank stand in pairs whose pin edges face a 20 um channel between them, and the pairs stand back to back. The 64 tag RAMs stand east of them in four columns of 16 (one column for each row of sets, the ways stacked), paired the same way, with the 12 state and SCT register files below them and the 24 fill-buffer register files above. The east of the core, about 150 um wide, holds no macro, so the logic and the pin wiring have that strip to themselves. The macro placer still runs after the script, and finds every macro fixed.

After pin placement and before global placement, ``syn/boundary_flops.tcl`` finds for every port the registers that it drives or that drive it. When there are at most two (``BOUNDARY_MAX_REGISTERS``) and no macro among them, it places them FIRM on the free sites nearest the pin, each in a slot as wide as the widest flop so that a later resize still fits, and the placer puts the logic around them. A port whose path reaches more registers is left to the placer. ``REPORTS_DIR/boundary_flops.rpt`` lists every port with its registers, the logic cells on its path and how far its register was moved.

The core utilization is 46%, which gives a die of 780.3 um on a side.

Whole-block floorplan
---------------------

The whole block's core is sized from the slice's abstract (``syn/config.mk``): a slice in each corner, a macro halo inside the core edge, a channel of 300 um between the two columns and a gap of 20 um between the rows. ``syn/block_place.tcl`` places the slices in the corners, R0 in the west column and MY in the east one, so that every pin edge faces the channel. No slice is mirrored about a horizontal axis, because that would move its pins on M4 and M6 off the tracks of one of the two layers, whatever the slice's height. Each slice is then moved by the least distance that puts its pins on the tracks of both layers. The block's own pins lie on the top and bottom edges at the channel's ends, and the other RAMs are left to the macro placer in the channel.

The slice's abstract obstructs M1 to M6 over the whole slice and takes its M7 obstructions shape by shape from the slice's own M7 wires (``syn/block_obs.tcl`` and ``syn/block_abstract.sh``). The grid of the whole block (``syn/pdn_blocks.tcl``) runs M7 straps every 10.8 um over the slices and drops vias onto each slice's M6 straps where M7 is free.

The floorplan was checked twice before a finished slice existed, each time with an abstract of the slice written from an early stage of its layout:

.. list-table::
   :header-rows: 1

   * - Check
     - Die
     - Slices
     - Result
   * - first slice floorplan, abstract after pin placement, through the power grid and placement
     - 1,821.4 by 1,541.4 um, core of 2.79 mm2, 82% of it in the slices and RAMs
     - R0, MX, MY and R180, pins on M4 alone, channel from x = 760.7 to 1,060.7 um
     - one block grid for each slice, with the M7 straps dropped onto the slices' M6 straps and no via left out
   * - second slice floorplan (780.3 um), abstract after placement, through macro placement
     - 1,884.7 by 1,604.7 um
     - R0, R0, MY and MY, moved by 0.236 um (south) and 0.084 um (north) onto the tracks, channel from x = 792.4 to 1,092.4 um
     - all 2,690 pins of each slice on the tracks of M4 and M6

Results
-------

The registered slice boundary is not signed off in layout. The layouts on it:

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells
     - Macros
     - Setup WC / BC
     - Hold WC / BC
     - DRC
     - Equivalent
     - State
   * - slice, first attempt
     - 218,859 after synthesis
     - 164
     - **−497.4** / — after the clock tree
     - +12.5 after the clock tree
     - not routed
     - not run
     - stopped in global routing
   * - slice, second attempt
     - 276,245
     - 164
     - 10.8 / 183.9
     - 44.1 / 17.1
     - **73**
     - yes
     - finished, fails on DRC alone; 285,140.7 um2
   * - whole block
     - 500,612
     - 4 slices, 40 register files
     - **−1,094.4** / **−297.8**
     - 57.3 / 3.7
     - 0
     - yes
     - routed, from the slice's clock-tree stage, without the slices' GDS

Slack is in ps at the slow (WC) and fast (BC) corners at 1,667 ps. The units laid out alone, most of them on the released RTL, are listed at the end of this guide.

Slice
-----

First attempt on the registered boundary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first layout of the registered boundary had the pins on M4 alone, every other track, the RAMs placed by the macro placer and the port registers left to the placer, at 50% utilization. It was stopped in global routing. Its ports have 80% of the cycle outside the slice, so the slice itself has 333 ps at each port. The figures below come from the layout after the clock tree (``4_cts.odb``), timed at WC with placement wire estimates by ``syn/failing_paths.tcl``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells after synthesis
     - 218,859, and 164 RAM macros
   * - Die
     - 748.7 um square at 50% core utilization
   * - Design area
     - 286,207 um2 after the clock tree, macros included
   * - Clock tree
     - 49,337 sinks, latency 782.6 to 813.9 ps, skew 31.3 ps
   * - Setup at WC
     - −497.4 ps on 4,993 endpoints (TNS −1,636.8 ns) after the timing repair
   * - Hold
     - +12.5 ps after the hold repair at the clock tree
   * - Global routing
     - 82,312 tracks over capacity after 7 of 30 extra rounds
   * - Wall time to the clock tree
     - 47 min, synthesis included, with a peak memory of 3.3 GB

The slice does not meet the boundary rule. Of the 71 groups of failing endpoints, 40 groups with 4,778 endpoints have a port at one end. They are flop to flop, but the register sits up to 825 um from its pin, and the wire takes a chain of up to 23 buffers and inverters. The register is placed among the logic that it serves, which lies across the slice, while every pin is on the east edge. The worst groups (logic, buffers and wire are the shares of the path's delay, and the distance is from start to end):

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Endpoints
     - Slack
     - Logic / buffers / wire (ps)
     - Distance (um)
     - On the path
   * - ``i_req_valid``
     - ``u_req_buf.entry_r``
     - 3,749
     - −497.4
     - 71 / 506 / 175
     - 717
     - the write enable of all six entries of the request buffer, 23 buffers
   * - ``u_core.u_wack_queue.out_r``
     - ``o_wack``
     - 9
     - −421.5
     - 1 / 472 / 186
     - 825
     - 20 inverters
   * - ``u_core.u_wbb.out_r``
     - ``o_wb``
     - 303
     - −401.8
     - 1 / 445 / 194
     - 818
     - 19 buffers
   * - ``u_core.tag_err_r``
     - ``o_err``
     - 37
     - −396.0
     - 0 / 443 / 181
     - 787
     - 19 buffers
   * - ``i_req_valid``
     - ``u_req_buf.count_r``
     - 3
     - −368.8
     - 111 / 413 / 107
     - 462
     - 3 gates, 17 buffers
   * - ``u_core.u_data_array.poison_r``
     - ``o_err``
     - 46
     - −365.1
     - 32 / 405 / 174
     - 794
     - 16 buffers
   * - ``u_core.u_return_queue.out_r``
     - ``o_rd``
     - 260
     - −333.5
     - 22 / 453 / 107
     - 398
     - 8 buffers
   * - ``i_walk_cmd``
     - ``walk_cmd_r``
     - 80
     - −316.7
     - 47 / 378 / 113
     - 485
     - 7 buffers, and the enable ``i_walk_start`` on the same registers fails by 254.0 ps
   * - ``i_rst_n``
     - ``u_rst.rst_n_r``
     - 1
     - −309.4
     - 0 / 400 / 145
     - 536
     - 7 buffers
   * - ``i_inj``
     - ``u_cfg.inj_in_r``
     - 10
     - −308.4
     - 0 / 413 / 166
     - 639
     - 8 buffers
   * - ``i_fill_valid``
     - ``fill_r``
     - 41
     - −298.4
     - 50 / 374 / 115
     - 512
     - the enable of the fill register, 12 buffers
   * - ``u_core.u_mshr_file.u_mem_rd.mrd_r``
     - ``o_mrd``
     - 39
     - −291.1
     - 14 / 440 / 90
     - 437
     - 10 buffers

The other port groups fail the same way, by 58.3 to 273.8 ps, down to ``i_cfg`` into ``u_cfg.cfg_in_r`` (−86.7 ps). The input ports whose register has an enable also fan out: ``i_req_valid`` enables all 3,749 entry bits of ``u_req_buf``, because ``pt_credit_fifo`` writes the wire straight into the tail entry, ``i_walk_start`` enables ``walk_cmd_r`` and ``i_fill_valid`` enables ``fill_r``.

The other 31 groups (215 endpoints) lie inside the slice and have the whole cycle:

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Endpoints
     - Slack
     - On the path
   * - tag RAM ``rd_out``
     - lookup ``p3_r``
     - 6
     - −275.8
     - 12 gates and 10 buffers over 386 um
   * - ``u_core.u_data_array.line_r``
     - data RAM ``wd_in``
     - 6
     - −229.5
     - 8 gates and 16 buffers over 660 um
   * - ``u_core.u_lookup.p1_cam_set_r``
     - ``u_core.inj_done_r``
     - 1
     - −224.6
     - 13 gates and 14 buffers over 339 um
   * - ``u_walker.wres_r``
     - ``u_walker.slot_in_range_r``
     - 4
     - −218.1
     - 20 gates over 199 um
   * - ``u_core.u_data_array.stage_r``
     - data RAM ``wd_in``
     - 13
     - −204.7
     - 5 gates and 21 buffers over 542 um
   * - ``u_core.u_lookup.p3_record_r``
     - ``u_core.u_ctrl.o_dop_valid``
     - 1
     - −183.9
     - 16 gates and 13 buffers over 307 um
   * - ``u_core.u_probe.offer_valid_r``
     - lookup ``p1_pass_r``
     - 17
     - −138.5
     - 15 gates and 14 buffers over 385 um
   * - ``u_req_buf.head_r``
     - lookup ``p1_pass_r``
     - 1
     - −114.3
     - 6 gates and 17 buffers over 343 um: the request buffer's read mux feeds P1
   * - ``u_core.u_lookup.p3_record_r``
     - ``u_core.u_retq.offer_dest_r``
     - 9
     - −97.8
     - 23 gates over 363 um

Global routing did not converge. After its 30 extra rounds 27,107 tracks were still over capacity, most of them between x = 200 and 550 um among the RAM macros, and about 7% along the pin edge on M6. The second attempt therefore places the RAMs in columns with channels, spreads the pins over two layers and the whole edge, and places the port registers at their pins (Slice floorplan).

Second attempt on the registered boundary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second attempt runs the floorplan of Slice floorplan on the RTL of commit d3b5a16, in which the credit receiver, the fills and the walk commands are captured in plain flops, by ``make pnr LAYOUTS=slice`` with 4 layout threads on a machine at a load average of about 21. The figures after the clock tree are those of the flow's report and of ``syn/failing_paths.tcl`` on ``4_cts.odb`` (placement wire estimates, propagated clock):

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells after synthesis
     - 216,682 (49,778 registers), and 164 RAM macros, 273,714 um2
   * - Die
     - 780.7 um square at 46% core utilization
   * - Port registers at their pins
     - 2,419, within 8.7 um of their pins. Left to the placer: ``i_req_valid`` (5 registers), and the 227 bits of ``i_cfg`` and 21 of ``o_err`` without a register in the slice
   * - Design area
     - 284,734 um2 after placement, 284,612 um2 after the clock tree, macros included
   * - Setup at WC after placement
     - 5,919 endpoints in 79 groups fail with an ideal clock, none of them at a port
   * - Clock tree
     - 49,978 sinks, 2,987 buffers, latency 761.5 to 791.3 ps, skew 29.8 ps
   * - Setup at WC after the clock tree
     - −189.0 ps on 237 endpoints in 15 groups (TNS −4,157 ps)
   * - Hold after the clock tree
     - no failing endpoint at WC or BC (205 hold buffers)
   * - Wall time
     - synthesis 4 min, floorplan and placement 24 min, clock tree 12 min (37 min to the clock tree), peak memory 3.7 GB

Against the first attempt, the failing endpoints after the clock tree fall from 4,993 to 237 and the worst slack from −497.4 to −189.0 ps. Three groups have a port at one end:

==================================  =====================  =========  ======  ===========================  ========  =====================================================================================
Start                               End                    Endpoints  Slack   Logic / buffers / wire (ps)  Distance  On the path
==================================  =====================  =========  ======  ===========================  ========  =====================================================================================
``i_req_valid``                     ``u_req_buf.valid_r``  1          −67.4   193 / 113 / 46               171 um    8 gates: the credit receiver's count adds the wire's valid (``count_nxt``), and its ``valid_r`` is formed from that count
``u_core.u_data_array.poison_r``    ``o_err``              1          −24.9   5 / 200 / 17                 3 um      the register stands at its pin, with 3 buffers to the port
``i_req_valid``                     ``u_req_buf.count_r``  1          −0.9    196 / 68 / 23                104 um    6 gates, the same count
==================================  =====================  =========  ======  ===========================  ========  =====================================================================================

``i_req_valid`` reaches five registers (the capture flop, the count and the valid flag among them), so ``syn/boundary_flops.tcl`` leaves it to the placer. The other groups lie inside the slice and have the whole cycle:

=====================================  ==============================================  =========  ======  ===========================  ========
Start                                  End                                             Endpoints  Slack   Logic / buffers / wire (ps)  Distance
=====================================  ==============================================  =========  ======  ===========================  ========
``u_core.u_ctrl.o_dop``                data RAM ``wd_in``                              3          −189.0  289 / 974 / 449              758 um
``u_core.u_data_array.stage_valid_r``  data RAM ``wd_in``                              27         −148.5  328 / 907 / 424              620 um
``u_core.u_data_array.dec_r``          data RAM ``wd_in``                              15         −106.6  521 / 855 / 273              217 um
tag RAM ``rd_out``                     ``u_core.u_lookup.p3_r``                        5          −102.3  996 / 410 / 105              345 um
``u_core.u_lookup.p2_pass_r``          ``u_core.u_lookup.p3_r``                        1          −89.1   941 / 569 / 133              189 um
``u_core.u_lookup.p3_entry_sel_r``     ``u_core.u_mshr_file.u_fill_buf.s1_valid_r``    1          −56.4   922 / 527 / 160              367 um
``u_core.u_probe.offer_valid_r``       ``u_core.u_lookup.p1_pass_r``                   176        −42.4   541 / 752 / 281              477 um
``u_core.u_lookup.p3_entry_sel_r``     ``u_core.u_mshr_file.u_fill_buf.s1_alloc_r``    1          −29.7   877 / 552 / 153              310 um
``u_req_buf.sel_r``                    ``u_core.u_arb.bank_busy_r``                    1          −13.9   632 / 745 / 188              216 um
``u_core.u_mshr_file.cmd_sel_q``       ``u_core.u_replay_queue.valid_r``               1          −13.0   719 / 571 / 210              184 um
tag RAM ``rd_out``                     ``u_core.u_lookup.u_tag_report.o_inval_valid``  1          −12.2   861 / 453 / 101              310 um
``u_core.u_data_array.stage_r``        data RAM ``wd_in``                              2          −8.0    428 / 812 / 309              418 um
=====================================  ==============================================  =========  ======  ===========================  ========

The data RAMs' write data is the worst of them. The operation from the slice control and the data array's staging registers reach the write data of all 64 data RAMs, whose tiers span 500 um by 770 um, and the repair buffers that wire with up to 44 buffers. The timing repair after global routing works on these groups next.

That run stopped at the start of global routing. The router found no access point for 20,024 of the 20,888 RAM pins (DRT-0073), because ``syn/slice_macros.tcl`` had placed the RAMs without putting their M4 pins on the M4 tracks, which the macro placer does. The script now raises each RAM by less than a track pitch onto the tracks, and the slice was started again from the floorplan with the same netlist. The figures above are those of the stopped run, and the rerun's placement differs only by that shift.

The rerun placed the same 2,419 registers at their pins (within 9.4 um) and reached these stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Result
   * - clock tree
     - 49,978 sinks, 2,249 buffers, latency 760.9 to 788.4 ps, skew 27.5 ps, 29 hold buffers. Setup −223.0 ps at WC (TNS −2,357 ps), no hold failure. 8.0 min at a peak of 3.8 GB
   * - global route
     - 6,036,629 um of wire. After its 30 extra rounds 2,642 tracks on 2,567 gcell edges are over capacity (1,950 of them on M6, the rest spread over M2 to M7), against 27,107 in the first attempt. The tightest gcell, at (584.8, 531.2) um between the tag columns, asks for 110% of what detailed routing can fill, and 0.3% of the die lies above 100%
   * - timing repair after global route
     - setup −4.2 ps at WC on 3 endpoints (TNS −16.9 ps), the worst ``u_req_buf.count_r`` behind ``i_req_valid``, then a data RAM's write data and the lookup's ``p3_r``
   * - detailed route
     - 73 violations left after 22 rounds (DRT-9910), from 38,890 after the first. 7.1 min at a peak of 5.8 GB
   * - final report
     - 276,245 cells and 164 macros, 285,140.7 um2, every one of 285,291 signal nets routed. Setup +10.8 ps at WC and +183.9 ps at BC, hold +44.1 ps at WC and +17.1 ps at BC, no failing endpoint

The rerun's flow took 59 min from the floorplan to the final report on a machine at a load average of about 20. It meets setup and hold at both corners, routes every net, and its routed netlist is equivalent to the RTL (4 min, the 164 RAMs compared at their pins). It fails only on the router's DRC. The slice's later RTL changes (the credit receiver's count and valid from flops, the data array's bank selects, the probe queue's offer multiplexer, the walker's range compare, the lookup's injection report and the slice control's forward compare) are not in this layout. All 73 violations lie at the pin edges of the four tag columns, 15 in each column, one at each abutment of two stacked tag RAMs: 60 are M4 spacing violations at the pin next to the abutment and 13 are M5 shorts against the pin-edge blockage at the same places (``syn/macro_edges.tcl``). ``syn/slice_macros.tcl`` now leaves a gap of 21 M4 pitches (1.008 um) between stacked macros. A third run with that gap, on the same netlist and in ``build/pnr_next/slice/`` so that the second attempt stays for the whole block, had reached global routing when this was written, with setup −40.4 ps at WC after the clock tree (TNS −214.5 ps), no hold failure and every RAM pin reached by the router's pin access.

Placement check of the second floorplan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The floorplan of Slice floorplan was first taken through placement on the RTL before the credit receiver's capture flop, with the flow of ``make pnr`` on 4 threads. Floorplan and placement took 18.5 min (global placement 9.4 min, at a peak of 3.0 GB), and the design area after placement is 283,683 um2 on a die of 780.3 um.

``syn/boundary_flops.tcl`` placed 1,792 registers within 6.8 um of their pins, which the placement without pins had left a median of 327 um and at most 885 um from them. Every one was still FIRM and within 3.0 um of the core edge after detailed placement. It left 876 port bits to the placer: the 227 bits of ``i_cfg`` and 21 of ``o_err`` that have no register in the slice (unused and constant), the 625 bits of ``i_req``, each of which reaches the 6 entries of the request buffer, and the three enables ``i_req_valid`` (3,756 registers), ``i_fill_valid`` (264) and ``i_walk_start`` (139). The pins took 1,391 slots on M4 and 1,301 on M6, at most 404 in any 100 um of the edge.

Timed after placement at WC with an ideal clock and placement wire estimates, before the timing repair of the clock-tree step, 4,806 endpoints in 48 groups miss setup, and no endpoint misses hold. No output port misses, and only three input groups do, each because its port reaches more than one register:

================  =====================  =========  ======  ===========================  ========
Start             End                    Endpoints  Slack   Logic / buffers / wire (ps)  Distance
================  =====================  =========  ======  ===========================  ========
``i_req_valid``   ``u_req_buf.entry_r``  3,721      −328.3  103 / 416 / 125              393 um
``i_fill_valid``  ``fill_r``             6          −281.4  43 / 395 / 138               567 um
``i_req``         ``u_req_buf.entry_r``  2          −38.0   57 / 188 / 91                322 um
================  =====================  =========  ======  ===========================  ========

The worst groups inside the slice run from the data array's staging registers and the slice control's data operation into the data RAMs' write data, over the width of the RAM tiers (``stage_valid_r`` −729.6 ps over 1,018 um, ``u_ctrl.o_dop`` −682.2 ps over 948 um, ``stage_r`` −410.6 ps over 623 um), and from the lookup's P3 record and the tag RAMs' read data into P3 and the retention queue (−259.7 to −11.1 ps). These have the whole cycle, and the timing repair of the later steps buffered such paths in the earlier runs.

Release 1.0
~~~~~~~~~~~

The slice was laid out twice on the RTL before the fixes of the last design review, twice on the RTL of commit f3f603b and once on the released RTL, each time by ``make pnr LAYOUTS=slice`` with the pin-edge blockages:

===  =========================================  ================  ========  ===========  =======  ===  ==================  ====================  ============  ========================
Run  RTL                                        Core utilization  Run time  Peak memory  Cells    DRC  Setup WC / BC       Failing endpoints WC  Hold WC / BC  Equivalent
===  =========================================  ================  ========  ===========  =======  ===  ==================  ====================  ============  ========================
1    before the fixes                           35%               68 min    5.2 GB       241,916  0    −135.3 / 303.3      2,760                 38.6 / 16.8   yes, in one run of 4 min
2    before the fixes                           50%               52 min    5.0 GB       235,419  0    31.0 / 358.1        0                     35.3 / 19.1   yes, in one run of 4 min
3    f3f603b                                    50%               38 min    4.9 GB       237,328  0    **−132.5** / 322.7  1,334                 41.7 / 16.6   yes, in one run of 6 min
4    f3f603b, repair at a higher area price     50%               60 min    5.4 GB       241,630  0    82.7 / 378.8        0                     35.3 / 11.1   yes, in one run of 7 min
5    released, repair at the higher area price  50%               38 min    —            233,415  0    **−162.3** / 309.9  1,221                 41.5 / 18.0   yes
===  =========================================  ================  ========  ===========  =======  ===  ==================  ====================  ============  ========================

Run 3 met every check but setup at the slow corner. In each of its repair steps the timing repair stopped with setup failing and most of the core empty, because at its default price further sizing cost more area than it was worth. Run 4 differs from run 3 only in that price (``tools/README.rst``), which lets the repair spend 20% of cell area for 1% of the period. Run 4 met every check. It has 4,302 more cells than run 3 and 446 um2 more area (0.2%, macros included), and its clock tree has a latency of 445 to 736 ps and 291 ps of skew.

Run 5 differs from run 4 only in the RTL, where the victim read-outs now take part in the slice's hazard compare (four more line compares in the hazard CAM). It meets every check but setup at the slow corner. Its worst path is again the CAR window end formed from ``i_cfg`` in one cycle (``i_cfg[249]`` to lookup ``car_end_r``, −162.3 ps), the group that failed in runs 1 and 3 and that run 4 met by 93.5 ps. The same settings thus pass or fail on this group from run to run. It must be fixed in the RTL by registering the configuration inputs inside the slice, together with the injection port, before the slice can be signed off. The failing groups of run 5 other than the worst path were not extracted.

The paths that failed in run 3 show where the margin is thinnest. The table groups them by start and end. Slack is the worst of the group at the slow corner. Logic, buffers and wire are the shares of the path's delay in run 3, and skew is the capture clock's lead on the launch clock, whose root for a port is the register that the SDC counts port delays from.

==============  =======================================  =========  ==============  ===========================  =========  ==========================================================================================================================================================================================================================
Start           End                                      Endpoints  Slack in run 3  Logic / buffers / wire (ps)  Skew (ps)  On the path
==============  =======================================  =========  ==============  ===========================  =========  ==========================================================================================================================================================================================================================
``i_cfg[209]``  lookup ``car_end_r``                     5          −132.5          1,207 / 29 / 19              −42        28 gates over 23 um, after the 500 ps input budget: the CAR window end is computed from the configuration in one cycle
``i_inj``       tag RAM ``wd_in`` (63 of the 64 macros)  1,327      −70.9           241 / 540 / 174              −221       7 gates and 25 buffers over 1,003 um: the injection mask reaches the write data of every tag macro unregistered
``i_wop``       ``o_req_ready``                          1          −27.8           442 / 103 / 78               −31        a combinational path between two ports, 13 gates over 225 um, with both 500 ps port budgets on it: the arbiter grants a new request only when no earlier source may go, and the walker's check uses its operation's fields
``i_cfg[414]``  ``o_wres``                               1          −11.8           300 / 188 / 148              −31        a combinational path between two ports, 7 gates and 4 buffers over 323 um, with both port budgets on it: the walker result leaves the slice control unregistered
==============  =======================================  =========  ==============  ===========================  =========  ==========================================================================================================================================================================================================================

Run 4 meets these groups by 93.5, 119.5, 112.3 and 162.3 ps, and its worst path runs from ``i_cfg[412]`` into the SCT RAM (82.7 ps). The first two groups also failed in run 1, by 135.3 and 122.3 ps, together with eleven groups that run 3 meets. Among those are the return queue's head select into ``o_rd`` (−115.8 ps) and the data array's ``line_r`` into the data RAM write data (−78.8 ps).

In run 3 the clock tree has a latency of 544 to 831 ps and 287 ps of skew. The RAM macros' clock pins sit at its short end, so paths into the macros lose about 220 to 260 ps to skew. Run 1 at 35% utilization gives a die of 887 um on a side, and 50% gives one of 743 um, which shortens the wires and the clock tree.

Whole block
-----------

Registered boundary, from the slice's clock-tree stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice's second attempt was still in its flow when the whole block had to start, so the whole block takes the slice at its clock-tree stage (``PNR_BLOCK_STAGE=4_cts make pnr LAYOUTS=top``), from the run of the slice that later stopped at global routing. Both are synthesized from the RTL of commit d3b5a16, so the register file's later decode on its wake-up flop is not in this layout. Its abstract has the final size and pins of the slice and timing models with placement wire estimates and the built clock tree. The slice has no M7 wire at that stage, so M7 is open over the slices (the stand-in ``pt_slice_detail.lef`` of ``build/pnr/slice/abstract_4_cts/`` says so), and the whole block carries no GDS of the slices, so its GDS merge cannot pass. The run uses 4 layout threads.

.. list-table::
   :header-rows: 1

   * - Stage
     - Result
     - Wall time
   * - abstract of the slice (two timing models, LEF)
     - written from ``4_cts.odb``
     - 7 min
   * - synthesis, the slices as boxes
     - 283,863 cells with 40 register files and 4 slice boxes, 52,544 um2 outside the slices (run beside the slice, 2.1 GB)
     - 4.5 min
   * - floorplan, macro placement and power grid
     - die 1,885.3 by 1,605.3 um, slices R0, R0, MY and MY, every slice pin on its track
     - 9.7 min
   * - placement
     - 551,212 standard cells with the tap cells, and 44 macros, design area 2,510,993 um2 (83% of the core with the slices), global placement 11.0 min at a peak of 4.4 GB
     - 15.5 min

Detailed placement stopped the first time on 39,120 tap and end cells under the hard halos that ``syn/block_place.tcl`` drew round the slices (DPL-0033). The halos are now soft, and the run was resumed from the placement before it with the halos of that database made soft.

After the resumed detailed placement the run reached:

.. list-table::
   :header-rows: 1

   * - Stage
     - Result
     - Wall time
   * - clock tree
     - 70,692 sinks (the slices' clock pins among them), 3,091 buffers, latency 901.9 to 1,697.0 ps with the slices' own latency, skew 795.0 ps, 1,992 hold buffers. Setup −1,164.2 ps at WC (TNS −343.9 ns), no hold failure. Peak memory 5.5 GB
     - 10.8 min
   * - global route
     - 9,163,273 um of wire on 488,446 nets. After 16 of its 30 extra rounds one track on M6 is over capacity, and no gcell lies above what detailed routing can fill (the tightest asks for 102%, in the channel at (914.3, 745.6) um)
     - 4 min
   * - timing repair after global route
     - setup −1,212.7 ps at WC (TNS −204.5 ns). The repair stopped with 927 ends missing, as it took the target to be out of reach (RSZ-9960). Peak memory 7.0 GB
     - 6.3 min
   * - detailed route
     - no violation left
     - 6 min
   * - final report
     - 500,612 cells and 44 macros, 2,513,689.7 um2 with the slices, every one of 510,111 signal nets routed. Setup −1,094.4 ps at WC on 1,095 endpoints and −297.8 ps at BC on 36, hold +57.3 ps at WC and +3.7 ps at BC
     - 2 min

The routed netlist is equivalent to the RTL with the slices and RAMs compared at their pins (4 min, 44 boxes). The run took 64 min of wall time from the abstract to the final report (30 min to the stopped detailed placement, 34 min from there), at a peak of 7.0 GB. The flow's steps after the resumed placement do not merge a GDS, and none could pass without the slices' own layouts.

Timed on the routed wires by ``syn/failing_paths.tcl``, 1,095 endpoints in 92 groups miss setup at WC and 36 in 5 groups at BC, and none misses hold. Ten groups (143 endpoints) have a slice port at one end, against 246 registers and ports with 14,330 endpoints after the clock tree on release 1.0. In each the wire between the slice pin and a register of the channel runs about 0.6 to 1.6 mm, because that register stands with the logic it serves rather than at the slice, and some have logic behind the pin:

===================================  ===========================================  =========  ======  ===========================  ========
Start                                End                                          Endpoints  Slack   Logic / buffers / wire (ps)  Distance
===================================  ===========================================  =========  ======  ===========================  ========
``u_req_xbar.g_slice.u_tx.data_r``   slice ``i_req``                              92         −911.4  0 / 2,281 / 142              1,439 um
slice ``o_wb``                       ``u_mem_port.g_queue.u_wbq.capture_r``       15         −480.7  0 / 1,880 / 76               1,212 um
``u_regs.slice_cfg_r``               slice ``i_cfg``                              9          −454.5  0 / 1,894 / 98               979 um
``u_req_xbar.g_slice.u_tx.valid_r``  slice ``i_req_valid``                        2          −403.6  0 / 1,465 / 152              1,453 um
``u_maint_ctrl.walk_cmd_r``          slice ``i_walk_cmd``                         16         −382.5  0 / 1,820 / 99               1,036 um
``u_rst_slice.rst_n_r``              slice ``i_rst_n``                            2          −213.3  0 / 1,565 / 164              1,574 um
slice ``o_wb_valid``                 ``u_mem_port.g_queue.u_wbq.valid_r``         2          −197.3  177 / 1,251 / 144            972 um
slice ``o_wack_valid``               ``u_resp_xbar.g_buffer.u_wack_buf.valid_r``  1          −90.1   183 / 1,182 / 97             1,137 um
slice ``o_wb_valid``                 ``u_mem_port.g_queue.u_wbq.count_r``         1          −43.2   260 / 1,150 / 52             909 um
slice ``o_err``                      ``u_regs.u_err_log.slice_err_r``             3          −36.9   0 / 1,281 / 39               613 um
===================================  ===========================================  =========  ======  ===========================  ========

The worst groups lie outside the slices, in the logic of the channel and at the block's own ports:

==========================================  ======================================  =========  ========  ===========================  ========
Start                                       End                                     Endpoints  Slack     Logic / buffers / wire (ps)  Distance
==========================================  ======================================  =========  ========  ===========================  ========
``i_pwrite``                                ``o_prdata``                            30         −1,094.4  149 / 1,437 / 122            0 um
``i_rst_n``                                 ``o_s_rvalid``                          5          −1,052.9  76 / 1,415 / 169             1,621 um
``i_psel``                                  ``o_prdata``                            2          −1,030.7  350 / 1,176 / 119            15 um
``u_mem_port.u_wr.count_r``                 ``o_pslverr``                           1          −876.2    444 / 1,317 / 188            902 um
``g_port.u_ingress.u_rob.u_r_fifo.head_r``  ``o_s_rdata``                           580        −743.2    157 / 1,527 / 90             463 um
``u_regs.u_err_log.slice_valid_r``          ``u_regs.u_err_log.entry_r``            50         −648.9    317 / 1,680 / 228            541 um
``i_rst_n``                                 ``o_m_wvalid``                          1          −628.2    80 / 974 / 181               1,613 um
``i_pwdata``                                ``u_regs.u_decode.pwdata_r``            12         −615.4    42 / 1,621 / 64              750 um
``g_port.u_ingress.u_wr.u_aw_fifo.head_r``  ``g_port.u_ingress.u_wr.check_high_r``  3          −571.8    771 / 1,236 / 99             283 um
``u_mem_port.u_wr.aw_ptr_r``                ``o_m_awaddr``                          8          −512.8    46 / 1,468 / 63              690 um
==========================================  ======================================  =========  ========  ===========================  ========

The APB read data and error are formed in the same cycle from ``i_psel``, ``i_penable`` and ``i_pwrite`` and from state across the channel (the memory port's write count), and the block reset input gates AXI valid outputs 1.6 mm away in the same cycle. These need registers in the RTL. At BC only the APB and reset groups fail (−297.8 ps from ``i_pwrite`` to ``o_prdata``). The wires between the slice pins and the crossbars, the memory port, the registers and the maintenance controller need the registers of the channel to stand at each slice's pins, as ``syn/boundary_flops.tcl`` does inside the slice, or a pipeline register on the wire with its credit count raised. The slice reset needs a register for each slice.

Release 1.0
~~~~~~~~~~~

The whole block was laid out twice, both times with run 1 of the slice as the hard block in all four slices. That layout was made from the RTL before the last changes to the lookup and to the slice number in the tag report, so the hard slice is not the current slice. The equivalence check of the whole block does not see this, because it compares the slices at their pins.

The first attempt stopped at the power grid. The flow's abstract of the slice obstructs M1 to M7 over the whole slice, so the grid of the whole block could not reach the slice's M6 supply straps. In the second attempt the abstract keeps one obstruction over the slice on M1 to M6 but takes its M7 obstructions shape by shape from the slice's own M7 wires (32,218 shapes). ``syn/block_obs.tcl`` writes them from the slice's routed database while the whole block is synthesized, and ``syn/block_abstract.sh`` splices them into the abstract. The grid of the whole block (``syn/pdn_blocks.tcl``) adds M7 straps every 10.8 um that run over the slices, and each slice's M6 straps get 3,068 to 3,665 vias for each supply from them. 3.1% of the length of those straps lies under the slice's M7 wires.

The second attempt ran with 6 layout threads and reached these stages:

=============================================================  ===================================================================================================================================================================================================================  ====================
Stage                                                          Result                                                                                                                                                                                                               Wall time at its end
=============================================================  ===================================================================================================================================================================================================================  ====================
synthesis, with the slice's M7 obstructions written alongside  276,165 cells and 40 register files outside the slices                                                                                                                                                               6 min
floorplan, macro placement and power grid                      core of 4.9 mm2, 65% of it taken by the slices and RAMs                                                                                                                                                              8 min
placement                                                      858,896 cells (122,347 of them tap cells), standard-cell density 4.7%, setup −3,605.7 ps at WC on 21,735 endpoints (TNS −23,923 ns), hold +1.3 ps at BC with an ideal clock                                          15 min
clock tree                                                     60,974 sinks, 3,312 buffers in 75 levels, latency 1,884 to 2,617 ps and skew 733 ps, setup −3,441.5 ps at WC on 22,011 endpoints (TNS −24,318 ns), hold +11.0 ps at BC                                               21 min
global route                                                   17,639,034 um of wire, with 40 gcell edges over capacity after 30 rounds. The repair after it added 204,600 buffers on 112,155 long wires, and the run was stopped while the global route was redone from the start  stopped after 45 min
=============================================================  ===================================================================================================================================================================================================================  ====================

Peak memory was 12.1 GB, in the timing repair after the clock tree.

Setup fails on paths between the slices' ports and the logic around them. The layout after the clock tree, timed again with placement wire estimates (worst slack −3,441.3 ps, against −3,441.5 ps in the flow's report), has 444 registers and ports that miss setup (22,010 endpoints), and 246 of them (14,330 endpoints) have a slice port at one end. The slices leave only M7 open over them, so these wires run round the slices, and the timing repair buffers them with chains of small buffers. The table gives the worst path of each slice port and the unit at its other end, down to the port ``o_init_done``, which has the most failing endpoints:

================================  ============================================  =========  ========  ================  ============================  =====================  =================================
Slice port                        Other end                                     Endpoints  Slack     Slice's own time  Buffered wire, placed / best  Distance / route (um)  Stages on the wire, placed / best
================================  ============================================  =========  ========  ================  ============================  =====================  =================================
``o_err``                         error log                                     239        −3,441.3  361               4,680 / 860                   2,171 / 2,428          2 / 0
``o_wb``                          memory write path                             1,240      −3,353.3  1,247             3,687 / 397                   952 / 1,780            2 / 0
``o_rd_valid`` to ``i_rd_ready``  another slice, through the response crossbar  3          −3,344.9  —                 3,944 / 394                   942 / 2,469            2 / 0
``i_inj``                         registers (injection)                         84         −3,297.9  1,258             3,559 / 914                   2,310 / 2,775          2 / 0
``o_wack`` to ``i_wack_ready``    another slice, through the response crossbar  4          −3,207.1  —                 3,706 / 393                   938 / 3,150            2 / 0
``o_wb_valid`` to ``i_wb_ready``  the same slice, through the memory port       4          −3,141.8  —                 3,478 / 0                     0 / 3,289              2 / 0
``o_rd``                          response crossbar ``rd_r``                    1,325      −3,097.7  1,203             3,455 / 661                   1,601 / 1,985          2 / 0
``o_rd`` to ``i_rd_ready``        another slice, through the response crossbar  1          −3,025.4  —                 2,872 / 433                   1,107 / 2,078          1 / 0
``i_fill``                        memory port ``fill_r``                        558        −2,717.8  401               3,884 / 1,055                 2,654 / 2,674          2 / 0
``o_wb_valid``                    set walker, through the memory port           16         −2,716.7  356               3,490 / 5                     12 / 3,310             2 / 0
``o_inj_done``                    registers (injection)                         1          −2,663.9  830               3,337 / 646                   1,571 / 2,338          2 / 0
``i_cfg``                         registers (configuration)                     774        −2,482.0  1,152             2,891 / 605                   1,516 / 2,170          1 / 0
``o_rd_valid``                    response crossbar arbiters                    10         −2,407.0  423               3,466 / 495                   1,233 / 2,066          2 / 0
``o_corrected``                   error log                                     15         −2,277.0  545               3,350 / 610                   1,521 / 1,538          2 / 0
``i_req``                         request crossbar skid buffer                  1,612      −2,274.7  931               2,894 / 828                   2,063 / 2,092          1 / 0
``o_wack``                        response crossbar ``wack_r``                  30         −2,078.6  621               3,019 / 648                   1,622 / 1,626          1 / 0
``i_fill_valid``                  memory port ``fill_valid_r``                  4          −2,067.7  900               2,728 / 916                   2,306 / 2,555          1 / 0
``i_rst_n``                       the reset port                                4          −2,003.5  1,056             2,099 / 720                   1,804 / 1,831          1 / 0
``o_mrd_valid``                   memory read path                              11         −1,756.9  306               2,993 / 698                   1,740 / 1,741          1 / 0
``i_mrd_ready``                   memory read path                              4          −1,580.2  645               2,434 / 516                   1,304 / 1,414          1 / 0
``o_mrd``                         memory read path                              424        −1,564.0  320               2,291 / 704                   1,754 / 1,978          1 / 0
``o_init_done``                   ingress and the AXI ready outputs             6,527      −1,258.1  345               1,933 / 751                   1,880 / 1,887          1 / 0
================================  ============================================  =========  ========  ================  ============================  =====================  =================================

All times are in ps at the slow corner. The slice's own time is the part of the cycle that the slice's timing model takes at the port, counted against the clock at the registers around the slice. For an output it runs from the clock edge to the port, and for an input from the port to the next clock edge. The buffered wire is the path's buffer and wire delay as placed, and the best figure is that of the best repeated wire over the straight distance (392 to 396 ps/mm on M7). A register costs 100.3 ps of clock-to-output and setup at this corner, so a wire between a register at the slice port and one at the other end has 1,566.7 ps. The stages column is the number of registers that the wire needs between them (the wire delay divided by 1,566.7 ps, rounded up, less one), and it ignores skew. The tree reached the slices' clock pins 651 to 781 ps before the registers around them, which lies within the hard slice's own clock latency (604 to 920 ps).

One register at each slice port would be enough only with wires near the best repeated wire, where the farthest pair in the table (``i_fill``, 2,654 um apart) takes 1,055 ps. As placed, the wires of the table take 1,024 to 2,179 ps per mm of route, and their routes are up to 3.4 times the straight distance between ends that lie apart, so one cycle reaches only 0.72 to 1.53 mm of route. The wires of these ports therefore need one or two register stages of their own between the slice and the crossbars, the memory port and the registers, on top of a register at each slice port.

Four groups are combinational from one slice port to another. A slice's ``o_rd_valid``, ``o_rd`` or ``o_wack`` reaches the readies of the other slices through the arbitration of the response crossbar, and its ``o_wb_valid`` reaches its own ``i_wb_ready`` through the memory port, so these paths cross the block twice in one cycle. Their readies must come from registers (a skid buffer at the crossbar input) before a stage count applies.

Some ports also take much of the cycle inside the slice. ``o_wb`` and ``o_rd`` leave 1,247 and 1,203 ps after the clock, and ``i_inj`` and ``i_cfg`` must arrive 1,258 and 1,152 ps before it, against about 100 ps for a register at the port, so those need a register at the port inside the slice. The other 198 failing registers (7,680 endpoints) lie in the logic round the slices, such as the walker's poison state to the APB outputs (−3,128.1 ps) and the error log's own registers (−3,074.9 ps).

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

The RAM macros have every signal pin on one vertical edge, on every other M4 track, and their own M4 supply rails end 0.1 um inside that edge. ``syn/macro_edges.tcl`` runs after macro placement and prepares each macro in three steps:

1. A macro whose pin edge faces another macro or the core edge across less than 4 um is flipped. None was in these runs, because the placer already turns each pin edge to its halo.
2. Each macro is shifted so that its pins lie midway between M5 tracks (``syn/macro_pins.tcl``).
3. An M5 routing blockage 1 um deep is put along every pin edge, so that the router leaves each pin on M4 and drops its via outside the blockage instead of onto the pin next to the rail ends.

The state array, which had 13 to 37 violations at these pins with the placement alone, now routes with none, and so does the slice with its 164 macros. The final DEF leaves the blockages out.

Unit layouts
------------

The table holds the last layouts of release 1.0, of the slice and the whole block among them, and every unit laid out alone at full size. Slack is in ps at the slow (WC) and fast (BC) corners at 1,667 ps. Run time is the wall time of ``make pnr`` for the row (synthesis, layout and equivalence) on a shared machine, with 3 layout threads for the slice, 6 for the whole block and 1 for the data and state arrays.

==================================  ============================  =================  =========================  =====================================  =============================  ==========  ==========  ======================================
Layout                              Cells                         Macros             Area (um2)                 Setup WC / BC                          Hold WC / BC                   DRC         Equivalent  Run time
==================================  ============================  =================  =========================  =====================================  =============================  ==========  ==========  ======================================
slice (released RTL, run 5)         233,415                       164                280,311.8                  **−162.3** / 309.9                     41.5 / 18.0                    0           yes         38 min
whole block, slices as hard blocks  862,175 after the clock tree  4 slices, 40 RAMs  3,243,539 with the slices  **−3,441.5** / — after the clock tree  — / 11.0 after the clock tree  not routed  not run     stopped in global routing after 45 min
data array                          49,181                        64                 226,192.3                  **−133.3** / 390.8                     52.9 / 23.4                    0           yes         70 min
state array                         1,851                         8                  2,499.2                    683.1 / 853.8                          88.9 / 40.9                    0           yes         5 min
SCT                                 1,061                         4                  1,274.5                    749.4 / 876.0                          89.3 / 41.2                    0           yes         —
fill buffer                         19,027                        24                 5,085.5                    241.7 / 464.4                          71.1 / 31.7                    0           yes         —
data bank                           2,639                         8                  27,862.8                   320.1 / 728.5                          109.8 / 66.3                   0           yes         —
tag array                           10,434                        64                 24,728.0                   116.2 / 557.6                          60.4 / 45.2                    0           yes         —
slice lookup                        37,472                        76                 31,596.2                   273.4 / 700.9                          46.6 / 15.2                    0           yes         8 min
MSHR file                           59,409                        24                 10,328.5                   516.1 / 869.9                          65.2 / 12.2                    0           yes         7 min
ingress                             36,815                        8                  7,018.2                    245.3 / 573.7                          57.0 / 31.9                    0           yes         —
reorder buffer                      19,614                        8                  4,589.4                    526.5 / 865.5                          63.8 / 31.5                    0           yes         —
write-back buffer                   21,871                        0                  3,091.8                    594.4 / 884.9                          91.6 / 42.1                    0           yes         —
memory port                         36,787                        0                  4,519.4                    244.2 / 450.0                          79.9 / 36.1                    0           yes         5 min
memory read path                    16,652                        0                  1,938.0                    393.3 / 796.5                          75.3 / 34.3                    0           yes         3 min
memory write path                   17,531                        0                  1,933.1                    214.6 / 440.0                          89.0 / 41.0                    0           yes         —
write table                         5,087                         0                  657.9                      866.7 / 1,023.3                        88.7 / 41.2                    0           yes         —
ingress read                        1,919                         0                  192.3                      328.6 / 508.0                          76.6 / 34.8                    0           yes         —
ingress write                       5,988                         0                  826.1                      101.7 / 399.9                          77.3 / 34.3                    0           yes         —
ingress window                      947                           0                  137.2                      240.3 / 465.2                          65.7 / 30.2                    0           yes         —
ingress skid                        82                            0                  11.5                       908.2 / 1,040.2                        92.4 / 43.0                    0           yes         —
write tracker                       5,191                         0                  724.2                      592.2 / 891.0                          73.3 / 34.4                    0           yes         —
request crossbar                    27,469                        0                  3,772.8                    175.3 / 428.9                          88.8 / 37.0                    0           yes         —
response crossbar                   10,043                        0                  1,204.5                    155.4 / 419.1                          98.7 / 45.2                    0           yes         —
slice arbiter                       6,546                         0                  658.7                      25.0 / 346.4                           89.8 / 39.7                    0           yes         2 min
slice FIFO                          385                           0                  53.1                       737.4 / 961.3                          94.7 / 43.6                    0           yes         —
slice control                       9,766                         0                  1,049.5                    36.6 / 349.4                           78.3 / 44.6                    0           yes         2 min
probe queue                         6,655                         0                  895.1                      280.0 / 479.8                          88.6 / 41.0                    0           yes         —
victim path                         4,165                         0                  487.3                      106.8 / 397.8                          75.1 / 34.1                    0           yes         —
hazard CAM                          11,611                        0                  1,232.7                    114.0 / 394.7                          123.0 / 58.4                   0           yes         —
replay queue                        22,065                        0                  3,117.3                    404.3 / 796.0                          88.5 / 40.8                    0           yes         —
return queue                        17,668                        0                  2,688.8                    329.7 / 758.5                          88.8 / 40.7                    0           yes         —
MSHR entry                          952                           0                  113.7                      454.1 / 564.9                          88.8 / 41.1                    0           yes         —
replacement select                  474                           0                  44.9                       86.8 / 388.8                           175.5 / 126.5                  0           yes         —
SECDED decoder                      518                           0                  62.4                       42.2 / 366.4                           170.2 / 125.1                  0           yes         —
pressure array                      17,393                        0                  2,412.3                    38.5 / 347.6                           67.7 / 31.1                    0           yes         —
retention decision                  648                           0                  62.5                       89.7 / 385.8                           179.5 / 130.1                  0           yes         —
retention queue                     7,112                         0                  893.5                      570.4 / 879.3                          84.9 / 39.5                    0           yes         1 min
registers                           12,159                        0                  1,730.1                    151.9 / 418.1                          71.3 / 35.6                    0           yes         2 min
maintenance controller              1,949                         0                  267.7                      622.5 / 908.7                          81.2 / 36.3                    0           yes         —
set walker                          11,380                        0                  1,548.4                    471.1 / 591.0                          66.7 / 27.4                    0           yes         2 min
synchronizer                        11                            0                  2.5                        1,038.5 / 1,107.6                      90.1 / 41.6                    0           yes         —
==================================  ============================  =================  =========================  =====================================  =============================  ==========  ==========  ======================================

Cell counts include the buffers that the flow adds. The rows were laid out at different times:

- The slice lookup, set walker, memory read path, slice arbiter, memory port, slice control, MSHR file, registers and retention queue were laid out on the current RTL with the pin-edge blockages of Macro pin edges below, three or four layouts at once on one thread each (run time is the flow's).
- The slice was laid out with the same blockages on the current RTL, with the timing repair allowed to spend more cell area for speed (``tools/README.rst``). The other rows were laid out without that setting.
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

``make gate`` runs the synthesized netlist of the whole block from ``make synth``. On the netlist of the registered boundary (1,153,179 cells) it leaves reset from unknown register values with every control output known for 200 cycles (27 s, four-state), and the top-level test ``smoke`` passes on it (202 s with the build, of which the run took 3 s, two-state). ``make gate GATE_TEST=br3_car_slices`` passes on the same netlist (a flush exit of 4,096 lines, none outside the window and none twice, in 10,316 cycles). It took 4.5 min with the build, of which the run took 169 s, at a peak of 4.3 GB. On release 1.0 ``perf_hit_latency`` also passed on the netlist, with 15 cycles.
