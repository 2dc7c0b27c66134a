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
  stripped b0, residue checker mod 2^61 - 1 with one rerun and FAULT. The
  result words are folded again as they leave the core for the result slot.
- Per-context rings with completion-slot and credit reservation before fetch,
  weighted round-robin, descriptor validation, abort and drain.
- AXI4 DMA with 16-beat bursts split at 4 KiB and eight reads and eight
  writes outstanding. Result data is written and acknowledged before its
  record, and records are posted in submission order per context.
- Post-reset clearing sweep of the datapath and RAMs before any dispatch.
- Debug window per core: halt before an update, single step, and readout of
  a, b, u, y, m, n, delta, the iteration count and the job through a
  word-serial converter that leaves the state untouched.
- Secret jobs take their operands from the key manager port and return their
  results there, with up to two requests open per core, one word per cycle
  each way. The core, the staging slot and the result slot are cleared after
  every secret job in a fixed number of cycles. KEY_TIMEOUT bounds both a key
  request and a result packet, so a key manager that stops taking results
  delays other contexts by a bounded time and loses only its own packets.

This is release 1.0 (CONFIG[31:28] reads 1). Every feature is built, every
numeric target of the requirements is met apart from the `make ci` run time,
which the known issues list, and every unit lays out clean on the final RTL
with the steps of `make pnr`. Before placement the whole engine at
W = 1,024 meets the clock under the stock mapping with its wide adders timed
apart, and also when mapped whole under the lighter script that the wide
datapath needs.
`doc/known_issues.rst` lists what is open at the release.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL and file lists (`common.f`, `core.f`, `top.f`) |
| dv/ | Reference model, testbenches, test cases |
| doc/ | Interface specification, algorithm, microarchitecture, test plan, review, known issues |
| syn/ | OpenROAD flow configuration and constraints (ASAP7) |
| sw/include/ | C register header |

## Running

The test command is `make ci`. It runs `lint`, the unit, core and
top-level tests of `make test` with coverage on, the coverage check and the
target checks of `make test`. The model tests, `elab`, the quick proofs of
`make formal-ci` and `mutant-proofs` are single-threaded, so they run in a
second lane beside the simulations. `mutants` follows, and the run ends with
a line of passed and failed checks. A failing check that
`doc/known_issues.rst` names is reported there and does not fail the run.
`make synth` and `make pnr` fail on every failing check, named there or not,
and on a check of theirs that recorded no result. `make ci` needs
Verilator 5, slang, Yosys with read_slang, Python 3.11 and GNU make, and it
uses ccache where it is installed. `.ci/run` installs ccache if it is
missing.

`make ci` must finish within 60 minutes on two cores. `.ci/run` on a
clean clone of the final RTL and tests with an empty HOME, pinned to two
cores of an 8-core machine (`taskset -c 0,1`, so `JOBS` is 2), passed 490
checks and failed none in 67 minutes (4,043 s), past the 60-minute
limit. A layout ran on other cores of the machine for its first 18 minutes.
The known issues list this.
`JOBS` defaults to the number of cores that `nproc` reports. Every check
writes its elapsed seconds to `build/times.txt`. The Verilator C++ builds go
through ccache with the cache in `build/ccache`, so the runtime library and
the standard classes are compiled once per run.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on each shipped configuration |
| `make test` | Model tests, unit testbenches, core vectors, top-level tests on every build of `dv/top/configs.list`, and the target checks below |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make mutants` | The mutant table run against its tests, part of `make ci` |
| `make mutant-proofs` | SymbiYosys miters of surviving mutants against the RTL, one check per row, part of `make ci` |
| `make coverage` | The unit, core and top-level tests of `make test` built with coverage, then the line, branch and cover point check that `make ci` also runs |
| `make formal` | The z3 ring step and every SymbiYosys proof at W = 8 to 16, up to 45 minutes per proof on an idle machine (the constant-time proof took 50 minutes beside other runs), with the abort proof `order_abort` and the unbounded ordering and abort attempts of `order_pdr` (30 minutes) run only here (not part of `make ci`) |
| `make formal-ci` | The proofs that finish in minutes (shift, zero, algebra, the z3 ring step, ctl_upset, order_cpl at depth 13, order_ring at depth 16, key_out), part of `make ci` |
| `make perf` | Target figures on the core harness and the sustained top-level load, failing on a missed target |
| `make faults` | Single-bit upset campaign at W = 64 and 1,024, failing on a missed target |
| `make nct` | Constant-time bound study (exhaustive and adversarial) |
| `make synth` | Yosys synthesis and OpenSTA timing on ASAP7 at the slow corner |
| `make pnr` | The OpenROAD flow unit by unit at W = 128 with one core, then the gate-level run of `slx_top` in Icarus |

Three target checks of `make test` run sets of `make perf` and
`make faults`, each built in a folder of its own. A check fails when its
figure misses the target or cannot be measured.

| Check | What it runs |
|---|---|
| `perf_fast_w1024` | The fast-mode set of `make perf` (mean iterations, pre- plus post-processing cycles) |
| `perf_load_w1024_c2` | The sustained top-level load of `make perf` (core busy share) |
| `faults_w64` | The W = 64 upset campaign of `make faults` |

A mutant that no test kills passes only on an equivalence proof or a waiver.
We prove these rows with SymbiYosys miters of the unit against its mutated
copy, closed by an unbounded induction (k-induction with smtbmc, or abc
pdr), and accept them in place of the eqy or mcy proof that the requirements
name. The induction of eqy assumes that matched signals are always equal,
and the registers that differ in these rows are equal only in some states.
The proof column of `dv/mutants/mutants.tsv` names the tool and engine.

The layout flow runs the stock OpenROAD flow on ASAP7 at 575 MHz, one unit
at a time, because `slx_top` at W = 128 with one core is about 254,000 cells.
Every unit is built from `syn/config.mk` and `syn/constraint.sdc`, with
`DESIGN` naming the unit, and with the parameters that `slx_top` gives it at
W = 128, one core and eight contexts.

| Unit | Size in `make pnr` |
|---|---|
| `slx_regs`, `slx_ring`, `slx_dma`, `slx_stage`, `slx_cpl`, `slx_key` | W = 128, one core, eight contexts |
| `slx_seq`, `slx_ctl`, `slx_red`, `slx_dbg`, `slx_cpa`, `slx_chk` | W = 64, one at a time, because `slx_core` is far past 40,000 cells at W = 128 (74,156 cells even at W = 64) |

Only the flow defines `SLX_RAM_MACRO`. With it, `slx_ram_1r1w` maps an array
above the flow's 4,096-bit limit to ASAP7 register-file macros (32 x 46,
64 x 64 or 128 x 64, by depth), and keeps smaller arrays as flops. At this
size only the reorder RAM of `slx_cpl` (32 x 129 bits) is mapped, to three
32 x 46 macros. Simulation and lint never set the define. The macro models
for simulation are in `dv/macro/`.

`make pnr` ends with the synthesized `slx_top` at W = 128 in Icarus
(`dv/gate/tb_slx_gate.sv`). Every gate-level run synthesizes the RTL under
test into `build/gate/` first. The first run starts every flop at X and checks
that every control output is known through reset, the clearing sweep and the
configuration writes. Two more runs give each flop without reset a random
power-up value (`dv/gate/slx_gate_flop.v`) and run one XGCD job, whose record
and result are checked against the reference model. The job is not run from
X, because the netlist passes on the X of inputs that are not selected. The
Bezout variables in the core stay X through their init select, so the
control outputs turn X about 50 cycles after the doorbell. This is
pessimism of three-valued simulation on the synthesized structure, not a
register that the job start fails to load, as the known issues explain.

## Measured results

Each figure names the make target that measured it. The core harness runs
the RTL at W = 1,024 with operands streamed at the stage's largest latency
and no result backpressure. Every figure below was taken on the final RTL
unless its row says otherwise.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Fast-mode mean iterations, 1,000 seeded pairs with odd b0, W = 1,024 | at most 1.3*W | 1.102*W (max 1.141*W) | `make ci` (`make test`, `perf_fast_w1024`), `make perf` |
| Pre- plus post-processing cycles per fast job at W = 1,024, from the last operand beat on R to the first AW of the result, beyond the T + 2 update cycles, XGCD and INV, one job at a time | at most 160 | 139 worst, 125.0 (XGCD) and 125.8 (INV) mean over 23 jobs each | `make ci` (`make test`, `top_pp_budget_c2_w1024`) |
| Same budget at the core harness, from the take of the job to the handoff of its result beyond T, 1,000 pairs | at most 160 | 131 worst, 119 (XGCD) and 121 (INV) mean | `make ci` (`make test`, `perf_fast_w1024`), `make perf` |
| Results of all 65,536 pairs at W = 8, XGCD and INV, fast and constant-time, against the model bit-exactly (coefficients, inverse, iteration count) and `math.gcd`, `pow` and the identity in exact integers | every job passes | 262,144 jobs in the fast shards and 262,144 in the constant-time shards, 0 failed | `make ci` (`make test`, `core_exhaustive_W8_*`) |
| Corner sets at the core: a common power of two up to 2^(W-1), a0 = b0, a0 = 1, all-ones at full width, W = 8 to 1,024 | every job passes | 54 runs of the `corners_W*` sets (fast, constant-time, abort, reset, upset and secret variants) passed | `make ci` (`make test`, `core_corners_*`) |
| SLVERR on the last operand beat of one context while another context's secret job runs, and an abort with one job in a core and one staged | defined status, other contexts exact | `key_slverr` passes at W = 64 and 256 with one and two cores, and `abort` on every build of the list, W = 64 to 2,048 | `make ci` (`make test`) |
| Parameter range at the top level: W = 64, 256, 512, 1,024 and 2,048, one to four cores, one to sixteen contexts (`dv/top/configs.list`) | every test passes | 300 top-level checks passed on 10 builds | `make ci` (`make test`) |
| Constant-time cycle count, all 65,536 pairs at W = 8, XGCD and INV | identical | 78 and 82 cycles, one value each | `make perf` |
| Constant-time cycle count, seeded sets at w = 256 and 1,024 | identical | one value per opcode and width | `make perf` |
| Constant-time update cycles N_ct(w) | at most 1.75*w | floor(1.75*w): 14, 448, 1,792 at w = 8, 256, 1,024 | `make perf`, `make nct` |
| Core busy, 8 contexts x 16 jobs, 150 to 300 cycles latency, stalls on every AXI channel, W = 1,024, two cores | at least 90% | 99.6% and 99.6% in steady state | `make ci` (`make test`, `perf_load_w1024_c2`), `make perf` |
| Model fast-mode mean at w = 1,024 (model figure) | at most 1.3*w | 1.102*w | `make nct` |
| Reported share of result-changing single-bit upsets, 1,000 uniform points, W = 1,024, seed 1 | at least 99% | 100.00% (611 of 611), and 182 of 182 named points | `make faults` |
| Same at W = 64 | at least 99% | 100.00% (296 of 296), and 176 of 176 named points | `make ci` (`make test`, `faults_w64`), `make faults` |
| Iteration path at W = 1,024, `slx_red_bezout` and `slx_red` timed alone, slow corner, before placement | slack at least 0 at 1,739 ps | +995.3 ps from the select copies, +1,014.5 ps state to state (Bezout), +920.1 ps worst of `slx_red` | `make synth` |
| `slx_ctl` control path at W = 1,024 timed alone | slack at least 0 at 1,739 ps | +373.7 ps, from the bit lengths at 30% input delay | `make synth` |
| Worst setup slack, `slx_top` W = 128 one core (253,255 cells), slow corner, before placement | at least 0 | +143.2 ps (`state_q` of `slx_seq` to `res_sum_q` of `slx_chk`), no failing endpoint | `make synth` (`synth_top_w128_c1`) |
| Worst setup slack, `slx_core` W = 128 with the Bezout variables as black boxes (65,459 cells), slow corner, before placement | at least 0 | +199.4 ps, no failing endpoint | `make synth` |
| Whole engine at W = 1,024 with two cores (549,654 cells), with every carry-save adder (`slx_csa`, in `slx_red`, the Bezout variables and the 64-bit lanes of `slx_cpa`) and the Bezout variables as black boxes, stock abc script, slow corner, before placement | slack at least 0 at 1,739 ps | +66.7 ps (`pc_q` of `slx_seq` to `res_sum_q` of `slx_chk`), no failing endpoint. The register write path of `slx_regs` has +279.1 ps. The boxed logic is timed by the W = 1,024 rows above and the `slx_cpa` layout | `make synth` (`synth_top_w1024_c2`) |
| Whole engine at W = 1,024 with two cores mapped whole with its hierarchy kept (1,500,516 cells, 101,121 flops), under the lighter abc script of the wide datapath | slack at least 0 at 1,739 ps | +68.7 ps (`read_ptr_q` of the key word FIFO of `slx_key` to `key_req_words_o` of `slx_stage_slots`), no failing endpoint | `make synth` (`synth_top_w1024_c2_fast`) |
| Layout, every unit at its `make pnr` size, one 575 MHz clock (1,739 ps) with minimum and maximum delays on every port: routed, no router DRC, setup and hold slack at WC and BC | all routed, 0 violations, at least 0 | met by every unit in the table below | `make pnr` |
| Gate-level `slx_top` W = 128 one core: control outputs known from X, one XGCD job | known, job passes | met. Every control output is known from X through reset and configuration, and the job passes from two random power-up states of the flops without reset (not from X) | `make pnr` (`scripts/gate.sh`) |
| Proofs at W = 8 to 16 | proved, bounded proofs with their depth | every proof of the table below passes apart from the `ring` task of `order_pdr`, an unbounded attempt beside the bounded and k-induction ordering proofs, which is undecided. The two Bezout invariants are closed at W = 8, 12 and 16 by the chain of load, step, run, hold and ring-step proofs in the test plan, not by one proof | `make formal`, `make formal-ci` |
| A core's wait for a result slot behind a key manager that never takes a result word again, both result slots of every core secret, W = 64, one and two cores | within the bound of the interface specification | with KEY_TIMEOUT 1,500: one core waited at most 1,327 cycles against a bound of 3,051; two cores at most 2,825 cycles against bounds of 6,059 to 6,155 (`key_out_stuck` and `key_out_stuck_mid`) | `make ci` (`make test`, `key_out_stuck`) |
| Abort of a context at the top level, counted from the accepted CTX_CTRL.abort write, with other contexts' jobs running, fetched ahead, halted, stalled on the key port or flooding the completion path | within C + k*L of the interface specification | 40 aborts of `abort_blocked`, `abort_key` and `abort_halted` took at most 100 cycles against bounds of 8,722 to 48,014 cycles. `abort_flood` (records of the aborting context stored while every other context floods the completion path with the W channel stalled 95% of the time) took 904 to 7,553 cycles against 26,796 to 318,536, with 41 to 212 write bursts ahead of its last record against write terms of 146 to 638. `key_out_abort` (the owning context aborted while its packet is held) took 32 cycles against 6,396 (one core) and 10,488 (two cores). Every build of the top list with two or more contexts, one seed each | `make ci` (`make test`) |
| Line and branch coverage of `rtl/`, every unit, core and top-level test of `make test` | at least 90% | 98.9% of lines (1,494 of 1,510), 97.4% of branches (1,143 of 1,174) | `make ci` (`make coverage`) |
| Covergroup bins of the unit, core and top-level testbenches and RTL cover properties | every bin hit or excluded | 513 of 513, 1 excluded with its reason | `make ci` (`make coverage`) |
| Mutants: one-line RTL faults drawn across the units, each caught by its test or proved equivalent, at most two waived | every row caught or proved, at most 2 waived | 63 rows: 58 caught, m01, m04, m06, m22 and m70 proved equivalent by SymbiYosys miters that `make ci` reruns, none waived | `make ci` (`make mutants`, `make mutant-proofs`) |
| `make ci` on two cores | aim 30 minutes, at most 60 | missed: 490 checks passed, none failed, in 67 minutes (4,043 s) on a clean clone with an empty HOME, pinned to two cores (`taskset -c 0,1`), while a layout ran on the other cores for its first 18 minutes (see the known issues) | `.ci/run` |

The layout of each unit, with `scripts/pnr.sh UNIT` on the final RTL and
the committed `syn/config.mk` (slacks in picoseconds, instances including
tap, fill and hold buffer cells). These are the steps that `make pnr`
runs, each checked by `scripts/pnr_check.py`, but they were run as separate
jobs and not as one `make pnr`. The detailed routing of `slx_cpl` peaks at
19.4 GB, so `make pnr` lays out one unit at a time and needs a machine with
24 GB and no other large job beside it.

| Unit | Size | Instances | Setup WC | Hold BC | Setup BC | Hold WC | Router violations |
|---|---|---|---|---|---|---|---|
| `slx_key` | one core | 7,841 | +33.7 | +7.5 | +358.6 | +31.4 | 0 |
| `slx_dma` | one core | 30,628 | +249.4 | +4.1 | +449.8 | +24.0 | 0 |
| `slx_regs` | W = 128 | 51,077 | +27.6 | +5.5 | +646.3 | +48.0 | 0 |
| `slx_stage` | W = 128 | 51,688 | +169.9 | +1.8 | +409.5 | +21.7 | 0 |
| `slx_ring` | W = 128 | 78,405 | +124.8 | +2.6 | +368.0 | +27.7 | 0 |
| `slx_cpl` | W = 128 | 149,794 | +115.8 | +9.9 | +644.2 | +43.5 | 0 |
| `slx_ctl` | W = 64 | 5,905 | +27.9 | +7.0 | +492.4 | +24.0 | 0 |
| `slx_seq` | W = 64 | 22,829 | +198.6 | +5.0 | +433.2 | +40.5 | 0 |
| `slx_dbg` | W = 64 | 5,449 | +439.4 | +0.5 | +544.4 | +35.7 | 0 |
| `slx_red` | W = 64 | 109,060 | +321.1 | +3.5 | +707.4 | +19.8 | 0 |
| `slx_cpa` | W = 64 | 49,469 | +141.4 | +8.0 | +367.7 | +41.9 | 0 |
| `slx_chk` | W = 64 | 85,045 | +32.2 | +3.1 | +617.4 | +29.2 | 0 |

The proofs, with their engine, depth and wall-clock time as last run on the
final RTL (`make formal-ci` runs the first five, `order_cpl`, `order_ring`
and `key_out` in `make ci`):

| Proof | Property | Engine | Depth | Time | Result |
|---|---|---|---|---|---|
| `ring_step` | start state and the 44 update rules keep both Bezout identities, exact division of m and n | z3, integers | unbounded, every W | 63 s | PASS |
| `shift` | carry-save shift by 1 to 3 equals the arithmetic shift, W = 8, 12, 16 | smtbmc yices | 2, complete | 24 s | PASS |
| `zero` | carry-free zero flag equals value = 0, W = 8, 12, 16 | smtbmc yices | 2, complete | 20 s | PASS |
| `algebra` | exact division of a and u + k*b0 gives exact division of m - k*a0 | smtbmc yices | 1, complete | 2 s | PASS |
| `ctl_upset` | the upset flag of `slx_ctl` stays clear for any input, W = 8 | smtbmc yices, 2-induction | unbounded | 1 s | PASS |
| `bezout` load to diff | INIT gives the start state, each exact rule gives its values, W = 8 | abc bmc3 | 2, complete | under 2 min | PASS |
| `bezout` run8 | every select is an exact update rule and the state takes it, W = 8 | smtbmc bitwuzla, 1-induction | unbounded | 28 s | PASS |
| `bezout` hold8 | after the zero only holds follow, W = 8 | smtbmc yices, 2-induction | unbounded | under 1 min | PASS |
| `bezout_w12` | the `bezout` tasks at W = 12 (run by bitwuzla) | abc bmc3, smtbmc | 2, complete, and unbounded | 465 s (run 64 s) | PASS |
| `bezout_w16` | the `bezout` tasks at W = 16 (run by bitwuzla) | abc bmc3, smtbmc | 2, complete, and unbounded | 753 s (run 101 s) | PASS |
| `termination` | a or b is zero within N_ct(8) = 14 updates, W = 8 | abc bmc3 | 20 | 1,682 s | PASS |
| `ct` | two cores in constant-time mode on different operands take, finish and release in the same cycles, W = 8 | abc bmc3 | 104 | 2,991 s (valid), 2,691 s (errors), side by side beside other runs | PASS |
| `order_cpl` | exactly-once, in-order records of `slx_cpl_reorder`, two contexts | abc bmc3 | 13 | 37 s | PASS |
| `order_ring` | exactly-once, in-order dispatch and records of `slx_ring`, two contexts, small rings | smtbmc yices | 16 | 7 s | PASS |
| `key_out` | a kept result packet of `slx_key` is cut only at its deadline, later words are discarded and counted once, and it ends within KEY_TIMEOUT + words + gaps | smtbmc yices, k-induction | unbounded | 23 s | PASS |
| `order_abort` | AbortEnds on the `order_ring` harness, 27 cycles (one-cycle read DMA) and 43 cycles | smtbmc yices, k-induction | 29, 45 | 2,585 s and 1,753 s | PASS |
| `order_pdr` | `order_cpl` and `order_ring` properties unbounded | abc pdr | none | 1,033 s (cpl), 30 min limit (ring) | PASS (cpl), undecided (ring) |

The constant-time bound study (`make nct`) runs every pair exhaustively up to
w = 8 in its quick form and to w = 12 in full, and an annealing search at 16
to 1,024 bits. The exhaustive worst case meets floor(1.75*w) exactly at
w = 3 to 7, 9 and 10, so the bound has no margin at small widths.
The search rows at 16 bits and above are lower bounds of the worst case, not
proofs, and the margins they show there (for example 610 iterations at
w = 1,024) are not evidence that the bound holds.
