# Poteau-LLC

Poteau-LLC is a 2 MiB, four-slice, 16-way last-level cache with 64-byte lines, written in SystemVerilog. It sits between the AXI fabric of a Wi-Fi 7 access-point SoC and its DDR controller, as a memory-side cache: the application cluster keeps its own coherence.

```
 cluster  radio0 radio1 radio2 packet           APB4        mem_ready
    |       |      |      |      |                |              |
 +--v-------v------v------v------v--+        +----v-----------+ sync
 | ingress x5: burst split, hash,   |<-cfg---| registers,     |<-+
 | stash classify, CAR window,      |        | error log,     |
 | reorder buffer, write tracker    |        | counters, CAR  |
 +--------+----------------^--------+        | and maintenance|
   request crossbar 5->4   | response crossbar 4->5 ---------+
 ==========|================|====== flops and credits =======|=====
 +--------v----------------+-----------------+  cfg, walk commands
 | slice x4, one hard block: arbiter, tag    |<-----------------+
 | pipeline, hazard CAM, replay queue, MSHR  |
 | file, probes, replacement, pressure, SCT, |
 | retention queue, data banks with SECDED,  |
 | WBB, set walker, poisoned-line slots      |
 +--------+---------------------------^------+
 =========|===========================|====== flops and credits =====
 +--------v---------------------------+------+
 | memory port: slice queues, arbitration,   |---> AXI4 256-bit to DDR
 | write ordering                            |
 +-------------------------------------------+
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
- A registered slice boundary: every wire between a slice and the logic around it runs from a flop to a flop, every channel with back-pressure runs on credits, the slice number enters on pins, and the block reset reaches every unit through two register stages, so one slice layout serves all four slices.
- APB4 register file with the full address map and PSLVERR rules, and a register header for software (`sw/pt_llc_regs.h`).
- Memory-ready handling: SLVERR and no memory traffic before memory-ready outside the live CAR window, with memory-ready and the CAR and stash windows judged for each burst in the cycle its address is accepted.

## Status

Version 1.0 was the first release, with every feature listed above. Since then every wire between a slice and the logic around it has been registered and put on credits, so that the slices can be laid out as one hard block placed four times. Every feature is built and tested at the top level on this RTL. The slice is signed off in layout and the whole block is not, and the later features of the requirements are not built (Known issues). The sign-off figures, each with the make target that measured it:

| Sign-off | Figure | Measured by |
|---|---|---|
| Five performance targets | all met (Measured results below) | `make test`, the tests named there |
| Ring-buffer trace | 1,199 misses of 1,200 accesses without retention, 375 with it | `make test` (`sc_ring_trace`) |
| Synthesis of the whole block | met: setup +40.3 ps at the slow corner with an ideal clock and wires estimated by fan-out, hold +10.4 ps at the fast corner, 1,184,867 cells (commit dde6153) | `make synth` |
| Gate-level runs | the netlist of that synthesis run leaves reset from unknown values with every control output known, and `smoke` and `br3_car_slices` pass on it | `make gate`, `make gate GATE_TEST=br3_car_slices` |
| Layout of the slice | met: every net routed, 0 router violations, routed netlist equivalent, setup +45.3 ps at WC and +186.2 ps at BC, hold +44.4 / +18.3 ps (commit 336d769, whose slice RTL is that of this RTL) | `make pnr LAYOUTS=slice` |
| Layout of the whole block | **miss**: on this RTL (commit a0bb454, the slices of commit 336d769) every net is routed with 0 router violations, the routed netlist is equivalent and hold is met (+59.7 ps at WC, +24.7 ps at BC), but setup misses by 552.3 ps at WC on 810 endpoints and by 24.8 ps at BC on 2, worst from the reset input to `o_m_wvalid`, and 84 endpoints of the error log are not timed | `make pnr LAYOUTS=top` |
| Coverage | 99.9% of lines (2,404 of 2,407), 99.7% of branches (1,849 of 1,855), 74 of 74 cover points, from the unit testbenches and the tier of `dv/tests/tier` (commit a0bb454) | `make coverage` |
| Formal | 14 of 14 proofs pass on this RTL (commit a0bb454); rob and the write tracker's same-ID order and chain invariants are bounded (depths 13, 14 and 10) | `make formal` |
| Mutants | 64 rows (M06, M16, M32, M42, M57, M58 and M85 left with their lines): 57 killed, 5 proved (M29, M31, M34, M64 and M67, from their records under the current packages), M39 and M49 waived (commit a0bb454) | `make mutants` |
| CI on eight cores | **miss**: 45.2 minutes with the steps side by side, against the half hour aimed at, 15,670 s of CPU, 299 passed and 0 failed, on a clean clone of commit a0bb454 with an empty HOME, beside a layout and a synthesis run | `.ci/run` |
| CI on two cores | **miss**: on commit a204aa2 the coverage step alone took 104 minutes (8,248 s of CPU), and the run was stopped at 135 minutes with 37 of 64 mutants done; by the CPU time of commit a0bb454 (15,670 s) the flow needs at least 131 minutes on two cores, against the 100 aimed at | `.ci/run` with `CI_JOBS=2`, pinned to two cores |

## Measured results

All figures are with four slices and the registered slice boundary, from the CI tier of `make test` (the test that measured each is named).

| Target | Required | Measured | Test |
|---|---|---|---|
| Unloaded read hit, AR accepted to first R beat | at most 16 cycles | 15 cycles for a line-aligned read (15 with retention on), 16 for the worst of 12 burst kinds on every port, also for hits of the live CAR window before memory-ready | `perf_hit_latency`, `sc_perf_hit_latency`, `release_hit_latency_kinds`, `win_car_hit_latency` |
| Read hit behind a miss of another ID on the same port | at most 16 cycles | 16 cycles | `resp_order` |
| Each serial secondary probe | at most 3 cycles | +3 for the first probe, +1 for each further one | `sc_perf_probe` |
| Five ports of random 64-byte read hits, share of R beats | at least 90% | 100.0% worst port for line-aligned reads (100.0% with retention on); 61.9% for reads at random 16-byte offsets (Known issues) | `perf_hit_bandwidth`, `sc_perf_hit_bandwidth`, `release_hit_bandwidth_unaligned` |
| Two ports (0 and 1) streaming misses in 1 KiB INCR bursts (64 beats of 16 bytes) at 150-cycle memory latency, memory R busy | at least 85% | 97.3% (retention on, serial probes: 93.5%) | `perf_miss_stream`, `sc_perf_miss_stream` seed 1 |

The miss count of a skewed ring-buffer trace (a few hot sets cycling through more lines than their ways, the rest cold; parameters in `dv/tests/cases/sc_ring_trace.txt`) is a report, not a pass criterion. Of 1,200 accesses, 1,199 miss with retention off and 375 with retention on (32 lines retained, 176 secondary hits), measured by `sc_ring_trace`.

## Physical design

`make synth` synthesizes and times the whole block, and `make pnr` lays out the slice, the whole block with the slices as hard blocks, and every unit at full size. Their results, the paths that limit them and the flow's settings are described in the physical design guide, `doc/physical_design.rst`.

## Running

The test command is:

```
make lint elab coverage formal mutants JOBS=3
```

`lint` runs Verilator `-Wall` and slang on `rtl/pt_llc.f`, with every waiver and its reason in `lint/`. `elab` reads the whole design in synthesis and refuses latches, combinational loops, undriven and multiply driven nets. `coverage` runs what `make test` runs, with line, branch and cover-point coverage, and then its report (`dv/coverage/README.rst`). These are the unit testbenches (`dv/slice`, `dv/sc`, `dv/mshr` and `dv/walker`, through `dv/run_unit.sh`) and the CI tier of the top-level suite (`dv/run_tests.sh`, a C++ testbench that joins the lists `dv/tests/testlist*`) in Verilator, and the slice testbench and the tests of `dv/tests/sim_subset` four-state in the simulator (`dv/four_state`). The tier is the list `dv/tests/tier`: the runs that measure the targets, check the harness or serve as mutant tests, and the runs that reach every line, branch and cover point of the report twice, or once where only one run reaches it (`dv/coverage/README.rst`), longest first. `make regress` runs every one of the 479 runs of the lists outside CI (`SEEDS=all`). `formal` runs the proofs of `dv/formal` (`dv/formal/README.rst`), and `mutants` the mutant table (`dv/mutants/README.rst`).

A target runs at most `JOBS` tests, builds, seeds, proofs or mutants at a time (3 by default), in job slots that the runners it starts side by side share (`dv/lib.sh`). A failing run is listed in `dv/tests/known_failures.txt` by test name and seed, so a new failing seed of the same test still fails the run.

`.ci/run` is what CI runs. It installs what the flow needs beyond the machine image (ccache and flock), and then runs the coverage target, the mutants and the other three targets side by side on every core of the machine (`CI_JOBS` sets fewer), in one set of job slots and with one compiler cache. The mutant runner takes the coverage run's passes as its unmutated runs. The CI time of the last runs:

| Run | Wall time | CPU time | Steps | Measured by |
|---|---|---|---|---|
| eight cores, commit a0bb454, steps side by side | 45.2 minutes | 15,670 s | coverage 33.6 minutes (6,914 s of CPU), mutants 45.2 (8,342 s), formal 7.1 (349 s), lint 2.7 (58 s), elab 5.1 | `.ci/run` on a clean clone, empty HOME, beside a layout and a synthesis run |
| eight cores, commit 5ce8838, steps side by side | 39.2 minutes | 17,883 s | coverage 28.7 minutes (8,970 s of CPU), mutants 39.2 (8,211 s), formal 10.3 (637 s), lint 4.0 (63 s), elab 0.1 | `.ci/run` on a clean clone, empty HOME, idle machine |
| two cores, commit a204aa2, steps side by side | stopped at 135 minutes | coverage 8,248 s, formal 283 s, lint 37 s | coverage 103.8 minutes, formal 4.9, lint 0.9; 37 of 64 mutants done | `.ci/run` with `CI_JOBS=2` on a clean clone, empty HOME, pinned to two cores with other work kept on the other six |
| eight cores, commit 39d5453, one step after another | 42.3 minutes | not recorded | mutants 21.4 minutes, the rest 20.9 | `.ci/run` on a clean clone, empty HOME, idle machine |
| two cores, commit dc8bff6, one step after another | 125.5 minutes | not recorded | lint and elab 1.0, coverage 62.6 (of which the tier 43.6), formal 2.9, mutants 59.2 | `.ci/run` with `CI_JOBS=2` on a clean clone, pinned to two cores, load average 16 to 25 |
| two cores, commit b95a886, the tier of `dv/tests/tier` | stopped at 49 minutes | lint 72 s, elab 2 s, formal 426 s; coverage and mutants not finished | lint 6.3 minutes, elab 0.3, formal 26.0; the unit testbenches done, the top-level coverage model still building, three stale mutant proofs re-proved (M29 26.0 minutes) | `.ci/run` with `CI_JOBS=2` on a clean clone, empty HOME, pinned to two cores with `taskset`, other work kept off them |
| eight cores, commit d2b32c9, steps side by side | 23.0 minutes | 9,318 s | coverage 13.4 minutes (3,704 s of CPU), mutants 23.0 (5,333 s), formal 4.8 (244 s), lint 1.0, elab 0.5 | `.ci/run` on a clean clone, empty HOME, with a layout run on the same machine |
| eight cores, the last run before the tier of `dv/tests/tier`, steps side by side | 43.8 minutes | 16,440 s | coverage 32.9 minutes (8,676 s of CPU), mutants 43.7 (7,315 s), formal 8.7 (384 s), lint 4.0 (63 s), elab 1.5; failed only on M60, whose test fails on the design | `.ci/run` on a clean clone, empty HOME, idle machine |

`make model` model-checks the slice protocol and pipeline with Rumur, `make synth` synthesizes and times the block, `make pnr` lays out the slice, the whole block and the units, and `make gate` runs the synthesized netlist. These run outside CI. The EDA tools behind the targets, and their versions, are described in `tools/README.rst`.

## Repository layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL and its file lists (`pt_llc.f`, and `pt_llc_macros.f` for the RAM macro models) |
| `dv/` | testbenches, test lists, test inputs (`dv/tests/cases`), coverage, formal proofs, macro models and mutants |
| `doc/` | interface specification, microarchitecture, design review, test plan, physical design guide |
| `model/` | Murphi models of the slice protocol and pipeline |
| `syn/` | timing constraints, the layout configuration and its report check |
| `sw/` | the register header |
| `tools/` | the EDA tools' wrappers, versions and the step each one runs (`tools/README.rst`) |

## Known issues

Each line is a miss (a target, check or feature not yet met), a weakness found by a test, a probe or by reading the design, or a limit of the specification, with its reason. The runs that fail on the current design are listed in `dv/tests/known_failures.txt` and described in `dv/FAILURES.md`.

- Miss: the whole block (`make pnr LAYOUTS=top`) routes clean, is equivalent and meets hold on this RTL, but misses setup by 552.3 ps at WC and 24.8 ps at BC. Paths of the channel still run in one cycle across it: the reset input gating the AXI handshake outputs (a combinational gate that the specification's reset rules ask for), the APB read data and PSLVERR, the error log's capture, the reorder buffer's R data, and the 1.0 to 1.4 mm wires between the crossbars and the slice pins. These need registers in the RTL. The report check also finds 84 bits of the error log's slice capture untimed.
- Miss: the data array laid out alone misses setup at the slow corner by 133.3 ps, because of long wires into its RAM pins, though it meets the clock inside the slice.
- Miss: `.ci/run` takes 45.2 minutes on eight cores (commit a0bb454, beside a layout run), against the half hour that CI aims at. Its mutant step alone runs for the whole 45.2 minutes, because 59 of its rows each build and run a copy of the top-level model, and the coverage step's tier and unit testbenches take 33.6 minutes beside it.
- Miss: `.ci/run` does not fit the 100 minutes aimed at on two cores. On commit a204aa2, pinned to two cores, its coverage step alone took 104 minutes, and the run was stopped at 135 minutes. Its last run on eight cores (commit a0bb454) took 15,670 s of CPU, so on two cores it needs at least 131 minutes. The tier's coverage runs and the mutant table's top-level builds (about 50 s of model generation for each of 59 copies) are most of that CPU time, and a run's CPU time rose by up to a third on a loaded machine.
- Miss: the formal proofs cover units with their neighbours modelled, not the whole slice, and the reorder buffer and the write tracker's same-ID order and chain invariants are proved only to depths 13, 14 and 10, because their inductions did not finish (`dv/formal/README.rst`).
- Not built: the later features of the requirements (a per-partition stride prefetcher, far atomics, way power-down with retention, a patrol scrubber and per-partition MSHR reservation), because the registered slice boundary came first.
- Weakness: the valid flops of four slice outputs (`o_rd_valid`, `o_wack_valid`, `o_mrd_valid`, `o_wb_valid`) also feed the slice's idle status through one gate each, so the layout cannot stand them at their pins alone.
- Weakness: `pt_slice_lookup` (890 lines, about 220 of them assertions), `pt_rob`, `pt_set_walker`, `pt_slice_core`, `pt_slice_ctrl` and `pt_mshr_file` are past the 600 lines a module should keep to.
- Weakness: a tag injection is reported done from flops, so `ERR_INJ.ARM` clears exactly at the specification's limit of 4 cycles after the flipped entry is written, with no cycle to spare.
- Weakness: each `mix_rand` seed runs 130,000 to 220,000 cycles, about 100,000 of them in the block's own walks (CAR entry and whole-cache commands), so only its first seed runs in CI. It prints, but does not check, the lines retained under each pointer limit.
- Weakness: in the range-walk seeds of `wr1_walk_forward` (1 to 6) the forwarding window lies on the last offset of the sweep, so one more cycle of latency would take the test off its aim.
- Weakness: the credit checker of the formal proof (`dv/formal/credit_props.sv`) is bound in simulation on every slice's request channel only; the read-half, write-ack, memory-read and write-back channels are checked by the assertions of their senders and receivers.
- Weakness: tests aimed at a cycle window (`sc_dr3`, `sc_fill_wait`) lose their aim when the pipeline's latency changes, so their sweeps were re-centred for the registered boundary, where a fill reaches the slice about 12 cycles after the memory latency.
- Weakness: mutants M39 and M49 are waived survivors by reasoning, because M39's equivalence proof did not finish in 25 minutes and M49's fault enters through the arbiter, outside the module a proof can take (`dv/mutants/waivers.tsv`).
- Weakness: the worst setup slack of the whole-slice layout moved by about 245 ps between runs of nearly the same RTL and settings (runs 4 and 5), so a slice that meets the clock once may fail in the next run.
- Weakness: the slice arbiter and slice control meet setup by only 25.0 and 36.6 ps when laid out alone, because units with many ports are laid out at 2% to 11% utilization so that every pin fits on the die edge.
- Weakness: only the 8 top-level tests of `dv/tests/sim_subset` run four-state, because a four-state run took up to about 25 times as long as in Verilator, and their RAMs start from random two-state contents (`tools/README.rst`).
- Weakness: the slice testbench does not check the slice's outputs for X, and the gate-level test is two-state, because the audit cannot run on the netlist.
- Weakness: `wr7_poison_hold_walk` cannot show that the slice's read hold acted, because the hold is not visible at the ports, so only slice testbench seed 28 reproduces the hang.
- Weakness: while several poisoned lines of a slice wait for their invalidation, the slice holds its reads for up to 4,096 cycles (asserted), because they wait until a slot is free.
- Weakness: the fixes of DR1 to DR14, the read-out hazard compare and the response crossbar's mask have had no independent review, and the review of WR1 to WR10 missed the stale fill that a later soak found (`dv/FAILURES.md`).
- Weakness: no assertion bounds the wait of a walker operation while the read hold is up, and only the directed tests check that every flipped tag entry is reported, as the code review noted.
- Weakness: a read hit accepted 1 to 4 cycles after another slice's read on the same port takes up to 19 cycles, and one behind a line read of its own slice on another port up to 18, and the added cycles are spent in the response crossbar, not on the R channel (`probe_hit_xbar`). Such hits are not unloaded. Unloaded hits take at most 16 cycles on every port.
- Weakness: a flipped bit of the retention record beside a tag entry counts down the wrong pointer when the entry's meta code is also uncorrectable, because the record carries no code of its own.
- Weakness: a read hit behind a miss of another ID takes exactly the 16-cycle limit, and a slow burst stops AR acceptance once 31 bursts or 63 line slots are held behind it, because a burst that is not the oldest of its port waits until all its lines are in.
- Weakness: an MSHR answer of one target takes 3 cycles and an entry stops taking merges one cycle before its line completes, because P3 commands reach the MSHR entries a cycle late (streaming misses still keep memory R 94.7% busy).
- Weakness: a poisoned word that takes one more bit flip decodes as a corrected good word for 16 of its 72 bit positions, because poison inverts the check bits.
- Weakness: illegal bursts (INCR crossing 4 KiB, FIXED over 16 beats, burst type 3) are caught only by assertions, and an INCR that needs more than 64 lines stalls its port.
- Weakness: FIXED write bursts run at one beat every two cycles.
- Weakness: while victim selections keep retrying on a full write-back buffer, MSHR passes can hold off new requests to the same bank.
- Weakness: the state RAM and the SCT take a write on every valid P3 pass, which costs RAM write power, because a pass that changes nothing writes its own view back.
- Weakness: a select chooses its victim and reads its destinations' pressures from the RAM words without the forwarding, so it relies on the arbiter's select interlock, which `make formal` assumes (`lookup_fwd`) and assertions check in simulation.
- Weakness, by reading the design: `STATUS.IDLE` does not cover a CAR or maintenance command for the first cycles after its write, so a `CTRL.SLICES` change on an empty, disabled block written within about 8 cycles of `CAR_CMD.ENTER` or `MAINT_CMD.START` can be accepted while that walk uses the old slice count. No test drives it.
- Weakness: a maintenance command during which CAR is exited walks its whole scope a second time, because the walker cannot tell which of the sets it has passed held lines of the former window ways. Such a command can take up to twice as long. By reading the design, a range walk of one set may also walk it again when no skipped way was passed over, if a locked way is answered busy until the last way is issued and the exit comes in between; no test drives it, and the walker testbench accepts either outcome for range walks in that window.
- Weakness, by reading the design: in the one cycle between the end of a maintenance command and the launch of a `CAR_CMD.ENTER` written during it, new retentions are not held off, so `CNT_RET_INSERTS` can count one retention that a model holding them off for the whole pair would not (design review HR11). Data is not affected.
- Weakness, by reading the design: a flush or discard exit raises `MAINT_DONE` four cycles before the slices allocate in the former window ways again, where the specification says the ways are unlocked when `MAINT_DONE` is raised (design review HR12).
- Limit of the specification: a maintenance walk that has passed the window's sets while CAR was live has skipped its locked ways, so a keep exit that arrives after that, before `MAINT_DONE`, leaves the former window lines as they were. The specification skips locked ways while CAR is live and does not say which moment of the walk counts.
- Weakness: a not-ready write never probes retained copies, so it answers SLVERR for a line that survives only as a retained copy, where a read would be served from the copy. It needs memory-ready to fall after rising.
- Limit of the specification: it does not say whether a burst that meets the write-backs of a flush exit from CAR before memory-ready may wait for memory-ready. The design holds it, and the bursts behind it on its port, until memory-ready (`win_car_exit` seeds 2, 4 and 6, known failures).
- Limit of the specification: it does not say whether one engine's command refuses the other's. `CAR_CMD.ENTER` during a maintenance command is accepted and both raise `MAINT_DONE`, while `MAINT_CMD.START` during a CAR walk is refused (`regs_legal_engines` reports it).
- Limit of the specification: the sentence on the last read of a clean retained copy to get SLVERR for an uncorrectable word is not consistent with the rule that reads accepted before the finding read's beat may find the word again.
- Limit of the specification: 64-byte read hits at random 16-byte offsets receive 61.9% of R beats on the worst port (`release_hit_bandwidth_unaligned`), because the target does not say that the reads are line-aligned and such a read needs two lines.
- Limit of the specification: `ERR_INJ` accepts arming for a slice that is not enabled, and the response to a burst that straddles the live CAR window's edge before memory-ready is not stated.
- Limit of the specification: it gives no bound on a port's wait during a flush exit from CAR. With 4,096 window lines and 72% back-pressure on the memory W channel, every port waited more than 20,644 cycles for a response (`mix_rand` seed 8).
