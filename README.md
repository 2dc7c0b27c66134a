# Salamanca-XGCD

Salamanca-XGCD is a large-integer extended-GCD and modular-inversion engine
written in SystemVerilog. It takes jobs from per-context descriptor rings in
host memory over an AXI4 master, reduces each operand pair on a carry-save,
subtraction-based core, and writes the gcd with signed Bezout coefficients, or
the canonical inverse, followed by an in-order completion record.

```
        AXI4-Lite 32b            AXI4 128b master              key manager
             |                          |                           |
        +----------+  cfg/status  +----------+   desc reads   +-----------+
        | slx_regs |<------------>| slx_ring |--------------->|  slx_dma  |
        +----------+              +----------+                +-----------+
             ^ irq                   | jobs    | invalid         ^     ^
             |                       v         v                 |     |
        +----------+  results  +-----------+  +-----------+      |     |
        | slx_cpl  |<----------| slx_core  |<-| slx_stage |------+     |
        +----------+           | seq  red  |  +-----------+ operand    |
             |                 | ctl  cpa  |     per core   reads      |
             +-- result and    | chk       |                           |
                 record writes +-----------+ x NUM_CORES               |
                 ----------------------------------------------------->+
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

The key unit, the debug window and the upset and performance campaigns are
not built yet. `doc/known_issues.rst` lists everything that is missing or
failing.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL and file lists (`common.f`, `core.f`, `top.f`) |
| dv/ | Reference model, testbenches, test cases |
| doc/ | Interface specification, algorithm, microarchitecture, test plan, review, known issues |
| syn/ | OpenROAD flow configuration and constraints (ASAP7) |
| sw/include/ | C register header |

## Running

The test command is `make ci`, which runs `lint`, `test` and `elab` and ends
with a line of passed and failed checks. It needs Verilator 5, slang, Yosys
with read_slang, Python 3.11 and GNU make.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on each shipped configuration |
| `make test` | Model tests, unit testbenches, core vectors, top-level tests |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make nct` | Constant-time bound study (exhaustive and adversarial) |

## Measured results

Figures are filled in from the make target named beside each one.
