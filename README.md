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

The project needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys,
Python 3 with NumPy and SciPy, and GNU make. The test command is

```
make ci
```

which runs the following targets.

| Target | What it runs |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on the default top and on every parameter build |
| `make test` | the Python model self-check, the acquisition lock check, the timing, SOVA and output-buffer unit testbenches, and the top-level cases of `dv/tests/cases/top.cases` |
| `make elab` | Yosys reads the whole design and fails on an unintended latch, a combinational loop or an undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the output buffer, and the same properties as SVA in Verilator |

`.ci/run` installs the Python packages and runs `make ci`. Three more
targets run outside `make ci`, for the reasons given under known issues.

| Target | What it runs |
|--------|--------------|
| `make coverage` | the top-level cases with line coverage, against 90 % of the RTL's lines and branches and the test plan's cover points |
| `make mutants` | the mutant table of `dv/mutants/mutants.tsv`, each row on its own copy of the tree |
| `make synth` | the OpenROAD flow's synthesis on ASAP7 (`syn/config.mk`, `syn/constraints.sdc`), cells per unit and slow-corner timing |

## Parameter builds

The build is set by the `rfl_cfg_t` parameter of `rfl_rdc`. Lint runs on
the following builds, and the top-level testbench can be built for any of
them (`make test-top LANES=4 TAPS=8 DEPTH=16`).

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
measured it. All top-level figures are at the default build, ω = 1, 30 dB and
PW50/T = 2 unless the row says otherwise.

| Figure | Result | Target | Make target |
|--------|--------|--------|-------------|
| Main path, 6 sectors of 4,096 bits and 2 of 32,768 bits, random backpressure | 0 bit errors, every sector full length, SOS and TLAST right | 0 | `make test-top` (main_4k, main_32k) |
| Sustained throughput, 64 sectors of 32,768 bits in one fragment, LDPC always ready | no idle clock inside a sector, at most 1 between sectors, 0 bit errors | at most 1 idle clock between sectors | `make test-top` (throughput_4kib) |
| ADC word to last beat of a sector, LDPC ready | 253 clocks at most | 320 | `make test-top` (throughput_4kib) |
| Frequency offset ±1,000 ppm around ω_nom 1.0012, 512-bit preamble | 0 bit errors | 0 | `make test-top` (offset_plus, offset_minus) |
| Main path on the builds P 4, taps 8 and 16, D 16 and 64 | 0 bit errors | 0 | `make test-builds` |
| Farrow interpolator against an independent Lagrange model | bit-exact at ω 1, 1.0012, 1.37 | bit-exact | `make unit-timing` |
| Timing loop latency, NCO decision to correction | 16 clocks | 18 | `make unit-timing` |
| SOVA against an independent fixed-point model, P 8 with D 16, 32, 64 and P 4 | bit-exact, 180 checks | bit-exact | `make unit-sova-ref` |
| SOVA latency at the default build | 217 clocks | 224 (W + B/P + 16) | `make unit-sova-ref` |
| SOVA block-edge LLRs against a continuous SOVA at BER 1e-3 | no LLR differs | at most 0.1 % in the edge bits | `make unit-sova-ref` |
| Output buffer: beat order and uniqueness in the beat FIFO, AXI4-Stream rules | proved unbounded | proved | `make formal-outbuf` |
| Output buffer: every beat, sector and read end leaves once and in order | bounded proof, depth 15 | proved | `make formal-outbuf` |
| Acquisition lock in the floating-point model, 256-bit preamble, 23.6 dB | 93 and 91 of 100 reads at +1,000 and -1,000 ppm | 99 of 100 | `make test-acq` |
| Residual jitter in the floating-point model, 23.6 dB | 1.83 % and 1.85 % of T RMS | below 3 % | `make test-acq` |
| RTL line and branch coverage over the top-level cases | 97.7 % and 95.8 % | 90 % | `make coverage` |
| ASAP7 cells after synthesis, default build, macros not counted | 530,646 (SOVA 343,925) | 240,000 (SOVA 140,000) | `make synth` |
| Memories | 9 fakeram7_2048x39, 38 fakeregfile_32x46, 3 fakeregfile_128x64 | in macros | `make synth` |
| Worst setup slack before placement, slow corner, 2,500 ps | -1,181 ps on the SOVA sample ring's read address, +947 ps or more on every other path | 0 or more | `make synth` |
| Recursions: NCO, loop filter, ACS, LMS, buffer pointers | +1,394, +1,236, +1,295, +1,221 and +1,969 ps of slack | 0 or more | `make synth` |
| Mutants drawn across the units (deliberate test bugs) | 30 rows: 23 killed, 3 proved equivalent, 1 waived, 3 survive | every row killed, equivalent or waived | `make mutants` |

## Known issues

Each line is an open problem, a missed target or a part not built yet, with
its reason.

- Timing lock within 256 preamble bits at ±1,000 ppm is not met in the
  floating-point acquisition model at the BER 1e-3 operating point (23.6 dB):
  93 and 91 of 100 reads lock against 99 (`make test-acq`, expected to fail).
  The frequency estimate from about 240 preamble samples has about 200 ppm RMS
  error. The RTL lock and jitter tests through a bound probe are not written.
- The zero-phase start's frequency preset error (about 350 ppm RMS at 30 dB
  with the reset DFT window of 128 bits) can exceed the loop's pull-in range of
  about 900 ppm. About one read in 40 at ±1,000 ppm then slips a bit and is
  corrupted. Case `rst_chan` of `make test-top` fails this way and is marked
  as an expected failure. Case `no_desc` also fails this way in a full run of
  the 4-lane build (`make test-top LANES=4`), which is not part of `make ci`.
- The detector slope assumed in the acquisition note (1,700 per T per word) is
  half the one measured in the RTL and in the model itself (about 3,450), so
  the note's gain column is off by a factor of two.
- Area is far over budget: 530,646 cells against 240,000 (`make synth`). The
  SOVA takes 343,925 against 140,000 after one round of reduction, because
  every one of the 12 engines holds the full branch-metric arithmetic
  (16.6k cells each). The equalizer (75k against 35k), the timing unit (64k
  against 20k) and the frontend (16k against 5k) are over too. Reductions that
  change the detector's arithmetic are proposed in the SOVA note and not made.
- One path misses the clock before placement (`make synth`): the SOVA
  dispatcher's tick drives the sample ring's read address of every engine
  through one unbuffered net (2,460 ps), which leaves -1,181 ps. The fix in
  the RTL (a registered, duplicated read address) is not made yet. Every
  other path and every recursion meets 2,500 ps with 947 ps or more.
- Past 40,000 cells, the layout (`make pnr`, not built) is planned unit by
  unit from one config and SDC. No layout has been run.
- The output buffer takes 9 fakeram7_2048x39 macros at P = 8, not the 6 of the
  original plan, because the sector maximum is 40,960 bits.
- The data-mode AGC holds once the LMS runs, so the gain does not follow
  amplitude changes during a long read. With the gain free, the gain, the free
  taps and the timing phase drift together. LMS_MU must be 12 or more for
  stability.
- The frontend-to-timing latency is 21 clocks against a budget of 8, because
  of the zero-phase start's 11-word delay line. The end-to-end latency stays
  within its budget.
- Coverage (`make coverage`) reaches 97.7 % of lines and 95.8 % of branches,
  but the target fails: six test-plan cover bins are never hit (SYNC_TOL 0,
  a mark with one error, the 4-lane build, OVERFLOW with TRUNCATED on one
  sector, and the reset ending, which only the failing `rst_chan` case
  reaches). It is not part of `make ci`.
- Mutant rows m02 (FIR rounding), m11 (AGC step) and m22 (finished-read count
  after a flush) survive `make test-top`: nothing checks the FIR output bit by
  bit, the AGC step size or the configuration lock after a flush. Row m30 (the
  ZPS phase unwrap) survives and is waived, because the fault only shows when
  a noisy preamble turns a CORDIC angle by a whole turn and the timing unit
  testbench has no noisy-preamble ZPS reference yet. Rows m03, m04 and m08 are
  proved equivalent with Yosys's equivalence passes (eqy's partitioned run did
  not finish on the equalizer in ten minutes). `make mutants` therefore fails
  and is not part of `make ci`.
- The formal proof of the whole output buffer is bounded at depth 15. A
  one-beat sector can take the flags of a later sector, which is outside the
  specified sector range (at least 512 beats) and is not reachable in use.
- Not built yet: the BER test of the RTL against the floating-point model, the
  lock and jitter tests, the AGC sweep over the sampling phase, a directed
  single-correction trace of the zero-phase start, the configuration lock
  across `presetn_ni` alone while a read drains, a reset of one domain at the
  edge of a pop, and `make pnr`.
