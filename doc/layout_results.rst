Layout results of the registered slice boundary
===============================================

These are the layouts of the RTL in which every wire between a slice and the central channel runs flop to flop with credits, the set walker lies inside the slice and the slice number comes in on ``i_slice_id``. Each was made with ``make pnr`` from ``syn/config.mk`` and ``syn/pt_llc.sdc`` on a shared machine. The slice runs with 3 layout threads and the unit rows with 1. Slack is in ps at 1,667 ps, at the slow (WC) and fast (BC) corners.

Slice
-----

``make pnr LAYOUTS=slice`` was started on this RTL and had reached global routing when these figures were taken. Its ports have 80% of the cycle outside the slice, so the slice itself has 333 ps at each port. The figures below come from the layout after the clock tree (``4_cts.odb``), timed at WC with placement wire estimates by ``syn/failing_paths.tcl``. The routed figures, the router's DRC count and the equivalence check will be in ``build/pnr/slice/check.txt`` and ``build/pnr/slice/equiv.txt``.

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

The timing repair after global routing may recover some of these, as it did in earlier runs, but not the port groups, whose delay is wire. Global routing is congested inside the slice, most of it between x = 200 and 550 um among the RAM macros, and about 7% of the reported overflow lies along the pin edge.

Whole block
-----------

The whole block's layout starts when the slice's flow ends, from the slice's final layout. Its results will be in ``build/pnr/top/`` (``flow.log``, ``check.txt`` and ``equiv.txt``). Its synthesis (293,625 cells and 40 register files around four slice boxes, 7.6 min and 2.0 GB) was run while the slice was laid out and is kept by the layout driver.

To check the floorplan before the slice was finished, the whole block was taken through floorplan, power grid and placement with an abstract of the slice written after its pin placement. That abstract has the slice's final size and pins but only placement-stage timing, so its slice port paths are not those of the final layout:

.. list-table::
   :header-rows: 1

   * - Stage
     - Result
   * - Die
     - 1,821.4 by 1,541.4 um, with a core of 2.79 mm2, 82% of it in the slices and RAMs
   * - Slices
     - R0, MX, MY and R180 in the four corners, with their pin edges facing a channel from x = 760.7 to 1,060.7 um
   * - Power grid
     - one block grid for each slice, with the M7 straps dropped onto the slices' M6 straps and no via left out

Unit layouts
------------

The RTL change makes these rows of ``syn/layouts.txt`` stale: ``wbb``, ``ingress_rd``, ``ingress_wr``, ``ingress_skid``, ``req_xbar``, ``resp_xbar``, ``slice_fifo``, ``slice_lookup``, ``return_queue``, ``regs``, ``maint_ctrl``, ``set_walker``, ``mem_port``, ``ingress``, ``mshr_file`` and ``data_array``. Every one is run again, one at a time on one thread, and none is removed. Each result appears in ``build/pnr/NAME/check.txt`` and ``equiv.txt``.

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
