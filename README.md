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
  preamble power estimate that leaves out the residual DC, a decision-directed
  gain loop through the data field, and thermal-asperity detection that
  freezes the loops.
- Interpolated timing recovery: NCO over P + 1 candidate positions, cubic
  Lagrange Farrow interpolator, Mueller-Muller phase detector, second-order
  loop whose gains step down every 256 bits, and a zero-phase start that fits
  a least-squares line to the preamble phase and applies phase and frequency
  in one clock.
- Adaptive FIR of 8 to 16 taps (12 by default), P-parallel, LMS toward a
  programmable three-tap target with the cursor and its two neighbours held.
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
`doc/interface.rst`. Synthesis and layout are described in
`doc/implementation.rst`, the tests in `doc/testplan.rst`, and the design
review log is `doc/design_review.rst`.

## Build and test

The project needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys,
Python 3 with NumPy and SciPy, and GNU make. The test command is

```
make ci
```

which runs the following targets.

| Target | What it runs |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on the default top and on every parameter build |
| `make test` | the Python model self-check, the acquisition lock check, the timing, SOVA and output-buffer unit testbenches, the top-level cases of `dv/tests/cases/top.cases`, the target cases of `dv/tests/cases/targets.cases`, the C header check, and the main-path cases on every parameter build |
| `make elab` | Yosys reads the whole design and fails on an unintended latch, a combinational loop or an undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the output buffer, and the same properties as SVA in Verilator |

`make test` prints one line per target and per case. A case marked xfail in
its cases file fails as expected and is counted apart, and its reason is
listed at the end. A case marked xfail that passes fails its target, so that
its mark is removed. `.ci/run` installs the Python packages and runs
`make ci`. The following targets run outside `make ci`.

| Target | What it runs | Why outside `make ci` |
|--------|--------------|-----------------------|
| `make coverage` | the top-level cases with line coverage, against 90 % of the RTL's lines and branches and the test plan's cover points | about 6 minutes, past the half hour that CI aims at together with the mutants |
| `make mutants` | the mutant table of `dv/mutants/mutants.tsv` (deliberate test bugs), each row on its own copy of the tree | about 30 minutes |
| `make test-targets-long` | the lock cases on the 4-lane build | about 4 minutes of simulation on two cores |
| `make synth` | the OpenROAD flow's synthesis on ASAP7 (`syn/config.mk`, `syn/constraints.sdc`), cells per unit, slow- and fast-corner timing, clock-gate and clock-crossing checks | about 40 minutes |
| `make pnr UNIT=<unit>` | the stock OpenROAD flow from the same configuration and constraints on one unit, with the routing, DRC and two-corner slack checks | the block is past 40,000 cells, so it is laid out unit by unit |

## Parameter builds

The build is set by the `rfl_cfg_t` parameter of `rfl_rdc`. Lint runs on
the following builds, and the top-level testbench can be built for any of
them (`make test-top LANES=4 TAPS=8 DEPTH=16`). `make test-builds` runs the
main-path cases on each of them, and also the gate-rise, reset and offset
cases on the 4-lane build.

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
measured it. Top-level figures are at the default build, ω = 1, 30 dB and
PW50/T = 2 unless the row says otherwise. The offsets are ±1,000 ppm around
ω_nom 1.0012, and 23.6 dB is the SNR at which the floating-point detector
reaches BER 1e-3.

| Figure | Result | Target | Make target |
|--------|--------|--------|-------------|
@@RESULTS@@

## Known issues

Each line is an open problem, a missed target or a part not built yet, with
its reason. Expected failures are marked xfail in the cases files with the
same reasons.

@@ISSUES@@
