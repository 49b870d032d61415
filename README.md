# Poteau-LLC

Poteau-LLC is a 2 MiB, four-slice, 16-way last-level cache with 64-byte lines, written in SystemVerilog. It sits between the AXI fabric of a Wi-Fi 7 access-point SoC and its DDR controller, as a memory-side cache: the application cluster keeps its own coherence.

```
 cluster  radio0 radio1 radio2 packet           APB4      mem_ready
    |       |      |      |      |                |            |
 +--v-------v------v------v------v--+        +----v-----+   sync
 | ingress x5: burst split, hash,   |<-cfg---| registers|<----+
 | reorder buffer, write tracker    |        +----------+
 +--------+----------------^--------+
   request crossbar 5->4   | response crossbar 4->5
 +--------v----------------+-------------------------------+
 | slice x4: arbiter, tag pipeline, hazard CAM, replay     |
 | queue, MSHR file, replacement, data banks with SECDED,  |
 | write-back buffer                                       |
 +--------+--------------------------^---------------------+
          | reads, write-backs       | fills
 +--------v--------------------------+------+
 | memory port: arbitration, write ordering |---> AXI4 256-bit to DDR
 +------------------------------------------+
```

## Features

These work and are tested at the top level:

- Five AXI4 subordinate ports (128-bit data, 40-bit address, 6-bit ID), each with 32 reads and 32 writes outstanding, INCR, WRAP and FIXED bursts, narrow and unaligned transfers, and same-ID response order across slices.
- Partition on AxUSER[2:0] with eight way masks of 1 to 16 ways that may overlap and change under traffic.
- One, two or four enabled slices with the slice hash of the specification, 512 sets of 16 ways each.
- Per-slice pipeline with a two-cycle tag lookup, a hazard CAM over MSHRs, victims, write-back buffer and replay queue, and an 8-entry replay queue that keeps per-line order.
- 32 MSHRs per slice with secondary reads, partial-write merge, full-line writes without a memory read, the no-allocate path, and fill errors answered with SLVERR while merged bytes still reach DRAM.
- SRRIP or tree-PLRU replacement, chosen at run time, with victims chosen at fill time under the current mask.
- Eight data banks per slice with (72,64) SECDED, read-modify-write for partial writes, and poison kept through write-back. Tags carry parity and a SECDED code over their meta fields.
- 8-entry write-back buffer per slice and a 256-bit AXI4 manager with 128 reads outstanding and read-after-write and write-after-write ordering per line.
- APB4 register file with the full address map, PSLVERR rules and two interrupt lines.
- Memory-ready handling: SLVERR and no memory traffic before memory-ready.

Not yet built: set cooperation (pressure, SCT, retention and probes), stash classification, the CAR and maintenance engine, the error log and error injection, and the performance counters. Their registers are defined; the ones that would start an engine answer PSLVERR.

## Measured results

All figures are with four slices, from `make test`.

| Target | Required | Measured | Test |
|---|---|---|---|
| Unloaded read hit, AR accepted to first R beat | at most 16 cycles | 14 cycles | `perf_hit_latency` |
| Five ports of random 64-byte read hits, share of R beats | at least 90% | 98.4% (worst port) | `perf_hit_bandwidth` |
| Two ports streaming misses at 150-cycle memory latency, memory R busy | at least 85% | 95.8% | `perf_miss_stream` |

## Running

The test command is:

```
make lint elab test
```

`lint` runs Verilator `-Wall` and slang on `rtl/pt_llc.f`, with every waiver and its reason in `lint/`. `elab` reads the whole design in synthesis and refuses latches, combinational loops, undriven and multiply driven nets. `test` runs the top-level suite (`dv/run_tests.sh`, a C++ testbench under Verilator) and the slice testbench (`dv/slice/run.sh`) in the simulator. `make model` model-checks the slice protocol with Rumur, `make synth` synthesizes and times the block, and `make mutants` runs the mutant table. The EDA tools behind these targets, and their versions, are described in `tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL and its file lists (`pt_llc.f`, and `pt_llc_macros.f` for the RAM macro models) |
| `dv/` | testbenches, test list, test inputs (`dv/tests/cases`), macro models and mutants |
| `doc/` | interface specification, microarchitecture, design review, test plan |
| `model/` | Murphi models of the slice protocol and pipeline |
| `syn/` | timing constraints |
| `sw/` | the register header |
| `tools/` | tool wrappers |

## Known issues

Each line is a feature not yet built, a target or check not yet met, or a weakness found by a test, a probe or by reading the design.

- Not built: set cooperation, stash classification, the CAR and maintenance engine, the error log and error injection, and the counters. The review cases that need them (DR2, DR3, DR9, DR11, DR13, DR14, R2, R3, R6 and the CAR half of R5) are rules in the specification and cases in the test plan, not tests.
- The miss count with retention on and off for a skewed ring-buffer trace is not reported, because set cooperation is not built.
- Timing is not met at 600 MHz. `make synth` times the netlist at the ASAP7 slow corner with wires estimated by fan-out. Its last full run on the current design gave a worst setup slack of -116 ps, in the ingress reorder buffer, and the P2 victim selection missed by 44 to 115 ps in the four slices (the state RAM's output through the 16-step lowest-way chain of `pt_repl_select`). An earlier run gave -148.6 ps, and the write-back hand-off into the memory port's write table has missed by up to 51 ps. Run-to-run noise is about 50 to 100 ps. Hold is not timed.
- `make pnr`, equivalence checking of a routed netlist and a gate-level test have not been run.
- Line and branch coverage, formal proofs and the mutant run are not part of CI yet. A mutant needs a full rebuild of the top (about three minutes on two cores), so the table does not fit the ten-minute CI; `make mutants` runs it outside CI.
- Two mutants survive their tests (`dv/mutants/README.rst`): M01 (victim flag of a select pass that takes an invalid way) and M13 (any register write clears the `IRQ_STATUS` bits set in its data; no test reads `IRQ_STATUS` while a bit is set), so `make mutants` fails. M29 was proved equivalent with eqy and is waived; that proof's configuration is not in the repository.
- The top-level suite runs in Verilator, two-state; the simulator runs it several times slower, so only the slice testbench runs four-state in CI.
- The models check the rule that a request replays behind any older pass to its line; the pipeline lets a hit go ahead, which no model checks.
- A poisoned word (check bits inverted) that takes one more bit flip decodes as a corrected good word for 16 of its 72 bit positions.
- Each port returns R bursts and B responses in acceptance order for all IDs, so a slow burst holds back other IDs on that port.
- Illegal bursts (INCR crossing 4 KiB, FIXED over 16 beats, burst type 3) are caught only by assertions; an INCR that needs more than 64 lines stalls its port.
- A write with no strobes to an absent line allocates the line and marks it dirty, which costs a write-back.
- FIXED write bursts run at one beat every two cycles.
- The MSHR fill buffers are flops, about 16 Kbit a slice.
- MSHR answers start about three cycles after the last fill beat, one entry at a time.
- While victim selections keep retrying on a full write-back buffer, MSHR passes can hold off new requests to the same bank.
- A double-bit error in a tag's meta code guesses the valid bit, so the valid-line count behind `STATUS.EMPTY` can drift by one.
- Verilator does not check the bounded-progress assertions written with `##[0:N]`, so a starved MSHR pass is found only by the testbench's hang watchdog.
- When memory-ready falls, a transfer already offered on the manager port stays offered, as AXI4 requires, so the controller can still take it.
- Three units carry their own small FIFO and round-robin arbiter (`pt_ingress_fifo`, `pt_mem_fifo`, `pt_slice_fifo`; `pt_ingress_rr_arb`, `pt_mem_arb`, `pt_mshr_arb`), which should become one shared module each.
