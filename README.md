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

## Measured results

All figures are with four slices, from `make test` (the test that measured each is named). The timing figures are from `make synth`.

| Target | Required | Measured | Test |
|---|---|---|---|
| Unloaded read hit, AR accepted to first R beat | at most 16 cycles | 15 cycles (15 with retention on) | `perf_hit_latency`, `sc_perf_hit_latency` |
| Read hit behind a miss of another ID on the same port | at most 16 cycles | 16 cycles | `resp_order` |
| Each serial secondary probe | at most 3 cycles | +3 for the first probe, +1 for each further one | `sc_perf_probe` |
| Five ports of random 64-byte read hits, share of R beats | at least 90% | 98.5% worst port (98.5% with retention on) | `perf_hit_bandwidth`, `sc_perf_hit_bandwidth` |
| Two ports streaming misses at 150-cycle memory latency, memory R busy | at least 85% | 94.1% (retention on: 94.3% serial, 93.5% parallel probes) | `perf_miss_stream`, `sc_perf_miss_stream` |

The miss count of a skewed ring-buffer trace (a few hot sets cycling through more lines than their ways, the rest cold; parameters in `dv/tests/cases/sc_ring_trace.txt`) is a report, not a pass criterion. Of 1,200 accesses, 1,199 miss with retention off and 375 with retention on (32 lines retained, 176 secondary hits), measured by `sc_ring_trace`.

`make synth` synthesizes the whole block at the ASAP7 slow corner (1,009,251 cells, 696 macros). Its estimate of the layout (wires, clock tree, port buffers) meets the 1,667 ps clock with 56 ps to spare. Timed on the netlist with an ideal clock and wires estimated by fan-out, the worst setup slack is -293.5 ps, with 1,148 failing endpoints:

| Unit | Worst slack (ps) | Failing endpoints |
|---|---|---|
| memory port read path, from the input FIFO's head into the parking and issue registers | -293.5 | 202 |
| set walker, from the slot states into the operation register | -123.7 | 91 |
| slice lookup: tag RAM through the tag checks into the hit at P2, and P1 into the tag RAM write data | -43.7 | 842 |
| counters (hit and miss counts) | -21.1 | 6 |
| replay queue, from the MSHR file's probe result | -16.5 | 7 |

The figures of a single path move by up to about 150 ps between runs of nearly the same netlist, because the fan-out buffering of late signals differs. Of the four whole-block runs made while this version was built, two found no failing path in the memory port's read path and two found it failing (by -311 ps and by the -293.5 ps above).

Every other unit meets the clock on the netlist. Hold is not timed.

## Running

The test command is:

```
make lint elab test
```

`lint` runs Verilator `-Wall` and slang on `rtl/pt_llc.f`, with every waiver and its reason in `lint/`. `elab` reads the whole design in synthesis and refuses latches, combinational loops, undriven and multiply driven nets. `test` runs the unit testbenches (`dv/slice` in the simulator, four-state; `dv/sc`, `dv/mshr` and `dv/walker` in Verilator) and the top-level suite (`dv/run_tests.sh`, a C++ testbench under Verilator, which joins the lists `dv/tests/testlist*`). The top-level suite (230 runs) takes about 60 CPU minutes of tests after its build.

`make model` model-checks the slice protocol with Rumur, `make synth` synthesizes and times the block, and `make mutants` runs the mutant table (`dv/mutants/README.rst`). The EDA tools behind these targets, and their versions, are described in `tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL and its file lists (`pt_llc.f`, and `pt_llc_macros.f` for the RAM macro models) |
| `dv/` | testbenches, test lists, test inputs (`dv/tests/cases`), macro models and mutants |
| `doc/` | interface specification, microarchitecture, design review, test plan |
| `model/` | Murphi models of the slice protocol and pipeline |
| `syn/` | timing constraints |
| `sw/` | the register header |
| `tools/` | tool wrappers |

## Known issues

Each line is a target or check not yet met, a test that fails, or a weakness found by a test, a probe or by reading the design.

- Timing is not met at 600 MHz on the netlist: `make synth` gives a worst setup slack of -293.5 ps with 1,148 failing endpoints (table above), with the layout estimate at +56 ps. The paths of the previous version's table (arbiter and replay queue, return and write-ack queues, set-cooperation decision, MSHR file, victim path, pressure array, retention queue, reorder buffer) were pipelined over two rounds and meet the clock in that run. What is left runs from the memory port's read input FIFO through the write-table compare and the slice arbitration into the parking and issue registers (it failed in two of four runs), from the set walker's slot states into its operation register, through the tag checks into the hit at P2 and from P1 into the tag RAM write data (limited by the RAM wrapper's row-select fan-out), in the hit and miss counters, and from the MSHR file's probe result into the replay queue. Hold is not timed.
- `make pnr`, equivalence checking of a routed netlist and a gate-level test have not been run.
- Line and branch coverage and formal proofs are not part of CI yet.
- Mutants are outside CI, because a mutant needs a full rebuild of the top (the whole table took 28 minutes on eight cores). Every row was run on the current design (`dv/mutants/README.rst`): 28 are killed, 4 proved equivalent, and M46 waived, because it is unreachable by reasoning but not proved.
- The top-level suite runs in Verilator, two-state; the simulator runs it several times slower, so only the slice testbench runs four-state in CI.
- While several poisoned lines of a slice wait for their invalidation, the slice holds its reads until a slot is free, for at most 4,096 cycles (asserted).
- The fixes of the second design review (the retention record beside each tag entry, write-back of a victim forwarded during a walk, the double walk of CAR entry, the retry of a poisoned-line inspection while an MSHR holds its line) have been tested but have not had an independent review of their own.
- The retention record beside each tag entry carries no code of its own. It is read only where the entry's meta code is uncorrectable, so a flipped record bit matters only together with a meta double-bit error in the same entry, and then counts down the wrong pointer.
- A read hit behind a miss of another ID takes exactly the 16-cycle limit, with no margin. A multi-line burst that is not the oldest of its port waits until all its lines are in, and a slow burst stops AR acceptance once 31 bursts or 63 line slots are held behind it.
- An MSHR answer of one target takes 3 cycles, misses take one cycle longer than before the fill buffers moved to RAMs, and allocations and write merges are refused while a forwarded victim is due. Because P3 commands reach the MSHR entries a cycle late, an entry stops taking merges one cycle earlier before its line completes, and streaming misses keep the memory read channel 1.3 points less busy than before (94.1%).
- A memory read error is logged with syndrome 2 whether the response was SLVERR or DECERR.
- A poisoned word (check bits inverted) that takes one more bit flip decodes as a corrected good word for 16 of its 72 bit positions.
- Illegal bursts (INCR crossing 4 KiB, FIXED over 16 beats, burst type 3) are caught only by assertions; an INCR that needs more than 64 lines stalls its port.
- FIXED write bursts run at one beat every two cycles.
- While victim selections keep retrying on a full write-back buffer, MSHR passes can hold off new requests to the same bank.
- When memory-ready falls, a transfer already offered on the manager port stays offered, as AXI4 requires, so the controller can still take it.
- The state RAM and the SCT take a write on every valid P3 pass (the unchanged word for a pass that changes nothing), which costs RAM write power.
- The SCT forwarding into P2 selects by set alone, and the destination pressures are read from the SCT word without its capture; both rely on rules that assertions check (`a_sct_unwritten`, `a_state_unwritten`), not on construction.
