# Riffle-RDC

Riffle-RDC is the detector datapath of a hard-disk read channel, written in
SystemVerilog. It takes P six-bit ADC samples per clock (P = 8 by default,
3.2 GS/s at 400 MHz), recovers bit timing by interpolation, equalizes to a
programmable three-tap partial-response target, detects the bits with a
16-state pattern-dependent noise-predictive SOVA and delivers P six-bit LLRs
per clock on AXI4-Stream to an LDPC decoder, with sector start and end
sideband. Firmware configures it over APB4 and pushes one descriptor per
fragment.

```
              clk domain                                                        
 adc_i ──► frontend ──► timing ──► equalizer ──► SOVA ──► framer ──► outbuf ──► AXI4-Stream
 rd_gate_i   DC, AGC,     Farrow,     12-tap FIR,   12 engines,  sync search,  2 sectors,
   │         TA           NCO, MM     slicer, LMS   overlapped   sectors       fakeram7
   │           ▲            ▲  loop      │          windows         ▲            │
   │           └────────────┴────────────┘ y, ŷ, e                  │            │ read end
   └──► sequencer: descriptors, acquisition schedule ── in-flight ──┘            │
              ▲ ▲                                                                │
 ─────────────┼─┼──────────────────── clock crossing ────────────────────────────┼────
              │ │  descriptor FIFO, command toggles, status snapshot             │
 APB4 ──► registers (pclk) ──► irq                                               │
```

## Features

- Baseline-wander and DC correction, digital AGC with a phase-independent
  preamble power estimate, thermal-asperity detection that freezes the loops.
- Interpolated timing recovery: NCO over P + 1 candidate positions, cubic
  Lagrange Farrow interpolator, Mueller-Muller phase detector, second-order
  loop with acquisition and tracking gains, zero-phase start with a frequency
  preset.
- Adaptive FIR of 8 to 16 taps (12 by default), P-parallel, LMS toward a
  programmable three-tap target with the cursor pair held.
- 16-state PDNP SOVA: eight pattern classes with two-tap predictors, 12-bit
  modulo path metrics, register-exchange survivors, Hagenauer reliability
  update, overlapped sliding-window blocks on N_E engines.
- Sync-mark search with up to 2 bit errors, sector framing across fragments
  (split sectors), optional LLR erasure under a thermal asperity.
- Elastic output buffer of two 40,960-bit sectors in single-port macros, an
  overflow flag per sector, every sector leaving at its full length.
- APB4 register file, descriptor FIFO across the clock domains, configuration
  lock, counters, sticky events and interrupt. C register header in
  `sw/rfl_regs.h`.

The interface, registers, read format and error handling are specified in
`doc/interface.rst`. The design review log is `doc/design_review.rst`.

## Build and test

The project needs Verilator 5, slang, Yosys with `read_slang`, Python 3 with
NumPy and SciPy, and GNU make. The test command is

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on every parameter build.
`make test` runs the Python model self-check, the unit testbenches and the
top-level tests. `make elab` reads the whole design into Yosys and fails on
an unintended latch, a combinational loop or an undriven or multiply driven
net. `.ci/run` installs the Python packages and runs the same command.

## Parameter builds

The build is set by the `rfl_cfg_t` parameter of `rfl_rdc`. Lint runs on
the following builds.

| Lanes P | FIR taps | SOVA depth D |
|---------|----------|--------------|
| 8       | 12       | 32 (default) |
| 4       | 12       | 32           |
| 8       | 8        | 32           |
| 8       | 16       | 32           |
| 8       | 12       | 16           |
| 8       | 12       | 64           |

## Measured results

Only figures that were measured are listed, each with the make target that
measured it.

| Figure | Result | Target | Make target |
|--------|--------|--------|-------------|

## Known issues

