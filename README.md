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
| `make coverage` | the top-level cases with line coverage, against 90 % of the RTL's lines and branches and the test plan's cover points |
| `make mutants` | the mutant table of `dv/mutants/mutants.tsv` (deliberate test bugs), each row on its own copy of the tree against its test |

`make test` prints one line per target and per case. A case marked xfail in
its cases file fails as expected and is counted apart, and its reason is
listed at the end. A case marked xfail that passes fails its target, so that
its mark is removed. `.ci/run` installs the Python packages and runs
`make ci`. The following targets run outside `make ci`.

| Target | What it runs | Why outside `make ci` |
|--------|--------------|-----------------------|
| `make test-targets-long` | the lock cases on the 4-lane build | about 4 minutes of simulation on two cores |
| `make ber-detector` | the BER of the fixed-point detector against the floating-point detector on the same FIR outputs, quantization step by step | about 25 minutes, a measurement that fails only when a curve misses BER 1e-3 |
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
| Main path, 6 sectors of 4,096 bits and 2 of 32,768 bits, random backpressure | 0 bit errors, every sector full length, SOS and TLAST right | 0 | `make test-top` (main_4k, main_32k) |
| Sustained throughput, 64 sectors of 32,768 bits in one fragment, LDPC always ready | no idle clock inside a sector, at most 1 between sectors, 0 bit errors | at most 1 idle clock between sectors | `make test-top` (throughput_4kib) |
| The same at P = 4 | no idle clock inside a sector, at most 1 between sectors, 0 bit errors | at most 1 idle clock between sectors | `make test-targets` (throughput_p4) |
| ADC word to last beat of a sector, LDPC ready | 258 clocks at most | 320 | `make test-top` (throughput_4kib) |
| Frequency offset ±1,000 ppm, 512-bit preamble | 0 bit errors | 0 | `make test-top` (offset_plus, offset_minus) |
| Bit slips at ±1,000 ppm, 30 dB, 40 reads each with 18-bit runs mixed in, and two 40,960-bit reads of maximum runs | no slip, 0 bit errors | no slip | `make test-targets` (slip_plus, slip_minus, maxrun_plus, maxrun_minus) |
| Timing lock from preamble bit 256 within ±0.10 T, 100 reads at each offset, 23.6 dB | 70 and 67 of 100 reads locked, one read slips at each offset | 99 of 100 | `make test-targets` (lock_plus, lock_minus) |
| RMS timing jitter over the data field, 23.6 dB, 30 reads at 0, +1,000 and -1,000 ppm | 0.0303 T at 0 ppm and 0.0275 T at +1,000 ppm; at -1,000 ppm one read slips and the other 29 give 0.033 T | below 3 % of T | `make test-targets` (jitter_zero, jitter_plus, jitter_minus) |
| Hard-decision BER 1e-3, RTL against the floating-point model on the same channel | 1e-3 at 23.99 dB in the RTL and 23.60 dB in the model, 0.38 dB apart, and the read at 23.0 dB slips | 0.25 dB | `make test-targets` (ber) |
| Amplitude ramp of ±1 dB over a 40,960-bit sector, and a 0.5 dB step | 0 bit errors, tap drift at most 6 LSB, phase drift at most 0.009 T | 12 LSB, 0.04 T | `make test-targets` (agc_ramp_up, agc_ramp_down, agc_step) |
| Main path on the builds P 4, taps 8 and 16, D 16 and 64 | 0 bit errors | 0 | `make test-builds` |
| Farrow interpolator against an independent Lagrange model | bit-exact at ω 1, 1.0012, 1.37 | bit-exact | `make unit-timing` |
| Timing loop latency, NCO decision to correction | 16 clocks | 18 | `make unit-timing` |
| Zero-phase start frequency preset, noiseless preamble | within 20 ppm | none stated | `make unit-timing` |
| SOVA against an independent fixed-point model, P 8 with D 16, 32, 64 and P 4 | bit-exact, 180 checks | bit-exact | `make unit-sova-ref` |
| SOVA latency at the default build | 217 clocks | 224 (W + B/P + 16) | `make unit-sova-ref` |
| SOVA block-edge LLRs against a continuous SOVA at BER 1e-3 | no LLR differs | at most 0.1 % in the edge bits | `make unit-sova-ref` |
| Output buffer: beat order and uniqueness in the beat FIFO, AXI4-Stream rules | proved unbounded | proved | `make formal-outbuf` |
| Output buffer: every beat, sector and read end leaves once and in order | bounded proof, depth 15 | proved | `make formal-outbuf` |
| Acquisition lock in the floating-point model, 256-bit preamble, 23.6 dB | 50 and 48 of 100 reads | 99 of 100 | `make test-acq` |
| Residual jitter in the floating-point model, 23.6 dB | 2.76 % and 2.62 % of T RMS | below 3 % | `make test-acq` |
| RTL line and branch coverage over the top-level cases | 97.7 % and 95.9 %, every test-plan cover point hit, measured before the last AGC, timing and SOVA address changes | 90 % | `make coverage` |
| ASAP7 cells after synthesis, default build, macros not counted | 541,700 (SOVA 345,530, equalizer 74,940, timing 72,889, frontend 17,471) | the first complete synthesis plus 10 %: 583,711 (SOVA 378,318, equalizer 82,816, timing 70,847, frontend 17,802) | `make synth` |
| Memories | 9 fakeram7_2048x39, 38 fakeregfile_32x46, 3 fakeregfile_128x64 | in macros | `make synth` |
| Worst setup slack before placement, slow corner, 2,500 ps | +868.4 ps (SOVA branch metrics), every unit positive | 0 or more | `make synth` |
| Recursions: NCO, loop filter, ACS, LMS, buffer pointers | +1,394.4, +1,269.5, +1,294.2, +1,219.9 and +1,851.7 ps of slack | 0 or more | `make synth` |
| Clock-gate enables (37 ICGx1 cells) | setup +1,668.5 ps (WC), +2,182.3 ps (BC), hold +114.3 ps (WC), +52.4 ps (BC) | 0 or more | `make synth` |
| Worst clock-domain crossing against its 2,500 ps bound | +1,596.7 ps (pclk to clk), +2,333.0 ps (clk to pclk) | 0 or more | `make synth` |
| Layout of the frontend alone, 42 % utilization | every net routed, 0 DRC violations, setup +675.7 ps (WC), +1,279.9 ps (BC), hold +39.0 ps (WC), +29.4 ps (BC) | routed, clean, 0 or more | `make pnr UNIT=rfl_frontend` |
| Mutants drawn across the units (deliberate test bugs) | 30 rows: 25 killed, 3 proved equivalent, 2 waived (m32, m33) | every row killed, equivalent or waived | `make mutants` |

## Known issues

Each line is an open problem, a missed target or a part not built yet, with
its reason. Expected failures are marked xfail in the cases files with the
same reasons.

- Bit slips at the BER operating point, an open data-corruption defect. At
  23.6 dB and ±1,000 ppm one read in 100 slips in the RTL at each offset
  (lock_plus, lock_minus) and one in 30 at -1,000 ppm (jitter_minus), and the
  read at 23.0 dB of the BER curve slips. The floating-point model slips 6 of
  400 reads with maximum-run data (`acquisition.py --data maxrun`). A preset
  error of 900 ppm, four times the frequency estimator's RMS error at that
  SNR, is not pulled in: 15 of 40 model reads slip. The loop delay (16
  clocks in the RTL, 18 words in the model) limits both. With the delay cut
  to 2 words the model shows no slip, so a shorter loop path is the fix, and
  it is not built. At 30 dB no read slips in any case.
- Timing lock within 256 preamble bits is missed at 23.6 dB: 70 and 67 of 100
  RTL reads at +1,000 and -1,000 ppm against 99 (`make test-targets`), and
  50 and 48 in the floating-point model (`make test-acq`). The acquisition
  gains were raised to cut slips, which cost lock. In the model the same gains
  lock about 60 of 100 reads at 30 dB, because the detector slope doubles
  between 23.6 and 30 dB and the loop rings. At P = 4, 81 of 100 reads lock
  at each offset and none slips (`make test-targets-long`). In lock_minus_p4
  the scoreboard counts 4,169 wrong bits in the 8,192 it checked, which is
  not explained yet.
- RMS timing jitter at 23.6 dB is 0.0303 T at 0 ppm, just above the 3 %
  target, and at -1,000 ppm one of 30 reads slips and the rest give 0.033 T.
  At +1,000 ppm it is 0.0275 T (`make test-targets`).
- The BER target is missed: the RTL reaches BER 1e-3 at 23.99 dB and the
  floating-point model at 23.60 dB, 0.38 dB apart against 0.25 dB
  (`make test-targets`, ber). The model is run on the same channel model and
  SNR with its own records and its own training, not on the RTL's waveforms.
- A baseline drift of 3 LSB over 4,096 T with 3 LSB of DC gives 158 bit
  errors in a 32,768-bit sector at 30 dB (`make test-top`, wander_fast). The
  data DC loop's round trip is about 33 words, 16 of them the zero-phase
  start delay line, and a faster loop is worse. The same drift over 8,192 T
  passes.
- At P = 4 the reset TA_ASSERT of 4 words spans 16 bits, so runs in random
  data can raise `ta` on plain data. Firmware must program TA_ASSERT to 8 or
  more, or raise TA_THRESH, at P = 4. The 64-sector case at P = 4 runs with
  TA_THRESH 24.
- No register reads the AGC gain back, so the gain bounds of the interface
  datasheet (section 10.1) are checked only through the bit errors, the taps
  and the timing phase, and DR-3 only through the bits at eight sampling
  phases.
- LMS_MU must be 10 or more in closed loop. At 9 the main_32k scenario shows
  2 bit errors.
- The frontend-to-timing latency is 26 clocks against a budget of 8, because
  of the zero-phase start's 16-word delay line. The end-to-end latency stays
  within its budget.
- The zero-phase start's solve splits one product into two 13 x 6 products
  and uses 32-bit adds, past the plan's one-stage rule of a 10 x 10 multiply
  or two 16-bit adds.
- The timing unit synthesizes to 72,889 cells, 13 % over its budget of
  64,406, because of the zero-phase start's least-squares solve and its
  longer delay line (reason in the timing note, section 7).
- Layout: only the frontend has been laid out (`make pnr UNIT=rfl_frontend`).
  The equalizer (76k cells) and the timing unit (65k) need more memory than
  the build machine has, and the SOVA engine, framer, output buffer, register
  file and sequencer were not run. The whole block, the netlist test and the
  reset from X in Icarus were not run.
- The macro libraries are read once, so the fast corner times the macros
  with their one NLDM view.
- The output buffer takes 9 fakeram7_2048x39 macros at P = 8, not the 6 of
  the original plan, because the sector maximum is 40,960 bits.
- The formal proof of the whole output buffer is bounded at depth 15. A
  one-beat sector can take the flags of a later sector, which is outside the
  specified sector range (at least 512 beats) and is not reachable in use.
- `make mutants` takes about 23 minutes and `make coverage` about 6, so both
  stay outside `make ci`, which therefore does not check the mutant table or
  the coverage. Rows m32 and m33 survive and are waived with their reasons in
  the table.
- The coverage figures were measured before the last AGC, timing and SOVA
  address changes and were not rerun.
- Not built yet: a directed single-correction trace of the zero-phase start
  (DR-2).
