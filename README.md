# Poteau-LLC

Poteau-LLC is a 2 MiB, four-slice, 16-way last-level cache with 64-byte lines, written in SystemVerilog. It sits between the AXI fabric of a Wi-Fi 7 access-point SoC and its DDR controller, as a memory-side cache: the application cluster keeps its own coherence.

```
 cluster  radio0 radio1 radio2 packet           APB4      mem_ready
    |       |      |      |      |                |            |
 +--v-------v------v------v------v--+        +----v---------+ sync
 | ingress x5: burst split, hash,   |<-cfg---| registers,   |<--+
 | stash classify, CAR window,      |        | error log,   |
 | reorder buffer, write tracker    |        | counters     |
 +--------+----------------^--------+        +----+---------+
   request crossbar 5->4   | response crossbar 4->5 | commands, status
 +--------v----------------+----------------+ +---v----------------+
 | slice x4: arbiter, tag pipeline, hazard  | | CAR and maintenance|
 | CAM, replay queue, MSHR file, probes,    |<-+ controller,        |
 | replacement, pressure, SCT, retention    | | set walker x4      |
 | queue, data banks with SECDED, WBB       | +--------------------+
 +--------+--------------------------^------+
          | reads, write-backs       | fills
 +--------v--------------------------+------+
 | memory port: arbitration, write ordering |---> AXI4 256-bit to DDR
 +------------------------------------------+
```

## Features

These work and are tested at the top level:

- Five AXI4 subordinate ports (128-bit data, 40-bit address, 6-bit ID), each with 32 reads and 32 writes outstanding, INCR, WRAP and FIXED bursts, narrow and unaligned transfers. Read bursts and write responses of different IDs return out of order; same-ID order is kept across slices, and bursts never interleave.
- Partition on AxUSER[2:0] with eight way masks of 1 to 16 ways that may overlap and change under traffic, and per-partition occupancy, hit and miss counters.
- One, two or four enabled slices with the slice hash of the specification, 512 sets of 16 ways each.
- Per-slice pipeline with a two-cycle tag lookup, a hazard CAM over MSHRs, victims, write-back buffer, retention queue, walker holds and replay queue, and an 8-entry replay queue that keeps per-line order.
- 32 MSHRs per slice with secondary reads, partial-write merge, full-line writes without a memory read, the no-allocate path, a probing state and victim forwarding, and fill errors answered with SLVERR while merged bytes still reach DRAM. Fill buffers are in RAMs.
- SRRIP or tree-PLRU replacement, chosen at run time, with victims chosen at fill time under the current mask.
- Set cooperation (retention): 512 pressure counters and a sweep of 8 counters a cycle per slice, thresholds from ALPHA in 1/64 steps, an SCT of four pointers per set with a run-time limit, the five-step retention decision, a two-entry retention queue, serial or parallel secondary probes, and forwarding of a retained victim into a waiting MSHR.
- Stash classification on the three radio ports: header lines allocate in the window's partition, payload lines bypass on a miss.
- Cache-as-RAM with 1 to 16 locked ways per slice, entry that removes and presets the window, SLVERR outside the window before memory-ready, and keep, flush and discard exits under traffic.
- Maintenance: clean, invalidate and clean-and-invalidate by address range, partition, set/way or all, under traffic, with the done guarantee of the specification and the maintenance-done interrupt.
- Eight data banks per slice with (72,64) SECDED, read-modify-write for partial writes and poison kept through retention and write-back. A clean line in which a read finds an uncorrectable word is invalidated, and a later read fetches it from DRAM. Tags carry parity and a SECDED code over their meta fields.
- Error log (first error, overflow, saturating counts, no report lost however many arrive together), error injection into data rows and tag entries, memory read and write errors, and the error interrupt.
- 8-entry write-back buffer per slice and a 256-bit AXI4 manager with 128 reads outstanding and read-after-write and write-after-write ordering per line.
- APB4 register file with the full address map and PSLVERR rules, and a register header for software (`sw/pt_llc_regs.h`).
- Memory-ready handling: SLVERR and no memory traffic before memory-ready outside the live CAR window.

## Release 1.0

This is version 1.0 of the block. Every feature listed above is built and tested at the top level, no test is known to fail, and no data corruption or hang is known. The clock is not signed off in layout: the slice on the released RTL and the whole block both miss setup at 1,667 ps, and CI has not been shown to finish on two cores within its limit (Known issues). The sign-off figures, each with the make target that measured it:

| Sign-off | Figure | Measured by |
|---|---|---|
| Five performance targets | all met (Measured results below) | `make test`, the tests named there |
| Ring-buffer trace | 1,199 misses of 1,200 accesses without retention, 375 with it | `make test` (`sc_ring_trace`) |
| Synthesis of the whole block | setup +31.7 ps, hold +10.1 ps at the fast corner, layout estimate +80 ps | `make synth` |
| Layout of the slice | **miss**: setup −162.3 ps at the slow corner on the released RTL, 0 DRC, hold met, equivalent (+82.7 ps on the RTL before its last fix) | `make pnr LAYOUTS=slice` |
| Layout of the whole block | **miss**: not routed after two attempts, setup −3,441.5 ps after the clock tree | `make pnr LAYOUTS=top` |
| Coverage | 99.9% of lines (2,240 of 2,243), 99.4% of branches (1,684 of 1,695), 74 of 74 cover points, over the tier's runs, every unit testbench and the simulator runs | `make coverage` |
| Formal | 13 of 13 proofs pass; rob and the write tracker's same-ID order and chain invariants are bounded (depths 13, 14 and 10) | `make formal` |
| Mutants | 45 rows: 40 killed by their tests, 3 proved equivalent, 2 waived survivors (M39, M49) | `make mutants` |
| CI on eight cores | 42.3 minutes for the last full run, which failed on one cover point and one mutant row, both corrected since (Running) | `.ci/run` |
| CI on two cores | **miss**: 125.5 minutes on an earlier commit of the flow, under load | `.ci/run` with `CI_JOBS=2` on two cores |

## Measured results

All figures are with four slices, from `make test` (the test that measured each is named).

| Target | Required | Measured | Test |
|---|---|---|---|
| Unloaded read hit, AR accepted to first R beat | at most 16 cycles | 15 cycles for a line-aligned read (15 with retention on), 16 for the worst of 12 burst kinds on every port | `perf_hit_latency`, `sc_perf_hit_latency`, `release_hit_latency_kinds` |
| Read hit behind a miss of another ID on the same port | at most 16 cycles | 16 cycles | `resp_order` |
| Each serial secondary probe | at most 3 cycles | +3 for the first probe, +1 for each further one | `sc_perf_probe` |
| Five ports of random 64-byte read hits, share of R beats | at least 90% | 100.0% worst port for line-aligned reads (100.0% with retention on); 62.6% for reads at random 16-byte offsets (Known issues) | `perf_hit_bandwidth`, `sc_perf_hit_bandwidth`, `release_hit_bandwidth_unaligned` |
| Two ports streaming misses at 150-cycle memory latency, memory R busy | at least 85% | 94.7% (retention on: 96.9% serial, 97.0% parallel probes) | `perf_miss_stream`, `sc_perf_miss_stream` seeds 1 and 2 |

The miss count of a skewed ring-buffer trace (a few hot sets cycling through more lines than their ways, the rest cold; parameters in `dv/tests/cases/sc_ring_trace.txt`) is a report, not a pass criterion. Of 1,200 accesses, 1,199 miss with retention off and 375 with retention on (32 lines retained, 176 secondary hits), measured by `sc_ring_trace`.

### Timing

`make synth` synthesizes the whole block at the ASAP7 slow corner (1,046,770 cells, 696 macros) and times the netlist with an ideal clock and wires estimated by fan-out. At the 1,667 ps clock every endpoint meets setup, with a worst slack of +31.7 ps, and every endpoint meets hold at the fast corner, with a worst slack of +10.1 ps. Its estimate of the layout (wires, clock tree, port buffers) meets the clock with 80 ps to spare. The run was made on the released RTL before the set walker's split into two modules, which was proved equivalent. The units with the least setup slack in that run:

| Unit | Worst setup slack (ps) | Path |
|---|---|---|
| retention queue | +31.7 | the lookup's P3 entry select into the offer register |
| set walker | +38.4 | destination slot into the slot states |
| ingress read | +59.6 | AR FIFO head into the split registers |
| slice lookup | +64.5 | P3 entry select into the state array's forwarding register |
| return queue | +71.2 | head into the room register |

Single paths move by up to about 150 ps between synthesis runs of nearly the same netlist, because the buffering of late, wide-fan-out signals differs, so a path with less slack than that can fail in another run.

### Place and route

`make pnr` takes each layout of `syn/layouts.txt` through synthesis, the stock OpenROAD flow with the router, a check of the flow's reports (`syn/check_layout.sh`) and an equivalence check of the routed netlist against the RTL, all from `syn/config.mk` and `syn/pt_llc.sdc`. The slice (about 190,000 cells and 164 macros) is laid out whole by `make pnr LAYOUTS=slice`. On the released RTL it misses setup at the slow corner by 162.3 ps (run 5 under Slice below, and Known issues), so the slice has no layout sign-off. The row below is that run. The same settings met every check, with 82.7 ps to spare, on the RTL before the slice's last fix (run 4), which added the victim read-outs to the hazard compare, and the worst path of run 5 does not pass through that change. The set walker and the response crossbar lie outside the slice, so the later changes to them do not touch this layout. The block has no layout sign-off yet, because the whole block has not been routed (its row below and Known issues), so the block's timing figure is that of `make synth` above. The whole block is laid out by `make pnr LAYOUTS=top` once the slice has finished: the slice's layout is written out as an abstract (LEF, with M7 obstructed only by the slice's own M7 wires, and Liberty timing models at both corners) and placed as a hard block in each of the four slices, and the logic outside the slices is laid out flat around them. The other rows are units at full size, and every module lies inside at least one of them. Slack is in ps at the slow (WC) and fast (BC) corners at 1,667 ps, and run time is the wall time of `make pnr` for the row (synthesis, layout and equivalence) on a shared machine with 3 layout threads for the slice, 6 for the whole block and 1 for the data and state arrays. Every finished layout has every net routed, and every port has separate minimum and maximum delays.

| Layout | Cells | Macros | Area (um2) | Setup WC / BC | Hold WC / BC | DRC | Equivalent | Run time |
|---|---|---|---|---|---|---|---|---|
| slice (released RTL, run 5) | 233,415 | 164 | 280,311.8 | **−162.3** / 309.9 | 41.5 / 18.0 | 0 | yes | 38 min |
| whole block, slices as hard blocks | 862,175 after the clock tree | 4 slices, 40 RAMs | 3,243,539 with the slices | **−3,441.5** / — after the clock tree | — / 11.0 after the clock tree | not routed | not run | stopped in global routing after 45 min |
| data array | 49,181 | 64 | 226,192.3 | **−133.3** / 390.8 | 52.9 / 23.4 | 0 | yes | 70 min |
| state array | 1,851 | 8 | 2,499.2 | 683.1 / 853.8 | 88.9 / 40.9 | 0 | yes | 5 min |
| SCT | 1,061 | 4 | 1,274.5 | 749.4 / 876.0 | 89.3 / 41.2 | 0 | yes | — |
| fill buffer | 19,027 | 24 | 5,085.5 | 241.7 / 464.4 | 71.1 / 31.7 | 0 | yes | — |
| data bank | 2,639 | 8 | 27,862.8 | 320.1 / 728.5 | 109.8 / 66.3 | 0 | yes | — |
| tag array | 10,434 | 64 | 24,728.0 | 116.2 / 557.6 | 60.4 / 45.2 | 0 | yes | — |
| slice lookup | 37,472 | 76 | 31,596.2 | 273.4 / 700.9 | 46.6 / 15.2 | 0 | yes | 8 min |
| MSHR file | 59,409 | 24 | 10,328.5 | 516.1 / 869.9 | 65.2 / 12.2 | 0 | yes | 7 min |
| ingress | 36,815 | 8 | 7,018.2 | 245.3 / 573.7 | 57.0 / 31.9 | 0 | yes | — |
| reorder buffer | 19,614 | 8 | 4,589.4 | 526.5 / 865.5 | 63.8 / 31.5 | 0 | yes | — |
| write-back buffer | 21,871 | 0 | 3,091.8 | 594.4 / 884.9 | 91.6 / 42.1 | 0 | yes | — |
| memory port | 36,787 | 0 | 4,519.4 | 244.2 / 450.0 | 79.9 / 36.1 | 0 | yes | 5 min |
| memory read path | 16,652 | 0 | 1,938.0 | 393.3 / 796.5 | 75.3 / 34.3 | 0 | yes | 3 min |
| memory write path | 17,531 | 0 | 1,933.1 | 214.6 / 440.0 | 89.0 / 41.0 | 0 | yes | — |
| write table | 5,087 | 0 | 657.9 | 866.7 / 1,023.3 | 88.7 / 41.2 | 0 | yes | — |
| ingress read | 1,919 | 0 | 192.3 | 328.6 / 508.0 | 76.6 / 34.8 | 0 | yes | — |
| ingress write | 5,988 | 0 | 826.1 | 101.7 / 399.9 | 77.3 / 34.3 | 0 | yes | — |
| ingress window | 947 | 0 | 137.2 | 240.3 / 465.2 | 65.7 / 30.2 | 0 | yes | — |
| ingress skid | 82 | 0 | 11.5 | 908.2 / 1,040.2 | 92.4 / 43.0 | 0 | yes | — |
| write tracker | 5,191 | 0 | 724.2 | 592.2 / 891.0 | 73.3 / 34.4 | 0 | yes | — |
| request crossbar | 27,469 | 0 | 3,772.8 | 175.3 / 428.9 | 88.8 / 37.0 | 0 | yes | — |
| response crossbar | 10,043 | 0 | 1,204.5 | 155.4 / 419.1 | 98.7 / 45.2 | 0 | yes | — |
| slice arbiter | 6,546 | 0 | 658.7 | 25.0 / 346.4 | 89.8 / 39.7 | 0 | yes | 2 min |
| slice FIFO | 385 | 0 | 53.1 | 737.4 / 961.3 | 94.7 / 43.6 | 0 | yes | — |
| slice control | 9,766 | 0 | 1,049.5 | 36.6 / 349.4 | 78.3 / 44.6 | 0 | yes | 2 min |
| probe queue | 6,655 | 0 | 895.1 | 280.0 / 479.8 | 88.6 / 41.0 | 0 | yes | — |
| victim path | 4,165 | 0 | 487.3 | 106.8 / 397.8 | 75.1 / 34.1 | 0 | yes | — |
| hazard CAM | 11,611 | 0 | 1,232.7 | 114.0 / 394.7 | 123.0 / 58.4 | 0 | yes | — |
| replay queue | 22,065 | 0 | 3,117.3 | 404.3 / 796.0 | 88.5 / 40.8 | 0 | yes | — |
| return queue | 17,668 | 0 | 2,688.8 | 329.7 / 758.5 | 88.8 / 40.7 | 0 | yes | — |
| MSHR entry | 952 | 0 | 113.7 | 454.1 / 564.9 | 88.8 / 41.1 | 0 | yes | — |
| replacement select | 474 | 0 | 44.9 | 86.8 / 388.8 | 175.5 / 126.5 | 0 | yes | — |
| SECDED decoder | 518 | 0 | 62.4 | 42.2 / 366.4 | 170.2 / 125.1 | 0 | yes | — |
| pressure array | 17,393 | 0 | 2,412.3 | 38.5 / 347.6 | 67.7 / 31.1 | 0 | yes | — |
| retention decision | 648 | 0 | 62.5 | 89.7 / 385.8 | 179.5 / 130.1 | 0 | yes | — |
| retention queue | 7,112 | 0 | 893.5 | 570.4 / 879.3 | 84.9 / 39.5 | 0 | yes | 1 min |
| registers | 12,159 | 0 | 1,730.1 | 151.9 / 418.1 | 71.3 / 35.6 | 0 | yes | 2 min |
| maintenance controller | 1,949 | 0 | 267.7 | 622.5 / 908.7 | 81.2 / 36.3 | 0 | yes | — |
| set walker | 11,380 | 0 | 1,548.4 | 471.1 / 591.0 | 66.7 / 27.4 | 0 | yes | 2 min |
| synchronizer | 11 | 0 | 2.5 | 1,038.5 / 1,107.6 | 90.1 / 41.6 | 0 | yes | — |

Cell counts include the buffers the flow adds. The slice lookup, set walker, memory read path, slice arbiter, memory port, slice control, MSHR file, registers and retention queue rows were laid out on the current RTL with the pin-edge blockages described below, three or four layouts at once on one thread each (run time is the flow's). The slice row was laid out with the same blockages on the current RTL, with the timing repair allowed to spend more cell area for speed (`tools/README.rst`), which the other rows were laid out without. The data array and state array rows were laid out with them on the RTL before the fixes of the last design review, which changed the lookup's tag-error reports, the arbiter's read-hold credit, the set walker's operation lanes and the memory port's parking. The other rows are older, and their run time was not recorded. The slice lookup, which had 11 router violations at the pins of its register-file macros before the blockages, now routes with none.

#### Slice

The slice was laid out twice on the RTL before the fixes of the last design review, twice on the RTL of commit f3f603b and once on the released RTL, each time by `make pnr LAYOUTS=slice` with the pin-edge blockages:

| Run | RTL | Core utilization | Run time | Peak memory | Cells | DRC | Setup WC / BC | Failing endpoints WC | Hold WC / BC | Equivalent |
|---|---|---|---|---|---|---|---|---|---|---|
| 1 | before the fixes | 35% | 68 min | 5.2 GB | 241,916 | 0 | −135.3 / 303.3 | 2,760 | 38.6 / 16.8 | yes, in one run of 4 min |
| 2 | before the fixes | 50% | 52 min | 5.0 GB | 235,419 | 0 | 31.0 / 358.1 | 0 | 35.3 / 19.1 | yes, in one run of 4 min |
| 3 | f3f603b | 50% | 38 min | 4.9 GB | 237,328 | 0 | **−132.5** / 322.7 | 1,334 | 41.7 / 16.6 | yes, in one run of 6 min |
| 4 | f3f603b, repair at a higher area price | 50% | 60 min | 5.4 GB | 241,630 | 0 | 82.7 / 378.8 | 0 | 35.3 / 11.1 | yes, in one run of 7 min |
| 5 | released, repair at the higher area price | 50% | 38 min | — | 233,415 | 0 | **−162.3** / 309.9 | 1,221 | 41.5 / 18.0 | yes |

Run 5 differs from run 4 only in the RTL: the victim read-outs now take part in the slice's hazard compare (four more line compares in the hazard CAM). It meets every check but setup at the slow corner, and its worst path is again the CAR window end formed from `i_cfg` in one cycle (`i_cfg[249]` to lookup `car_end_r`, −162.3 ps), the group that failed in runs 1 and 3 and that run 4 met by 93.5 ps. The same settings thus pass or fail on this group from run to run, and it must be fixed in the RTL by registering the configuration inputs inside the slice, together with the injection port, before the slice has a sign-off. The failing groups of run 5 other than the worst path were not extracted.

Run 3 met every check but setup at the slow corner. In each of its repair steps the timing repair stopped with setup failing and most of the core empty, because at its default price further sizing cost more area than it was worth. Run 4 differs from run 3 only in that price (`tools/README.rst`): the repair may spend 20% of cell area for 1% of the period. It meets every check and is the sign-off figure. It has 4,302 more cells than run 3 and 446 um2 more area (0.2%, macros included), and its clock tree has a latency of 445 to 736 ps and 291 ps of skew.

The paths that failed in run 3, grouped by their start and end, are where the margin is thinnest, and are listed below for the RTL. Slack is the worst of the group at the slow corner. Logic, buffers and wire are the shares of the path's delay in run 3, and skew is the capture clock's lead on the launch clock, whose root for a port is the register that the SDC counts port delays from. Run 4 meets these groups by 93.5, 119.5, 112.3 and 162.3 ps, and its worst path runs from `i_cfg[412]` into the SCT RAM (82.7 ps).

| Start | End | Endpoints | Slack in run 3 | Logic / buffers / wire (ps) | Skew (ps) | On the path |
|---|---|---|---|---|---|---|
| `i_cfg[209]` | lookup `car_end_r` | 5 | −132.5 | 1,207 / 29 / 19 | −42 | 28 gates over 23 um, after the 500 ps input budget: the CAR window end is computed from the configuration in one cycle |
| `i_inj` | tag RAM `wd_in` (63 of the 64 macros) | 1,327 | −70.9 | 241 / 540 / 174 | −221 | 7 gates and 25 buffers over 1,003 um: the injection mask reaches the write data of every tag macro unregistered |
| `i_wop` | `o_req_ready` | 1 | −27.8 | 442 / 103 / 78 | −31 | a combinational path between two ports, 13 gates over 225 um, with both 500 ps port budgets on it: the arbiter grants a new request only when no earlier source may go, and the walker's check uses its operation's fields |
| `i_cfg[414]` | `o_wres` | 1 | −11.8 | 300 / 188 / 148 | −31 | a combinational path between two ports, 7 gates and 4 buffers over 323 um, with both port budgets on it: the walker result leaves the slice control unregistered |

The first two groups also failed in run 1, by 135.3 and 122.3 ps, together with eleven groups that run 3 meets, among them the return queue's head select into `o_rd` (−115.8 ps) and the data array's `line_r` into the data RAM write data (−78.8 ps). In run 3 the clock tree has a latency of 544 to 831 ps and 287 ps of skew, and the RAM macros' clock pins sit at its short end, so paths into the macros lose about 220 to 260 ps to skew. Run 1 at 35% utilization gives a die of 887 um on a side, and 50% one of 743 um, which shortens the wires and the clock tree.

#### Data array

The data array, laid out alone, fails setup at the slow corner by 133.3 ps on 312 endpoints, all into its RAM macros or out of its ports. The paths are mostly buffers on wires of 500 to 1,100 um across the 64 macros:

| Start | End | Endpoints | Slack | Logic / buffers / wire (ps) | Skew (ps) |
|---|---|---|---|---|---|
| `stage_r` | data RAM `wd_in` | 31 | −133.3 | 294 / 1,079 / 278 | −17 |
| `i_dop` | data RAM `wd_in` | 198 | −120.2 | 168 / 769 / 272 | −19 |
| `dec_r` | data RAM `wd_in` | 10 | −101.0 | 521 / 509 / 362 | −226 |
| `i_dop` | data RAM `addr_in` | 62 | −85.4 | 122 / 821 / 246 | −5 |
| `stage_r` | `o_dres` | 3 | −57.4 | 164 / 679 / 277 | −12 |
| `i_dop` | data RAM `ce_in` | 4 | −54.8 | 180 / 540 / 221 | −222 |
| `raw_r` | `dec_r` | 1 | −33.5 | 836 / 445 / 247 | −67 |
| `inj_taken_r` | data RAM `wd_in` | 2 | −22.3 | 303 / 700 / 346 | −207 |
| `i_dop` | data RAM `we_in` | 1 | −15.4 | 87 / 656 / 146 | −234 |

#### Macro pin edges

The RAM macros have every signal pin on one vertical edge, on every other M4 track, and their own M4 supply rails end 0.1 um inside that edge. `syn/macro_edges.tcl` runs after macro placement: it flips a macro whose pin edge faces another macro or the core edge across less than 4 um (none did in these runs, as the placer already turns each pin edge to its halo), shifts each macro so that its pins lie midway between M5 tracks (`syn/macro_pins.tcl`), and puts an M5 routing blockage 1 um deep along every pin edge, so that the router leaves each pin on M4 and drops its via outside the blockage instead of onto the pin next to the rail ends. The state array, which had 13 to 37 violations at these pins with the placement alone, now routes with none, and so does the slice with its 164 macros. The final DEF leaves the blockages out.

#### Whole block

The whole block was laid out twice, both times with run 1 of the slice as the hard block in all four slices. That layout was made from the RTL before the last changes to the lookup and to the slice number in the tag report, so the hard slice is not the current slice. The equivalence check of the whole block does not see this, because it compares the slices at their pins.

The first attempt stopped at the power grid. The flow's abstract of the slice obstructs M1 to M7 over the whole slice, so the grid of the whole block could not reach the slice's M6 supply straps. In the second attempt the abstract keeps one obstruction over the slice on M1 to M6 but takes its M7 obstructions shape by shape from the slice's own M7 wires (32,218 shapes). `syn/block_obs.tcl` writes them from the slice's routed database while the whole block is synthesized, and `syn/block_abstract.sh` splices them into the abstract. The grid of the whole block (`syn/pdn_blocks.tcl`) adds M7 straps every 10.8 um that run over the slices, and each slice's M6 straps get 3,068 to 3,665 vias for each supply from them. 3.1% of the length of those straps lies under the slice's M7 wires.

The second attempt ran with 6 layout threads and reached these stages:

| Stage | Result | Wall time at its end |
|---|---|---|
| synthesis, with the slice's M7 obstructions written alongside | 276,165 cells and 40 register files outside the slices | 6 min |
| floorplan, macro placement and power grid | core of 4.9 mm2, 65% of it taken by the slices and RAMs | 8 min |
| placement | 858,896 cells (122,347 of them tap cells), standard-cell density 4.7%, setup −3,605.7 ps at WC on 21,735 endpoints (TNS −23,923 ns), hold +1.3 ps at BC with an ideal clock | 15 min |
| clock tree | 60,974 sinks, 3,312 buffers in 75 levels, latency 1,884 to 2,617 ps and skew 733 ps, setup −3,441.5 ps at WC on 22,011 endpoints (TNS −24,318 ns), hold +11.0 ps at BC | 21 min |
| global route | 17,639,034 um of wire, with 40 gcell edges over capacity after 30 rounds. The repair after it added 204,600 buffers on 112,155 long wires, and the run was stopped while the global route was redone from the start | stopped after 45 min |

Peak memory was 12.1 GB, in the timing repair after the clock tree.

Setup fails on paths between the slices' ports and the logic around them. The layout after the clock tree, timed again with placement wire estimates (worst slack −3,441.3 ps, against −3,441.5 ps in the flow's report), has 444 registers and ports that miss setup (22,010 endpoints), and 246 of them (14,330 endpoints) have a slice port at one end. The slices leave only M7 open over them, so these wires run round the slices, and the timing repair buffers them with chains of small buffers. The table gives the worst path of each slice port and the unit at its other end, down to the port `o_init_done`, which has the most failing endpoints:

| Slice port | Other end | Endpoints | Slack | Slice's own time | Buffered wire, placed / best | Distance / route (um) | Stages on the wire, placed / best |
|---|---|---|---|---|---|---|---|
| `o_err` | error log | 239 | −3,441.3 | 361 | 4,680 / 860 | 2,171 / 2,428 | 2 / 0 |
| `o_wb` | memory write path | 1,240 | −3,353.3 | 1,247 | 3,687 / 397 | 952 / 1,780 | 2 / 0 |
| `o_rd_valid` to `i_rd_ready` | another slice, through the response crossbar | 3 | −3,344.9 | — | 3,944 / 394 | 942 / 2,469 | 2 / 0 |
| `i_inj` | registers (injection) | 84 | −3,297.9 | 1,258 | 3,559 / 914 | 2,310 / 2,775 | 2 / 0 |
| `o_wack` to `i_wack_ready` | another slice, through the response crossbar | 4 | −3,207.1 | — | 3,706 / 393 | 938 / 3,150 | 2 / 0 |
| `o_wb_valid` to `i_wb_ready` | the same slice, through the memory port | 4 | −3,141.8 | — | 3,478 / 0 | 0 / 3,289 | 2 / 0 |
| `o_rd` | response crossbar `rd_r` | 1,325 | −3,097.7 | 1,203 | 3,455 / 661 | 1,601 / 1,985 | 2 / 0 |
| `o_rd` to `i_rd_ready` | another slice, through the response crossbar | 1 | −3,025.4 | — | 2,872 / 433 | 1,107 / 2,078 | 1 / 0 |
| `i_fill` | memory port `fill_r` | 558 | −2,717.8 | 401 | 3,884 / 1,055 | 2,654 / 2,674 | 2 / 0 |
| `o_wb_valid` | set walker, through the memory port | 16 | −2,716.7 | 356 | 3,490 / 5 | 12 / 3,310 | 2 / 0 |
| `o_inj_done` | registers (injection) | 1 | −2,663.9 | 830 | 3,337 / 646 | 1,571 / 2,338 | 2 / 0 |
| `i_cfg` | registers (configuration) | 774 | −2,482.0 | 1,152 | 2,891 / 605 | 1,516 / 2,170 | 1 / 0 |
| `o_rd_valid` | response crossbar arbiters | 10 | −2,407.0 | 423 | 3,466 / 495 | 1,233 / 2,066 | 2 / 0 |
| `o_corrected` | error log | 15 | −2,277.0 | 545 | 3,350 / 610 | 1,521 / 1,538 | 2 / 0 |
| `i_req` | request crossbar skid buffer | 1,612 | −2,274.7 | 931 | 2,894 / 828 | 2,063 / 2,092 | 1 / 0 |
| `o_wack` | response crossbar `wack_r` | 30 | −2,078.6 | 621 | 3,019 / 648 | 1,622 / 1,626 | 1 / 0 |
| `i_fill_valid` | memory port `fill_valid_r` | 4 | −2,067.7 | 900 | 2,728 / 916 | 2,306 / 2,555 | 1 / 0 |
| `i_rst_n` | the reset port | 4 | −2,003.5 | 1,056 | 2,099 / 720 | 1,804 / 1,831 | 1 / 0 |
| `o_mrd_valid` | memory read path | 11 | −1,756.9 | 306 | 2,993 / 698 | 1,740 / 1,741 | 1 / 0 |
| `i_mrd_ready` | memory read path | 4 | −1,580.2 | 645 | 2,434 / 516 | 1,304 / 1,414 | 1 / 0 |
| `o_mrd` | memory read path | 424 | −1,564.0 | 320 | 2,291 / 704 | 1,754 / 1,978 | 1 / 0 |
| `o_init_done` | ingress and the AXI ready outputs | 6,527 | −1,258.1 | 345 | 1,933 / 751 | 1,880 / 1,887 | 1 / 0 |

All times are in ps at the slow corner. The slice's own time is the part of the cycle that the slice's timing model takes at the port, counted against the clock at the registers around the slice: for an output, from the clock edge to the port, and for an input, from the port to the next clock edge. The buffered wire is the path's buffer and wire delay as placed, and the best figure is that of the best repeated wire over the straight distance (392 to 396 ps/mm on M7). A register costs 100.3 ps of clock-to-output and setup at this corner, so a wire between a register at the slice port and one at the other end has 1,566.7 ps, and the stages column is the number of registers that the wire needs between them (the wire delay divided by 1,566.7 ps, rounded up, less one). It ignores skew. The tree reached the slices' clock pins 651 to 781 ps before the registers around them, which lies within the hard slice's own clock latency (604 to 920 ps).

One register at each slice port would be enough only with wires near the best repeated wire, where the farthest pair in the table (`i_fill`, 2,654 um apart) takes 1,055 ps. As placed, the wires of the table take 1,024 to 2,179 ps per mm of route, and their routes are up to 3.4 times the straight distance between ends that lie apart, so one cycle reaches only 0.72 to 1.53 mm of route. The wires of these ports therefore need one or two register stages of their own between the slice and the crossbars, the memory port and the registers, on top of a register at each slice port. Four groups are combinational from one slice port to another: a slice's `o_rd_valid`, `o_rd` or `o_wack` reaches the readies of the other slices through the arbitration of the response crossbar, and its `o_wb_valid` reaches its own `i_wb_ready` through the memory port, so these paths cross the block twice in one cycle. Their readies must come from registers (a skid buffer at the crossbar input) before a stage count applies. Some ports also take much of the cycle inside the slice: `o_wb` and `o_rd` leave 1,247 and 1,203 ps after the clock, and `i_inj` and `i_cfg` must arrive 1,258 and 1,152 ps before it, against about 100 ps for a register at the port, so those need a register at the port inside the slice. The other 198 failing registers (7,680 endpoints) lie in the logic round the slices, such as the walker's poison state to the APB outputs (−3,128.1 ps) and the error log's own registers (−3,074.9 ps).

`make gate` runs the synthesized netlist of the whole block: from unknown register values it leaves reset with every control output known, and the top-level tests `smoke` and `perf_hit_latency` (15 cycles) pass on it.

## Running

The test command is:

```
make lint elab coverage formal mutants
```

`lint` runs Verilator `-Wall` and slang on `rtl/pt_llc.f`, with every waiver and its reason in `lint/`. `elab` reads the whole design in synthesis and refuses latches, combinational loops, undriven and multiply driven nets. `coverage` runs what `make test` runs, with line, branch and cover-point coverage, and then its report (`dv/coverage/README.rst`): the unit testbenches (`dv/slice`, `dv/sc`, `dv/mshr`, `dv/walker`, through `dv/run_unit.sh`) and the CI tier of the top-level suite (`dv/run_tests.sh`, a C++ testbench that joins the lists `dv/tests/testlist*`) in Verilator, then the slice testbench four-state in the simulator and the tests of `dv/tests/sim_subset` four-state in the simulator, where the same C++ harness drives the design through DPI-C (`dv/four_state`). `make test` is the same run without coverage. The tier runs the first listed seed of each test and its extra arguments, and the seeds of `dv/tests/tier_seeds`, each with the cover point it is there for: 150 of the 329 runs of the lists (`SEEDS=first`, set in the Makefile and read by `dv/run_tests.sh`). `make regress` is the full regression outside CI: the coverage target with every seed (`SEEDS=all`). `formal` runs the proofs of `dv/formal` (`dv/formal/README.rst`), and `mutants` the mutant table (`dv/mutants/README.rst`).

`.ci/run` runs the test command on every core of the machine (`CI_JOBS` sets fewer) and installs what it needs beyond the machine image (ccache for the mutant builds). On a clean clone of commit dc8bff6 with an empty HOME, pinned to two cores (`CI_JOBS=2`) while other work held the machine at a load average of 16 to 25, it took 125.5 minutes, above the 120 minutes allowed: lint and elab 1 minute, coverage 62.6 minutes (unit testbenches 8.6, the top-level build 6.0, the 132 tier runs 43.6, the four-state runs in the simulator 4.4), formal 2.9 and mutants 59.2 (38 killed, 3 proved, 2 waived). The coverage report of that run gave 99.9% of lines, 99.3% of branches and 72 of 74 cover points, so the run failed. The two missed points are reached by `car_boot` seed 8 and `sc_rand` seed 8, which `dv/tests/tier_seeds` has added since, and with them the report gave 74 of 74. On a clean clone of commit 39d5453 with an empty HOME on eight cores of an otherwise idle machine, it took 42.3 minutes: 149 tier runs, every unit testbench, the simulator runs, 13 proofs and 45 mutants (1,287 s). It failed on two counts. The tier missed `c_corner_count_zero_pick`, because `sc_rand` seed 8 no longer reaches that corner on the released RTL, and mutant M30 named a line of the response crossbar that the crossbar's last change had moved. `sc_rand` seeds 32 and 36, which reach the corner, are in the tier since, and M30 names its new line. With those two runs merged into that run's report it gave 99.9% of lines (2,240 of 2,243), 99.4% of branches (1,684 of 1,695) and 74 of 74 cover points. The other 44 rows gave 39 killed, 3 proved (from their records) and 2 waived, and every other check passed. CI has not been run again in full after those two corrections.

`make model` model-checks the slice protocol and pipeline with Rumur, `make synth` synthesizes and times the block, `make pnr` lays out the slice, the whole block and the units, and `make gate` runs the synthesized netlist. These run outside CI. The EDA tools behind the targets, and their versions, are described in `tools/README.rst`.

## Repository layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL and its file lists (`pt_llc.f`, and `pt_llc_macros.f` for the RAM macro models) |
| `dv/` | testbenches, test lists, test inputs (`dv/tests/cases`), coverage, formal proofs, macro models and mutants |
| `doc/` | interface specification, microarchitecture, design review, test plan |
| `model/` | Murphi models of the slice protocol and pipeline |
| `syn/` | timing constraints, the layout configuration and its report check |
| `sw/` | the register header |
| `tools/` | tool wrappers |

## Known issues

Each line is a miss (a target, check or feature not yet met), a weakness found by a test, a probe or by reading the design, or a limit of the specification. No test is known to fail.

- Miss: the whole block is not laid out after two attempts (`make pnr LAYOUTS=top`, slices as hard blocks). The first stopped at the power grid, because the slice's abstract obstructed M7 over the whole slice. The second, with M7 open over the slices so that the grid reaches their M6 supply straps, was stopped at its time limit in global routing after 45 minutes. Its best figure is setup −3,441.5 ps at WC on 22,011 endpoints after the clock tree, with hold +11.0 ps at BC and 40 gcell edges over capacity in the first global route. The failing paths run between the slices' ports and the logic around them, with 1.9 to 4.7 ns of buffered wire round the slices on the worst port of each group. One register at each slice port is not enough for them: as placed, these wires need one or two register stages of their own between the slice and the crossbars, the memory port and the registers. The readies that the response crossbar and the memory port return to the slices must also come from registers, because a slice's valid now reaches another slice's ready in the same cycle (Whole block under Place and route). That layout used the slice's first layout, which predates the last slice changes, and was neither routed nor checked for equivalence.
- Miss: the slice on the released RTL misses setup at the slow corner by 162.3 ps on 1,221 endpoints (`make pnr LAYOUTS=slice`, run 5), with 0 DRC, hold met at both corners and the routed netlist equivalent. Its worst path forms the CAR window end from `i_cfg` in one cycle (`i_cfg[249]` to lookup `car_end_r`). The same settings met every check by 82.7 ps on the RTL before the slice's last fix (run 4), which does not touch that path, and missed by 132.5 ps without the higher repair price (run 3). The configuration and injection inputs need a register inside the slice before the slice can have a layout sign-off.
- Miss: the data array, laid out alone, misses setup at the slow corner by 133.3 ps (312 endpoints, mostly long wires from `stage_r`, `dec_r` and the `i_dop` port into the data RAM pins). Inside the whole-slice layout it meets the clock.
- Miss: CI does not finish within 120 minutes on two cores. The one run measured to the end (`.ci/run` with `CI_JOBS=2`, pinned to two cores of a machine loaded to an average of 16 to 25, commit dc8bff6) took 125.5 minutes, its last 25 minutes beside another CI run on the remaining cores. Since then the three mutant proofs, which took 1,670 s of one of its two slots, are reused from `dv/mutants/proofs.tsv` while their files are unchanged, and the tier gained the 15 release tests' first seeds and two extra seeds. The two-core time of the current flow has not been measured. The largest remaining costs are the 134 tier runs with coverage (43.6 minutes in that run) and the 40 mutant builds (about a minute each, a few of them full rebuilds of 7 to 8 minutes).
- Miss: the formal proofs cover units, not the whole slice. Exclusive ownership is proved on the hazard CAM and the decision stage with the MSHR file replaced by a model. The lookup's forwarding into P2 and P3 (`a_state_view`, `a_sct_view` and each view against a shadow of the last write) is proved on the lookup and the decision stage with the tags and the other slice inputs left free, and a select's victim choice and destination reads only under the arbiter's select interlock, which the proof assumes and simulation checks. The reorder-buffer proof and the write tracker's same-ID order and predecessor-chain invariants are bounded (depths 13, 14 and 10). That a write burst becomes done or that a read burst's data arrives is not proved. The unbounded memory-order proof starts the registers without reset at zero (`dv/formal/README.rst`).
- Weakness: two mutants are waived survivors (`dv/mutants/waivers.tsv`), by reasoning, not by proof: M49 (the lookup's P1 valid flag reset to one) and M39 (a walker slot's row request flag), whose equivalence proof did not finish in 25 minutes.
- Weakness: timing meets the clock in the last `make synth` run with little margin, +31.7 ps setup and +10.1 ps hold at the fast corner, on a netlist timed with an ideal clock and wires estimated by fan-out. Single paths move by up to about 150 ps between runs, so the paths of the timing table can fail in another run. Hold with a clock tree is timed only in the layouts. In the whole-slice layouts the worst setup slack moves by about 245 ps between runs of nearly the same RTL and settings (runs 4 and 5).
- Weakness: units with many ports are laid out alone at 2% to 11% utilization so that every pin fits on the die edge, and the slice arbiter and slice control meet setup by only 25.0 and 36.6 ps, mostly on port wires.
- Weakness: the slice takes its number as a parameter that no logic reads, so synthesis of the whole block makes one box for each of the four values, and the hard-block flow gives each box a copy of the one slice abstract.
- Weakness: only the 8 top-level tests of `dv/tests/sim_subset` run four-state, in the simulator, because a four-state run took up to about 25 times as long as the same test in Verilator. The rest of the suite runs two-state in Verilator. In the four-state runs the registers start unknown, but the RAMs start from random two-state contents, and assertions are off until the first clock edge in reset (`tools/README.rst`). The slice testbench does not check the slice's outputs for X. The gate-level test of `make gate` is two-state, and the slice audit cannot run on the netlist.
- Weakness: `wr7_poison_hold_walk` cannot show that the slice's read hold acted, because the hold is not visible at the ports, and it passed on the design before the fix too. The hang is reproduced only by the slice testbench, which raises the hold itself (seed 28).
- Weakness: while several poisoned lines of a slice wait for their invalidation, the slice holds its reads until a slot is free, for at most 4,096 cycles (asserted).
- Weakness: the fixes of the design-review cases WR1 to WR10 had an independent code review of the RTL, which found no fault in them and ran 57 review tests and about 20 stress tests at new seeds. It took the retention queue's victim compare (WR3) as covering the victim until the install, and did not find the cycle after the install that a later soak found (the stale fill described in `dv/FAILURES.md`, now fixed). The fixes of DR1 to DR14 and the fixes made since that review (the read-out hazard compare and the response crossbar's mask) have not had an independent review. The review also noted that no assertion bounds the wait of a walker operation while the read hold is up (only slice testbench seed 28 shows it ends), and that only the directed tests check that every flipped tag entry is reported at least once.
- Weakness: the top-level random tests (`rand_*`) never turn retention on, and the committed slice testbench argument sets never combined memory back-pressure with parallel probes until seed 2901. The stale fill fixed in this release was found only by soaking the slice testbench with new seeds and new argument sets. `dv/tests/known_failures.txt` matches tests by name, so listing one failing seed of a test would hide a new failing seed of the same test.
- Weakness: an unloaded read hit takes at most 16 cycles because the response crossbar keeps a port for the second half of a line after its first half. When another slice's half for the same port arrives in the same cycle as a hit's first half and wins the round robin, the hit can take 17 cycles. The slices send half 0 first whatever half the first beat needs.
- Weakness: the retention record beside each tag entry carries no code of its own. It is read only where the entry's meta code is uncorrectable, so a flipped record bit matters only together with a meta double-bit error in the same entry, and then counts down the wrong pointer.
- Weakness: a read hit behind a miss of another ID takes exactly the 16-cycle limit, with no margin. A multi-line burst that is not the oldest of its port waits until all its lines are in, and a slow burst stops AR acceptance once 31 bursts or 63 line slots are held behind it.
- Weakness: an MSHR answer of one target takes 3 cycles, misses take one cycle longer than before the fill buffers moved to RAMs, and allocations and write merges are refused while a forwarded victim is due. Because P3 commands reach the MSHR entries a cycle late, an entry stops taking merges one cycle earlier before its line completes (streaming misses keep the memory read channel 94.7% busy).
- Weakness: a poisoned word (check bits inverted) that takes one more bit flip decodes as a corrected good word for 16 of its 72 bit positions.
- Weakness: illegal bursts (INCR crossing 4 KiB, FIXED over 16 beats, burst type 3) are caught only by assertions, and an INCR that needs more than 64 lines stalls its port.
- Weakness: FIXED write bursts run at one beat every two cycles.
- Weakness: while victim selections keep retrying on a full write-back buffer, MSHR passes can hold off new requests to the same bank.
- Weakness: the state RAM and the SCT take a write on every valid P3 pass (the unchanged word for a pass that changes nothing), which costs RAM write power.
- Weakness: the SCT forwarding into P2 selects by set alone, and a select chooses its victim and reads its destinations' pressures from the RAM words without the capture. The arrays are written by every pass in P3, so a pass that changes nothing must give its own view as write data (`a_sct_unwritten`, `a_state_unwritten`), and the select's reads also rely on the arbiter's select interlock. `make formal` proves both on the lookup and the decision stage (`lookup_fwd`), with the interlock assumed, and assertions check the interlock in simulation (`a_select_p1`, `a_select_p2`, `a_own_row`).
- Limit of the specification: the bandwidth target asks for random 64-byte read hits without saying that they are line-aligned. With line-aligned reads the worst port receives 100.0% of its R beats (`perf_hit_bandwidth`). With 64-byte reads at random 16-byte offsets, three in four of which span two lines, it receives 62.6% (`release_hit_bandwidth_unaligned`, a report that does not fail), because each such read needs two lines from the slices and a younger multi-line burst waits until all its lines are in.
- Limit of the specification: it does not say whether a keep exit from CAR shows `STATUS.CAR_BUSY`. The design shows it for up to 4 cycles after the `CAR_CMD.EXIT` write, and raises no maintenance-done interrupt. A `CAR_CTRL` write in those cycles gets PSLVERR.
- Limit of the specification: it does not say how many line requests a FIXED burst or a WRAP burst that visits its first line twice makes. The design makes one per FIXED beat and one per visit, so a 4-beat FIXED write to an absent line counts 4 misses, and a WRAP write that covers its first line in two visits reads that line from memory once (`release_full_lines` reports both). With the cache disabled, a write to a line that is still cached is performed in the cache, which fits both "cached lines still hit" and "writes go to DRAM". `ERR_INJ` accepts arming for a slice that is not enabled, and the response to a burst that straddles the live CAR window's edge before memory-ready is not stated.
- Limit of the specification: a memory read error is logged with syndrome 2 whether the response was SLVERR or DECERR.
- Limit of the specification: when memory-ready falls, a transfer already offered on the manager port stays offered, as AXI4 requires, so the controller can still take it.
- Limit of the specification: the logged address of a tag error in a retained copy is formed from the stored tag and the entry's own (destination) set, as the design and the tests do, though the specification does not say which set. Whether an AR offered before a write's AW but taken after it breaks the manager port's read rule is not stated either; the DDR model checks both moments.
