# Salamanca-XGCD

Salamanca-XGCD is a large-integer extended-GCD and modular-inversion engine
written in SystemVerilog. It takes jobs from per-context descriptor rings in
host memory over an AXI4 master, reduces each operand pair on a carry-save,
subtraction-based core, and writes the gcd with signed Bezout coefficients, or
the canonical inverse, followed by an in-order completion record.

```
  AXI4-Lite 32b                                      AXI4 128b master
       |                                                    |
  +----------+  cfg/status  +----------+  desc reads   +---------+
  | slx_regs |<------------>| slx_ring |-------------->|         |
  +----------+              +----------+               |         |
       ^                      |      | invalid jobs    |         |
       | irq events      jobs v      +--------+        |         |
       |              +-----------+           |        | slx_dma |
       |              | slx_stage |---- operand reads ->|         |
       |              +-----------+           |        |         |
       |                    | words           v        |         |
       |              +-----------+      +---------+   |         |
       |              | slx_core  |----->| slx_cpl |-->|         |
       |              +-----------+      +---------+   +---------+
       |               x NUM_CORES        |   result and record writes
       +----------------------------------+
```

## Features

- Build width W from 64 to 2,048 bits (multiple of 64), 1 to 4 reduction
  cores, 1 to 16 contexts. A job declares its own width from 64 to W.
- XGCD (g, b_a, b_b with b_a*A + b_b*B = g) and INV (inverse in [0, m) or
  NOT_INVERTIBLE with g), in fast and constant-time modes.
- Carry-save state with 23 late-selected candidates per Bezout variable,
  control precomputed one cycle ahead and replicated per 64-bit slice,
  delta tracking in clog2(W) + 2 bits.
- Common power of two stripped and restored, operand swap for an even
  stripped b0, residue checker mod 2^61 - 1 with one rerun and FAULT.
- Per-context rings with completion-slot and credit reservation before fetch,
  weighted round-robin, descriptor validation, abort and drain.
- AXI4 DMA with 16-beat bursts split at 4 KiB and eight reads and eight
  writes outstanding. Result data is written and acknowledged before its
  record, and records are posted in submission order per context.
- Post-reset clearing sweep of the datapath and RAMs before any dispatch.

The key unit and the debug window are not built yet, and the upset target is
missed at W = 64. `doc/known_issues.rst` lists everything that is missing or failing.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL and file lists (`common.f`, `core.f`, `top.f`) |
| dv/ | Reference model, testbenches, test cases |
| doc/ | Interface specification, algorithm, microarchitecture, test plan, review, known issues |
| syn/ | OpenROAD flow configuration and constraints (ASAP7) |
| sw/include/ | C register header |

## Running

The test command is `make ci`, which runs `lint`, `test`, `elab` and
`mutants` and ends with a line of passed and failed checks. A failing check
that `doc/known_issues.rst` names is reported there and does not fail the
run. On an 8-core machine it takes about 20 minutes. It needs Verilator 5,
slang, Yosys with read_slang, Python 3.11 and GNU make.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on each shipped configuration |
| `make test` | Model tests, unit testbenches, core vectors, top-level tests |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make mutants` | The mutant table run against its tests, part of `make ci` |
| `make mutant-proofs` | SymbiYosys miters of surviving mutants against the RTL |
| `make coverage` | Line and branch coverage of `rtl/` over unit, core and top-level tests (not part of `make ci`) |
| `make formal` | SymbiYosys proofs at W = 8 to 16 (not part of `make ci`, see the known issues) |
| `make perf` | Target figures on the core harness and the sustained top-level load |
| `make faults` | Single-bit upset campaign at W = 64 and 1,024 |
| `make nct` | Constant-time bound study (exhaustive and adversarial) |
| `make synth` | Yosys synthesis and OpenSTA timing on ASAP7 at the slow corner |
| `make pnr` | The OpenROAD flow on `slx_top` at W = 128 with one core (not yet run) |

The OpenROAD flow configuration in `syn/` builds `slx_top` at W = 128 with
one core on ASAP7 at 575 MHz (`syn/config.mk`, `syn/constraint.sdc`). Neither
the layout nor the full-size synthesis has been run to completion yet.

## Measured results

Each figure names the make target that measured it. The core harness runs
the RTL at W = 1,024 with operands streamed at the stage's largest latency
and no result backpressure.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Fast-mode mean iterations, 1,000 seeded pairs with odd b0, W = 1,024 | at most 1.3*W | 1.102*W (max 1.141*W) | `make perf` |
| Pre- plus post-processing cycles per job, W = 1,024 fast, XGCD and INV | at most 160 | 131 worst, 121 mean | `make perf` |
| Constant-time cycle count, all 65,536 pairs at W = 8, XGCD and INV | identical | 78 and 82 cycles, one value each | `make perf` |
| Constant-time cycle count, seeded sets at w = 256 and 1,024 | identical | one value per opcode and width | `make perf` |
| Constant-time update cycles N_ct(w) | at most 1.75*w | floor(1.75*w): 14, 448, 1,792 at w = 8, 256, 1,024 | `make perf`, `make nct` |
| Core busy, 8 contexts x 16 jobs, 150 to 300 cycles latency, stalls on every AXI channel, W = 1,024, two cores | at least 90% | 99.6% and 99.6% in steady state | `make perf` |
| Model fast-mode mean at w = 1,024 (model figure) | at most 1.3*w | 1.102*w | `make nct` |
| Iteration path, `slx_core` W = 1,024, slow corner, before placement | 1,739 ps | 1,195 ps | `make synth` |
| `slx_ctl` control path, same run | 1,739 ps | 1,186 ps | `make synth` |
| Worst setup slack, `slx_top` W = 128 one core, before placement | at least 0 | -63.7 ps (DMA page register) before the splitter fix, not rerun since | `make synth` |
| Reported share of result-changing single-bit upsets, 1,000 uniform points, W = 1,024, seed 1 | at least 99% | 99.84% (625 of 626) | `make faults` |
| Same at W = 64 | at least 99% | 98.66% (295 of 299), missed | `make faults` |

The constant-time bound study (`make nct`) runs every pair exhaustively up to
w = 8 in its quick form and to w = 12 in full, and an annealing search at 16
to 1,024 bits. The exhaustive worst case meets floor(1.75*w) exactly at
w = 3, 4, 5, 6, 7, 9, 10 and 11, so the bound has no margin at small widths.
The search rows at 16 bits and above are lower bounds of the worst case, not
proofs, and the margins they show there (for example 610 iterations at
w = 1,024) are not evidence that the bound holds.
