# Riffle-RDC

Riffle-RDC is the detector datapath of a hard-disk read channel, written in
SystemVerilog. It takes P six-bit ADC samples per clock (P = 8 by default,
3.2 GS/s at 400 MHz), recovers bit timing by interpolation, equalizes to a
programmable three-tap partial-response target, detects the bits with a
16-state pattern-dependent noise-predictive SOVA and delivers P six-bit LLRs
per clock on AXI4-Stream to an LDPC decoder, with sector start and end
sideband. Firmware configures it over APB4 and pushes one descriptor per
fragment.

The block is not yet released as 1.0, and its ID register reads version 01.
A release needs no known data corruption. No read slips in the maximum-run,
random-data and preamble-asperity cases at the BER operating point any more,
but at 30 dB a read can still swap two adjacent bits with LLRs of ±1, and a
random soak on the other parameter builds found further bit errors (see the
known issues).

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
  preamble power estimate that leaves out the residual DC, a zero-forcing
  gain loop on the decisions through the data field, a fast DC trim of the
  equalizer output beside the data DC loop, and thermal-asperity detection
  from 16 bits after the gate rise that freezes the loops and takes back
  what they learned from the asperity before it was flagged.
- Interpolated timing recovery: NCO over P + 1 candidate positions, cubic
  Lagrange Farrow interpolator, Mueller-Muller phase detector that takes the
  midpoint at a slicer tie, second-order loop whose gains step down every
  256 bits counted at the phase detector, and a zero-phase start that fits a
  least-squares line to the preamble phase through every sub-window that an
  asperity left clean, and applies phase and frequency in one clock.
- Loop normalization: an SNR code measured on each fragment's preamble
  lowers the loop gain above the operating point, and a pattern code from
  the slope that the decided levels predict raises it on low-density data,
  both in quarter octaves through small register tables. Lanes whose level
  pair carries no slope are left out of the detector's word sum.
- Adaptive FIR of 8 to 16 taps (12 by default), P-parallel, LMS toward a
  programmable three-tap target with the cursor and its two neighbours held
  and the other taps leaking slowly toward their loaded values.
- 16-state PDNP SOVA: eight pattern classes with two-tap predictors, 12-bit
  modulo path metrics, register-exchange survivors, Hagenauer reliability
  update on a 7-bit reliability scaled by REL_SHIFT, overlapped
  sliding-window blocks on N_E engines. The PDNP metric is 20 units per
  nat, and an LLR LSB is 1.28 nats at the reset scale.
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
| `make lint` | Verilator `-Wall` and slang on the default top and on every parameter build, and Verible's format of every SystemVerilog file |
| `make test` | the Python model self-check, the acquisition lock check, the timing, SOVA and output-buffer unit testbenches, the SOVA model's LLR calibration, the top-level cases of `dv/tests/cases/top.cases`, the target cases of `dv/tests/cases/targets.cases`, the C header check, and the main-path cases on every parameter build |
| `make elab` | Yosys reads the whole design and fails on an unintended latch, a combinational loop or an undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the output buffer, and the same properties as SVA in Verilator |
| `make coverage` | the line, branch and cover points of the top-level case runs of `make test`, against 90 % of the RTL's lines and branches and the test plan's cover points |
| `make mutants` | the mutant table of `dv/mutants/mutants.tsv` (deliberate test bugs), each row on its own copy of the tree against its test |

`make test` prints one line per target and per case. A case marked xfail in
its cases file fails as expected and is counted apart, and its reason is
listed at the end. A case marked xfail that passes fails its target, so that
its mark is removed. `.ci/run` installs the Python packages and runs
`make ci`.

The six targets of `make ci` run at once. Every testbench build, case,
proof and mutant row takes one of `JOBS` job slots, by default the number of
cores that `nproc` reports, and `make ci` goes on past a failing target so
that every target reports. Each target of `make test` writes its output to
`build/logs/<target>.log`, and `make test` prints the logs and its summary
in the order above when all have ended. The top-level testbench is built
with line and branch coverage, so `make coverage` reads the case runs of
`make test` and runs no case of its own.

`.ci/run` on a clean clone with an empty HOME, pinned to two cores
(`taskset -c 0,1`), took 46.5 minutes of wall-clock time on an intermediate
state of this tree, while layout, synthesis and simulation jobs ran on the
other cores. The final tree took 30.5 minutes pinned to six cores
(`taskset -c 0-5`, `make ci` passing with 12 expected failures) while a layout
and the BER loss run used the other two. It was not run alone on all eight
cores of the build machine.

The following targets run outside `make ci`.

| Target | What it runs | Why outside `make ci` |
|--------|--------------|-----------------------|
| `make test-targets-long` | the lock cases on the 4-lane build | about 4 minutes of simulation on two cores |
| `make test-maxrun`, `make test-maxrun-300` | 200 reads of alternating 16-bit runs at each of ±1,000 ppm, at 23.6 and at 30 dB, listing every slip with its read, bit and preset error | 400 reads each, a measurement |
| `make ber-detector` | the BER of the fixed-point detector against the floating-point detector on the same FIR outputs, quantization step by step | about 25 minutes, a measurement that fails only when a curve misses BER 1e-3 |
| `make test-lock-snr` | lock_plus and lock_minus at 24.5, 25 and 26 dB, failing if no SNR locks 99 of 100 reads at both offsets | 600 reads, a measurement |
| `make sync-mark` | the sync mark's least distance to the windows before it, and the reads lost or misframed at each SYNC_TOL | needs the BER case folders of `make test-targets` |
| `make ber-loss` | the BER gap over 36 reads with its 90 % interval, and the loss table stage by stage | about 9 minutes of simulation and 25 minutes of analysis on three slots, fails while the gap is over 0.25 dB |
| `make synth` | the OpenROAD flow's synthesis on ASAP7 (`syn/config.mk`, `syn/constraints.sdc`), cells per unit against the area budget, worst path per unit at the slow and fast corners, clock-gate and clock-crossing checks | about 40 minutes |
| `make pnr UNIT=<unit>` | the stock OpenROAD flow from the same configuration and constraints on one unit, with the routing, DRC and two-corner slack checks | the block is past 40,000 cells, so it is laid out unit by unit |
| `make gls-reset` | the synthesized netlist of the whole block in Icarus, started from X, with every control output known after reset | needs the netlist of `make synth` |
| `make gls-test` | the main_4k case with the netlists of eight units (frontend, equalizer, framer, output buffer, sequencer, register file, counters, snapshot) in place of their RTL, in Verilator | needs the netlist of `make synth`, and the build takes about 11 minutes |
| `make gls-top` | the main_4k case on the whole netlist, its cells expanded into their logic by Yosys, in Verilator | needs the netlist of `make synth`, 9 GB and about 20 minutes |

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
reaches BER 1e-3 with ideal timing.

| Figure | Result | Target | Make target |
|--------|--------|--------|-------------|
| Main path, 6 sectors of 4,096 bits and 2 of 32,768 bits, random backpressure | 0 bit errors, every sector full length, SOS and TLAST right | 0 | `make test-top` (main_4k, main_32k) |
| Sustained throughput, 64 sectors of 32,768 bits in one fragment, LDPC always ready | no idle clock inside a sector, at most 1 between sectors, 0 bit errors | at most 1 idle clock between sectors | `make test-top` (throughput_4kib) |
| The same at P = 4 | no idle clock inside a sector, at most 1 between sectors, 0 bit errors | at most 1 idle clock between sectors | `make test-targets` (throughput_p4) |
| ADC word to last beat of a sector, LDPC ready | 258 clocks at most | 320 | `make test-top` (throughput_4kib) |
| Frequency offset ±1,000 ppm, 512-bit preamble | 0 bit errors | 0 | `make test-top` (offset_plus, offset_minus) |
| Bit slips at ±1,000 ppm, 30 dB, 40 reads each with 18-bit runs mixed in, and two 40,960-bit reads of maximum runs | no slip, 0 bit errors | no slip | `make test-targets` (slip_plus, slip_minus, maxrun_plus, maxrun_minus) |
| Bit slips at ±1,000 ppm, 23.6 dB, 40 reads each with 18-bit runs mixed in | no slip | no slip | `make test-targets` (slip_plus_236, slip_minus_236) |
| Bit slips over maximum-run data (alternating 16-bit runs), 200 reads at each of ±1,000 ppm, 23.6 dB | 5 of 400 reads slip, all at -1,000 ppm (20 of 400 before the loop normalization) | no slip | `make test-maxrun` |
| The same at 30 dB | no slip in 400 reads, every mark found, 0 bit errors | no slip | `make test-maxrun-300` |
| Timing lock from preamble bit 256 within ±0.10 T, 100 reads at each offset, 23.6 dB | 63 and 59 of 100 reads locked, no read slips | 99 of 100 | `make test-targets` (lock_plus, lock_minus) |
| The same at P = 4, on a build with the four-lane LMS that was taken out again | 82 and 83 of 100 reads locked, no read slips | 99 of 100 | `make test-targets-long` (lock_plus_p4, lock_minus_p4) |
| RMS timing jitter over the data field, 23.6 dB, 30 reads at 0, +1,000 and -1,000 ppm | 0.0311 T, 0.0270 T and 0.0317 T, no read slips | below 3 % of T | `make test-targets` (jitter_zero, jitter_plus, jitter_minus) |
| Hard-decision BER 1e-3, RTL against the floating-point chain replayed on the RTL's own waveforms, 13 reads | BER 1e-3 at 24.231 dB in the RTL and 23.944 dB in the model, 0.286 dB apart, 90 % interval 0.233 to 0.332 dB over sectors | 0.25 dB | `make test-targets` (ber) |
| The same gap over 36 reads (18.0 Mbit) at 22.5 to 25.5 dB, with its 90 % bootstrap interval over sectors | 0.346 dB, 0.314 to 0.379 dB | 0.25 dB | `make ber-loss` |
| SOVA model against the RTL's LLRs on the recorded equalizer output of the same 36 reads | 0 of 18,022,400 LLRs differ | 0 | `make ber-loss` |
| LLR magnitudes against the written bits, 655,360 data bits at 23.6 dB, 1.28 nats per LSB | 12.9 % at 31, but \|LLR\| 3 and 4 carry 2.5 and 2.9 times the errors their magnitude implies | at most 20 % at 31, bins of 20 expected errors within a factor of 2 | `make test-targets` (llr) |
| The same on the SOVA model's own decisions, 1,999,360 bits at 23.6 dB | 11.0 % at 31, every checked bin within a factor of 1.55 | as above | `make unit-sova-llr` |
| Timing lock at 24.5, 25 and 26 dB, 100 reads at each offset | 64 and 59, 62 and 58, 63 and 80 of 100 reads locked | 99 of 100 at some SNR | `make test-lock-snr` |
| Data-mode level scale of y against the target levels, 40,960-bit sector, from data bit 8,192 | 0.9933 at 23.6 dB, 0.9985 at 30 dB | within ±2 % of 1.0 | `make test-targets` (agc_level_236, agc_level_300) |
| Reads that lose their sync mark at SYNC_TOL 2 (1 at the former reset) | 1.8e-4 (7.1e-3) in the floating-point chain at 23.6 dB, 1.0e-3 (1.0e-2) from the RTL's errors at 24.0 dB | none stated | `make sync-mark` |
| Amplitude ramp of ±1 dB over a 40,960-bit sector, and a 0.5 dB step | 0 bit errors, tap drift at most 7 LSB, phase drift at most 0.0111 T | 12 LSB, 0.04 T | `make test-targets` (agc_ramp_up, agc_ramp_down, agc_step) |
| Preamble gain over the initial sampling phase, 8 phases 1/8 T apart, read by the gain probe | within 1.02 % of the mean | ±2 % | `make test-targets` (agc_phase) |
| Gain after a 0.5 dB amplitude step | 0.63 of the step made up within 2,048 bits, then within 0.150 dB of the expected gain | at least half, 0.2 dB | `make test-targets` (agc_step) |
| Main path on the builds P 4, taps 8 and 16, D 16 and 64 | 0 bit errors | 0 | `make test-builds` |
| Farrow interpolator against an independent Lagrange model | bit-exact at ω 1, 1.0012, 1.37 | bit-exact | `make unit-timing` |
| Timing loop latency, NCO decision to correction | 16 clocks with the loop normalization off, 17 with a factor on | 18 | `make unit-timing` |
| Loop normalization (SNR code per fragment, pattern code per block, scaled word sum and shifts) against an independent reference | bit-exact, 8,341 words at P = 8 and 4,151 at P = 4 | bit-exact | `make unit-timing` |
| Zero-phase start frequency preset, noiseless preamble | within 20 ppm | none stated | `make unit-timing` |
| Phase jump with the loop closed at once, noiseless 2T preamble at ±1,000 ppm, P 8 and 4 | one correction: landing within 0.004 T, at most 0.049 T of movement over the next 32 words | a quarter of the jump | `make unit-timing` |
| Phase detector word sums against a reference with the slicer tie rule | bit-exact, 4,572 sums at P = 8 and 9,135 at P = 4 | bit-exact | `make unit-timing` |
| SOVA against an independent fixed-point model, P 8 with D 16, 32, 64 and P 4, with the small-reliability and piecewise streams | bit-exact, 240 checks | bit-exact | `make unit-sova-ref` |
| SOVA latency at the default build | 217 clocks | 224 (W + B/P + 16) | `make unit-sova-ref` |
| SOVA block-edge LLRs against a continuous SOVA at BER 1e-3 | no LLR differs | at most 0.1 % in the edge bits | `make unit-sova-ref` |
| Fixed-point detector against the floating-point PDNP Viterbi on the same FIR outputs, 22.5 to 25 dB, metric 20 units per nat | 0.068 dB mean loss | none stated | `make ber-detector` |
| Output buffer: beat order and uniqueness in the beat FIFO, AXI4-Stream rules | proved unbounded | proved | `make formal-outbuf` |
| Output buffer: every beat, sector and read end leaves once and in order | bounded proof, depth 15 | proved | `make formal-outbuf` |
| Acquisition lock in the floating-point model, 256-bit preamble, 23.6 dB | 71 and 62 of 100 reads | 99 of 100 | `make test-acq` |
| Residual jitter in the floating-point model, 23.6 dB | 2.42 % and 2.40 % of T RMS | below 3 % | `make test-acq` |
| RTL line and branch coverage over the top-level cases | 96.3 % (727 of 755) and 95.2 % (792 of 832), all 15 cover points of the test plan hit | 90 % | `make coverage` |
| ASAP7 cells after synthesis, default build, macros not counted, RTL before the loop normalization and the soft output | 541,798 (SOVA 340,689, equalizer 77,209, timing 75,887, frontend 17,361) | the first complete synthesis plus 10 %: 583,711 (SOVA 378,318, equalizer 82,816, timing 70,847, frontend 17,802) | `make synth` |
| Memories, RTL before the loop normalization and the soft output | 9 fakeram7_2048x39, 38 fakeregfile_32x46, 3 fakeregfile_128x64 | in macros | `make synth` |
| Worst setup slack before placement, 2,500 ps, RTL before the loop normalization and the soft output | +845.7 ps at the slow corner (SOVA branch metrics), +1,377.3 ps at the fast corner, every unit positive | 0 or more | `make synth` |
| Recursions: NCO, loop filter, ACS, LMS, buffer pointers, RTL before the loop normalization and the soft output | +1,394.4, +1,264.0, +1,293.7, +1,096.7 and +1,851.7 ps of slack | 0 or more | `make synth` |
| Clock-gate enables (37 ICGx1 cells), RTL before the loop normalization and the soft output | setup +1,660.1 ps (WC), +2,179.3 ps (BC), hold +114.3 ps (WC), +52.4 ps (BC) | 0 or more | `make synth` |
| Worst clock-domain crossing against its 2,500 ps bound, RTL before the loop normalization and the soft output | +1,626.2 ps (pclk to clk), +2,333.0 ps (clk to pclk) | 0 or more | `make synth` |
| Layout of the frontend alone, 42 % utilization, RTL before the zero-forcing gain and the DC trim | every net routed, 0 DRC violations, setup +675.7 ps (WC), +1,279.9 ps (BC), hold +39.0 ps (WC), +29.4 ps (BC) | routed, clean, 0 or more | `make pnr UNIT=rfl_frontend` |
| Layout of one SOVA engine (26,491 cells), 43 % utilization, RTL before the 7-bit reliability | every net routed, 0 DRC violations, setup +655.1 ps (WC), +844.8 ps (BC), hold +58.8 ps (WC), +2.4 ps (BC) | routed, clean, 0 or more | `make pnr UNIT=rfl_sova_engine` |
| Layout of the framer (4,390 cells), 43 % utilization, port clocks with its tree latency | every net routed, 0 DRC violations, setup +534.3 ps (WC), +855.6 ps (BC), hold +33.0 ps (WC), +26.6 ps (BC), no hold buffer | routed, clean, 0 or more | `make pnr UNIT=rfl_framer` |
| Layout of the sequencer (5,616 cells), 34 % utilization, RTL before the registered read end and pop | every net routed, 0 DRC violations, setup +450.7 ps (WC), +762.9 ps (BC), hold +17.1 ps (WC), +35.9 ps (BC) | routed, clean, 0 or more | `make pnr UNIT=rfl_sequencer` |
| Layout of the output buffer (8,113 cells and 9 macros), 51 % utilization, RTL before the registered read end and pop | every net routed, 0 DRC violations, setup +59.2 ps (WC), +562.0 ps (BC), hold +83.1 ps (WC), +8.4 ps (BC) | routed, clean, 0 or more | `make pnr UNIT=rfl_outbuf` |
| Layout of the register block on pclk (13,701 cells), 46 % utilization | every net routed, 0 DRC violations, setup +824.4 ps (WC), +1,343.0 ps (BC), hold +24.8 ps (WC), +23.7 ps (BC), 2 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_regs` |
| Layout of the SOVA sideband FIFO (352 cells), 43 % utilization | every net routed, 0 DRC violations, setup +1,185.3 ps (WC), +1,409.0 ps (BC), hold +10.9 ps (WC), +2.4 ps (BC) | routed, clean, 0 or more | `make pnr UNIT=rfl_sova_side_fifo` |
| Layout of the SOVA collector (510 cells), 24 % utilization | every net routed, 0 DRC violations, setup +1,366.4 ps (WC), +1,471.2 ps (BC), hold +29.7 ps (WC), +29.0 ps (BC) | routed, clean, 0 or more | `make pnr UNIT=rfl_sova_collect` |
| Layout of the SOVA dispatcher (746 cells), 45 % utilization | every net routed, 0 DRC violations, setup +1,113.9 ps (WC), +1,429.7 ps (BC), hold +20.4 ps (WC), +16.9 ps (BC) | routed, clean, 0 or more | `make pnr UNIT=rfl_sova_dispatch` |
| Layout of the timing loop filter (1,930 cells), 42 % utilization | every net routed, 0 DRC violations, setup +388.8 ps (WC), +1,151.6 ps (BC), hold +63.7 ps (WC), +59.3 ps (BC) | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_loop` |
| Layout of the timing sub-filters (8,817 cells), 43 % utilization | every net routed, 0 DRC violations, setup +1,195.7 ps (WC), +1,507.2 ps (BC), hold +25.4 ps (WC), +28.4 ps (BC), 196 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_subfilt` |
| Layout of the Horner stages (23,007 cells), 41 % utilization | every net routed, 0 DRC violations, setup +1,103.3 ps (WC), +1,516.4 ps (BC), hold +38.6 ps (WC), +23.3 ps (BC), 356 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_horner` |
| Layout of the NCO (5,332 cells), 42 % utilization | every net routed, 0 DRC violations, setup +671.7 ps (WC), +1,249.0 ps (BC), hold +28.1 ps (WC), +32.3 ps (BC), 2 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_nco` |
| Layout of the phase detector (12,141 cells), 41 % utilization | every net routed, 0 DRC violations, setup +201.6 ps (WC), +718.6 ps (BC), hold +45.0 ps (WC), +30.7 ps (BC), 4 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_pd` |
| Layout of the pattern code (5,399 cells), 41 % utilization | every net routed, 0 DRC violations, setup +463.4 ps (WC), +1,136.2 ps (BC), hold +11.8 ps (WC), +28.9 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_pattern` |
| Layout of the SNR code (6,855 cells), 41 % utilization | every net routed, 0 DRC violations, setup +832.7 ps (WC), +929.8 ps (BC), hold +22.0 ps (WC), +30.6 ps (BC), 1 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_snr` |
| Layout of the normalization stage (923 cells), 42 % utilization | every net routed, 0 DRC violations, setup +639.1 ps (WC), +838.1 ps (BC), hold +28.7 ps (WC), +51.2 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_norm` |
| Whole netlist from X in Icarus, 541,798 cells and 50 macros, netlist of the RTL before the loop normalization and the soft output | all 9 control outputs known from the first clock of reset and at their reset values after it, ID read back | known | `make gls-reset` |
| main_4k with eight units as gates (123,881 cells and 9 macros), netlist of the RTL before the loop normalization and the soft output | 6 sectors right, 0 bit errors, FIR check 0 lanes differ | 0 | `make gls-test` |
| main_4k on the whole netlist (541,798 cells and 50 macros), the timing, gain and sync-mark probes not bound, netlist of the RTL before the loop normalization and the soft output | 6 sectors right, 0 bit errors, FIR check 0 lanes differ | 0 | `make gls-top` |
| Mutants drawn across the units (deliberate test bugs) | 30 rows: 25 killed, 3 proved equivalent (m03, m04, m08), 2 waived (m32, m33). m35 left the table when the equalizer split removed its line, and m36 was drawn in its place | every row killed, equivalent or waived | `make mutants` |

## Known issues

Each line is an open problem, a missed target or a part not built yet, with
its reason. Expected failures are marked xfail in the cases files with the
same reasons.

- Bit slips at the BER operating point remain an open data-corruption
  defect, so the block is not released. Over maximum-run data (alternating
  16-bit runs) at 23.6 dB the RTL slips 5 of 400 reads, all at -1,000 ppm,
  after bits 1,108 to 2,391 and preset errors of -728 to -45 ppm
  (`make test-maxrun`; 20 of 400 before the loop normalization). The
  floating-point model with the 17-clock loop slips 5 of 400 as well
  (`acquisition.py --data maxrun --trials 200 --latency 17`). No read slips
  at 30 dB (`make test-maxrun-300`) or in the random-data cases at 23.6 dB.
  The pattern code raises the loop gain by at most 6 quarter octaves, and
  the preset error of the zero-phase start (about 240 ppm RMS) is the rest.
- An asperity inside the preamble before the loop closes costs the read.
  The zero-phase start now fits its line over the longest run of clean
  sub-windows and takes the jump and the preset, but the reads still slip:
  20 of 20 reads at 30 dB and 18 of 19 measured reads at 23.6 dB (`make test-targets`,
  ta_preamble_300 and ta_preamble_236, xfail). The cause lies outside the
  zero-phase start and was not found. With the asperity after the loop has
  closed no read slips. The zero-phase start assumes a TA_ASSERT of at most
  4 words when it marks the sub-windows ahead of `ta`.
- Timing lock within 256 preamble bits is missed at 23.6 dB: 63 and 59 of 100
  RTL reads at +1,000 and -1,000 ppm against 99 (`make test-targets`), 82
  and 83 at P = 4 on a build with the four-lane LMS (`make
  test-targets-long`), and 71 and 62 in the
  floating-point model (`make test-acq`). The frequency estimate from a
  256-bit preamble has about 225 ppm RMS error at this SNR. `make test-lock-snr` was run only on a build with the four-lane LMS that was taken out again, where no SNR of 24.5, 25 and 26 dB locked 99 of 100 reads at both offsets (at most 80).
- RMS timing jitter at 23.6 dB is 0.0311 T, 0.0270 T and 0.0317 T at 0, +1,000 and -1,000 ppm
  (`make test-targets`), so the 3 % target is missed at 0 and -1,000 ppm
  (jitter_zero and jitter_minus, xfail). jitter_zero passed at 0.0291 T
  before the loop normalization. The normalization's mantissa takes one
  more loop clock (17 instead of 16 with a factor on), and with the SNR
  factor alone the same case gives 0.0303 T, with both factors off 0.0291 T.
- The BER target is missed. Over the 36 reads of `make ber-loss` the RTL
  reaches BER 1e-3 0.346 dB after the floating-point chain replayed on the
  same waveforms, with a 90 % interval of 0.314 to 0.379 dB, against
  0.25 dB. The loss table puts 0.174 dB on the LMS (one lane per word 0.080,
  leak 0.050, update start 0.037 and held taps 0.035 dB), 0.049 dB on the
  FIR's tap and output rounding and 0.085 dB on the detector. A four-lane
  LMS took the gap to 0.224 dB (0.263 dB with the PDNP metric fixed at 20
  units per nat) but gave 2 bit errors at P = 4 in throughput_p4, so it was
  taken out again (equalizer note, section 2.9). The `ber` line of `make
  test-targets` is xfail for as long as `make ber-loss` misses the target.
  On its 13 reads it gives 0.286 dB, 90 % interval 0.233 to 0.332 dB.
- The RTL's LLRs overstate their confidence at 23.6 dB. At most 20 % sit at
  31 (12.9 % measured), but |LLR| 3 and 4 carry 2.5 and 2.9 times the errors
  that the datasheet's 1.28 nats per LSB implies (`make test-targets`, llr,
  xfail). At 24 dB the RTL's LLRs fit 0.86 nats per LSB (`make ber-loss`).
  The PDNP tables are trained on a record with less noise than the RTL's
  equalizer output, so the metric differences overstate the nats. On the
  SOVA model's own decisions the calibration holds (`make unit-sova-llr`,
  11.0 % at 31, every checked bin within a factor of 1.55).
- The SNR measure of the loop normalization uses the coherent DFT total,
  which loses tone power to the frequency offset. At +1,000 ppm and 30 dB it
  reads 48 to 57, so the SNR factor there is only 0 or -1 quarter octave,
  and the acquisition shifts were not raised (timing acquisition note,
  section 9.2).
- With the reset normalization, a forced preset error of ±750 ppm on a
  noiseless preamble peaks at 0.104 T in hold at P = 4, against the 0.06 T of
  the loop's own shifts, because the SNR factor halves the gain of a
  noiseless read (`make unit-timing`, expected failure printed as XFAIL).
- At the reset SYNC_TOL of 2, 44 % of the reads that miss their mark match
  falsely inside the data and are misframed instead of timing out. Over all
  reads this is 4.4e-4 per read against 6.8e-4 at SYNC_TOL 1, from the RTL's
  errors at 24.0 dB (`make sync-mark`, before the soft output and the
  four-lane LMS). The cases that may miss their mark (`sync_either`) still
  program SYNC_TOL 1.
- A baseline drift of 3 LSB over 2,048 T with 3 LSB of DC gives 175 bit
  errors in a 32,768-bit sector at 30 dB (`make test-top`, wander_2k). The
  equalizer's DC trim fixed the same drift over 4,096 T. The trim's gain,
  share, limit and rest after an asperity are fixed values with no register.
- At P = 4 the reset TA_ASSERT of 4 words spans 16 bits, so runs in random
  data can raise `ta` on plain data. Firmware must program TA_ASSERT to 8 or
  more, or raise TA_THRESH, at P = 4. The 64-sector case at P = 4 runs with
  TA_THRESH 24.
- The preamble gain loop does not finish in 256 bits from a GAIN_INIT 30 %
  below the settled gain: it ends 8 to 9 % low (agc_low cases of
  `make test-top`). The datasheet states no bound for that case.
- LMS_MU must be 10 or more in closed loop. At 9 the main_32k scenario
  shows 2 bit errors.
- In reads whose mark may be found or missed (the lock and jitter cases),
  the scoreboard ties each sector to the candidate fragment whose written
  bits it matches best, so a sector framed from the wrong one of two such
  fragments would not be caught there. The cases with a certain mark
  outcome check the order strictly. The scoreboard does not predict a false
  mark found after a slip, and after a preamble asperity about the first
  2,500 bits of each data field are not sign-checked.
- A descriptor flush pops one descriptor every second clock, and a read
  gate rise or an abort in the clock after a pop is judged one clock later,
  because the pop is registered. No directed case hits those clocks.
- The frontend-to-timing latency is 26 clocks against a budget of 8, because
  of the zero-phase start's 16-word delay line. The end-to-end latency stays
  within its budget.
- The zero-phase start's solve (`rfl_tim_lsq`) splits one product into two
  13 x 6 products and uses 32-bit adds, past the plan's one-stage rule of a
  10 x 10 multiply or two 16-bit adds.
- Synthesis (`make synth`) was not run on the present RTL. A run on the
  RTL with the four-lane LMS was stopped when that LMS was taken out, and the
  synthesis, area and timing rows of the results are of the RTL before the
  loop normalization, the soft output, the clean-run fit and the registered
  read end and pop. The normalization adds about 10,700 cells to the timing
  unit in a Yosys run outside the make targets, on a unit that was already
  18 % over its budget (timing note, section 7), and the SOVA's reliability
  grew from 5 to 7 bits in every engine. Both budgets must be checked by the
  next synthesis.
- Layout: `make pnr` passes on the present RTL for the SOVA sideband FIFO,
  collector and dispatcher, the framer, and the timing unit's sub-filters,
  Horner stages, NCO, phase detector, pattern, SNR and normalization
  modules and loop filter, and the register block (implementation note,
  section 4.3). The frontend, the SOVA engine, the sequencer and the output
  buffer were laid out from earlier RTL. The zero-phase start, its least-squares
  solve, the repacker, the lock detector and the equalizer's submodules
  were not run, and the whole block is beyond the build machine's memory.
  Only the framer has its clock-tree latency in the table of port clocks,
  so the other units keep their port delays on the port edge, and hold
  repair added 196, 356 and 321 buffers to the sub-filters, the Horner
  stages and the dispatcher. The output buffer's read end is now
  registered, but the unit has not been laid out since.
- Gate-level: `make gls-reset`, `make gls-test` and `make gls-top` ran on
  the netlist of the RTL before this release's changes, not on the present
  RTL. `make gls-top` runs main_4k on the whole netlist only after Yosys has
  expanded every cell into its logic, and a Verilator build with the cell
  instances kept was stopped at 23 minutes for memory. The timing, gain and
  sync-mark probes bind to RTL module names and are left out of the
  gate-level runs, so no case that needs them (lock, jitter, BER, gain) has
  run on gates. Verilator runs use the project's own models of the
  sequential cells (`dv/gls/rfl_gls_seq_cells.sv`), because with the
  platform's models the equalizer netlist ran one clock ahead of its RTL. No
  run used delays (SDF) or a routed netlist.
- The reset of one FIFO side asserting inside the running side's setup
  window (review finding DR-17) is covered only in part: the edge cases
  sweep the reset over ten clock offsets around a pop, and a zero-delay
  simulation cannot show a setup violation.
- The macro libraries are read once, so the fast corner times the macros
  with their one NLDM view.
- The output buffer takes 9 fakeram7_2048x39 macros at P = 8, not the 6 of
  the original plan, because the sector maximum is 40,960 bits.
- The formal proof of the whole output buffer is bounded at depth 15. A
  one-beat sector can take the flags of a later sector, which is outside the
  specified sector range (at least 512 beats) and is not reachable in use.
- Rows m32 and m33 of the mutant table survive and are waived with their
  reasons in the table.
