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
A release needs no known data corruption. No read slips in the maximum-run
and random-data cases at the BER operating point any more, but at 30 dB a
read can still swap two adjacent bits with LLRs of ±1, asperities that raise
neither `hold` nor `ta` can leave wrong bits past their stated span (at
P = 4 up to a slip), and the build with SOVA depth 16 still makes
single-bit errors at 30 dB (see the known issues).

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
  from 16 bits after the gate rise. A run of words of one sign over the
  threshold holds every loop from its TA_ASSERT-th word on, also where the
  asperity dips under the threshold, and the frontend takes back what its
  loops learned from the run before that word.
- Interpolated timing recovery: NCO over P + 2 candidate positions, cubic
  Lagrange Farrow interpolator, Mueller-Muller phase detector that takes the
  midpoint at a slicer tie, second-order loop whose gains step down every
  256 bits counted at the phase detector, and a zero-phase start that fits a
  least-squares line to the preamble phase through every sub-window that an
  asperity left clean, and applies phase and frequency in one clock. A loop
  closed without a fitted phase is moved once off the phases near T/2 where
  the detector gives no error on the preamble.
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
the Riffle-RDC Interface Datasheet. Synthesis and layout are described in
Riffle-RDC Synthesis and Layout, the tests in the Riffle-RDC Top-Level Test
Plan, and the findings of the design review in the Riffle-RDC Design Review
Log. All of them are in `doc/`.

## Build and test

The project needs Verilator 5, slang, Verible, Yosys with `read_slang`,
SymbiYosys, Python 3 with NumPy and SciPy, and GNU make. The test command is

```
make ci
```

which runs the following targets.

| Target | What it runs |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on the default top and on every parameter build, and Verible's format of every SystemVerilog file |
| `make test` | the Python model self-check, the acquisition lock check, the timing, SOVA, output-buffer and sequencer-abort unit testbenches, the SOVA model's LLR calibration, the top-level cases of `dv/tests/cases/top.cases`, the target cases of `dv/tests/cases/targets.cases`, the C header check, and the main-path cases on every parameter build |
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

`.ci/run` on a clean clone of the present tree with an empty HOME, pinned
to two cores (`taskset -c 2,3`) while a synthesis, a layout and the
gate-level runs used the other cores, took 42.8 minutes of wall-clock time
(2,569 s), `make ci` passing with 16 expected failures. Later commits
changed only documents, a comment of the timing unit bench and a shared
helper of the acquisition model, after which `make unit-timing` and the
format check passed again.

The following targets run outside `make ci`.

| Target | What it runs | Why outside `make ci` |
|--------|--------------|-----------------------|
| `make test-targets-long` | the lock cases on the 4-lane build | about 4 minutes of simulation on two cores |
| `make test-maxrun`, `make test-maxrun-300` | 200 reads of alternating 16-bit runs at each of ±1,000 ppm, at 23.6 and at 30 dB, listing every slip with its read, bit and preset error | 400 reads each, a measurement |
| `make ber-detector` | the BER of the fixed-point detector against the floating-point detector on the same FIR outputs, quantization step by step | about 25 minutes, a measurement that fails only when a curve misses BER 1e-3 |
| `make test-lock-snr` | lock_plus and lock_minus at 24.5, 25 and 26 dB, failing if no SNR locks 99 of 100 reads at both offsets | 600 reads, a measurement |
| `make sync-mark` | the sync mark's least distance to the windows before it, and the reads lost or misframed at each SYNC_TOL | needs the BER case folders of `make test-targets` |
| `make ber-loss` | the BER gap over 36 reads with its 90 % interval, and the loss table stage by stage | about 9 minutes of simulation and 25 minutes of analysis on three slots, fails while the gap is over 0.25 dB |
| `make synth` | the OpenROAD flow's synthesis on ASAP7 (`syn/config.mk`, `syn/constraints.sdc`), cells per unit against the area budget, worst path per unit at the slow and fast corners, clock-gate and clock-crossing checks | 24 minutes on three threads of a shared machine |
| `make pnr UNIT=<unit>` | the stock OpenROAD flow from the same configuration and constraints on one unit, with the routing, DRC and two-corner slack checks | the block is past 40,000 cells, so it is laid out unit by unit |
| `make gls-reset` | the synthesized netlist of the whole block in Icarus, started from X, with every control output known after reset | needs the netlist of `make synth` |
| `make gls-test` | the main_4k case with the netlists of eight units (frontend, equalizer, framer, output buffer, sequencer, register file, counters, snapshot) in place of their RTL, in Verilator | needs the netlist of `make synth`, and the build took 8 minutes |
| `make gls-top` | the main_4k case on the whole netlist, its cells expanded into their logic by Yosys, in Verilator | needs the netlist of `make synth`, 10 GB and about 17 minutes |

## Parameter builds

The build is set by the `rfl_cfg_t` parameter of `rfl_rdc`. Lint runs on
the following builds, and the top-level testbench can be built for any of
them (`make test-top LANES=4 TAPS=12 DEPTH=32`). `make test-builds` runs
main_4k, main_32k and split on every build but the default, and on the
4-lane build also no_desc, rst_chan, offset_plus, offset_minus, ta,
events_ta, ends_held, ends_held_timeout and rst_format.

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
| Adjacent-bit swap cases at 30 dB found by a soak: main path at a PDNP weight of 1.5, and four lanes | 0 bit errors in 8,192 and 262,144 bits | 0 | `make test-top` (dibit_30db), `make test-targets` (dibit_30db_p4) |
| DC offset of 14 LSB from the gate rise, TA_THRESH 8, TA_MAX 4, ACQ_TA 0, DC_CTRL.MU_PRE 8, ACQ_DFT 96 to 224, three seeds | 0 bit errors, 8,087, 8,087 and 8,071 bits checked | 0 | `make test-top` (dc_offset, dc_offset_b, dc_offset_c) |
| Zero-phase start with FIR_TAP[C+1] and FIR_TAP[C+2] at -1/256, and split reads whose second fragment starts with the taps the LMS left, clean PR channel at the reset registers, P 8 and 4 | 0 bit errors, every mark found | 0 | `make test-top` (zps_tap_neg, zps_split_lms), `make test-targets` (zps_tap_neg_p4, zps_split_lms_p4, zps_split_lms_p4b, zps_split_lms_p4c) |
| Square asperities of 34 LSB lasting 10 to 20 words in the data field, P 8, and P 4 with TA_ASSERT 8 | no bit wrong outside the asperity spans, gain after each asperity within 0.2 dB of the gain before it | 0, 0.2 dB | `make test-top` (ta_data_loops), `make test-targets` (ta_data_loops_p4) |
| Zero-phase window left with no clean run of six sub-windows by two square asperities of +30 LSB and 48 bits at preamble bits 70 and 170, clean PR channel at ω 1, reset registers, P 8 and 4, three seeds each | 0 bit errors from the mark on, one full sector per read | 0 | `make test-top` (zps_no_clean_run, zps_no_clean_run_b, zps_no_clean_run_c), `make test-targets` (zps_no_clean_run_p4, zps_no_clean_run_p4b, zps_no_clean_run_p4c) |
| Preamble asperities of +30 LSB and 48 bits at bits 110 and 170 (110 and 190 at P = 4), whose first samples fall in the last word of a sub-window, at 0 and 0.75 T, and three asperities at 30, 110 and 190 (48 bits) or at 20, 100 and 180 (40 bits) with the sampling phase near 0.5 T, SYNC_WINDOW 400 to 700, P 8 and 4 | 0 bit errors from the mark on, one full sector per read | 0 | `make test-top` (zps_partial_word, zps_partial_word_b, zps_no_clean_pair, zps_no_clean_pair_b), `make test-targets` (zps_partial_word_p4, zps_no_clean_pair_p4, zps_no_clean_pair_p4b) |
| Clipping asperities of ±34 LSB lasting 7 and 6 words in the data field, one or two words short of TA_ASSERT 8, so `ta` never rises, P 8 and 4 | no bit wrong outside the span of the interface datasheet (section 10.2) | 0 | `make test-top` (ta_unflagged_pos, ta_unflagged_pos_b, ta_unflagged_neg, ta_unflagged_6w), `make test-targets` (ta_unflagged_pos_p4, ta_unflagged_pos_p4b, ta_unflagged_neg_p4, ta_unflagged_6w_p4) |
| Square asperities of ±20 to ±28 LSB lasting 7 to 40 words in the data field, whose word means dip under TA_THRESH so that `ta` rises late, TA_ASSERT 8 and 12, P 8 and 4 | no bit wrong outside the span of the interface datasheet (section 10.2) | 0 | `make test-top` (ta_late_flag, ta_late_flag_b, ta_late_flag_pos, ta_late_flag_c), `make test-targets` (ta_late_flag_p4, ta_late_flag_p4b, ta_late_flag_p4_pos, ta_late_flag_p4c) |
| Asperities too short (28 LSB, 3 to 6 words) or too weak (8 LSB) to raise `ta` at TA_ASSERT 8, P 8 and 4 | no bit wrong outside the span of the interface datasheet (section 10.2) | 0 | `make test-top` (ta_unflagged_short, ta_unflagged_8), `make test-targets` (ta_unflagged_short_p4, ta_unflagged_8_p4) |
| Zero jump (asperities at preamble bits 20, 70 and 170, no second window) with the loop closed at 0.30 to 0.65 T, and at 0.5 T (0.4 T at P = 4) with -500 ppm, clean PR channel, 520-bit preamble, P 8 and 4 | 0 bit errors from the mark on, one full sector per read | 0 | `make test-top` (zps_zero_jump_300, _325, _350, _450, _550, _650, _minus), `make test-targets` (the same with _p4) |
| Asperities of 24 and 34 LSB right after an alternating run of written bits, P 8 and 4 | no bit wrong outside the span of the interface datasheet (section 10.2), which starts at the first bit of the run | 0 | `make test-top` (ta_alt_run, ta_alt_run_b), `make test-targets` (ta_alt_run_p4, ta_alt_run_p4b) |
| Two restart reads after each of two RATE_ERR aborts at ω 0.995, P 8 and 4 | every restart read intact with READ_DONE | 0 | `make test-top` (rate_restart, rate_restart_b), `make test-targets` (rate_restart_p4) |
| Ten reads ending under an LDPC stall, and ten SYNC_TIMEOUT reads behind one held sector, P 8 and 4 | every read end reported, the lock open once the last sector has left | no event lost | `make test-top` (ends_held, ends_held_timeout), `make test-builds` at P = 4 |
| `presetn_ni` alone with the sector queue full, then a read in a new SECTOR_BITS refused whole, P 8 and 4 | its sectors leave with the new length, zero LLRs and OVERFLOW | full length | `make test-top` (rst_format), `make test-builds` at P = 4 |
| A restart descriptor pushed 0 to 12 pclk cycles after a CTRL.ABORT write, pclk 631 ps, and right after it at 2,503 ps | no read lost, no NO_DESC | no read lost | `make test-top` (abort_retry, abort_retry_slow), `make unit-seq-abort` |
| CTRL.ABORT and a restart read pushed in the next access, the push ending 4.1 to 10.8 clk cycles before a gate rise with one or four descriptors waiting, pclk 631 ps, and with a gate that falls 1,024 bits after the mark | the restart descriptor serves that rise, and no sector holds another fragment's data | no read lost | `make test-top` (abort_rise, abort_rise_four, abort_rise_short) |
| Three `presetn_ni` pulses under one stall with the sector queue full, each followed by a restart read in SECTOR_BITS 8,192, 12,288 and 16,384 | every sector leaves with its own read's length, the refused ones with zero LLRs and OVERFLOW | full length | `make test-top` (rst_format_three) |
| Ten reads of 6,144 bits ending inside their second sector behind a full sector queue, every sector refused | every truncated sector leaves with TRUNCATED and OVERFLOW, CNT_TRUNC counts each | no flag lost | `make test-top` (trunc_runs) |
| Seventeen one-sector reads under a stall | the seventeenth rise is handled as one without a descriptor (NO_DESC), and its descriptor serves a later fragment once the stall is over | as the interface datasheet states (section 4.3) | `make test-top` (reads_open) |
| `presetn_ni` alone for two pclk cycles of 631 ps with no clk edge inside | no assertion, the next read intact | no assertion | `make test-top` (rst_pulse) |
| Sustained throughput, 64 sectors of 32,768 bits in one fragment, LDPC always ready | no idle clock inside a sector, at most 1 between sectors, 0 bit errors | at most 1 idle clock between sectors | `make test-top` (throughput_4kib) |
| The same at P = 4 | no idle clock inside a sector, at most 1 between sectors, 0 bit errors | at most 1 idle clock between sectors | `make test-targets` (throughput_p4) |
| ADC word to last beat of a sector, LDPC ready | 258 clocks at most | 320 | `make test-top` (throughput_4kib) |
| Frequency offset ±1,000 ppm, 512-bit preamble | 0 bit errors | 0 | `make test-top` (offset_plus, offset_minus) |
| Bit slips at ±1,000 ppm, 30 dB, 40 reads each with 18-bit runs mixed in, and two 40,960-bit reads of maximum runs | no slip, 0 bit errors | no slip | `make test-targets` (slip_plus, slip_minus, maxrun_plus, maxrun_minus) |
| The two maximum-run reads at largest signal levels of 30 and 24 LSB with TA_ASSERT 8, where half or more of the words have a mean over TA_THRESH | no slip, 0 bit errors | no slip | `make test-targets` (maxrun_hold_plus, maxrun_hold_minus) |
| Bit slips at ±1,000 ppm, 23.6 dB, 40 reads each with 18-bit runs mixed in | no slip | no slip | `make test-targets` (slip_plus_236, slip_minus_236) |
| Bit slips in random data at 23.6 dB, two seeds that slipped before the lane mask, 32 reads at -1,000 ppm and 24 at +1,000 ppm | no slip | no slip | `make test-targets` (slip_minus_236_rand, slip_plus_236_rand) |
| Thermal asperity of 64 bits at preamble bit 160, 20 reads at +1,000 ppm, 23.6 and 30 dB | no slip, preset error 256 and 249 ppm RMS | no slip | `make test-targets` (ta_preamble_236, ta_preamble_300) |
| Bit slips over maximum-run data (alternating 16-bit runs), 200 reads at each of ±1,000 ppm, 23.6 dB | no slip in 400 reads | no slip | `make test-maxrun` |
| The same at 30 dB | no slip in 400 reads | no slip | `make test-maxrun-300` |
| Timing lock from preamble bit 256 within ±0.10 T, 100 reads at each offset, 23.6 dB | 73 and 65 of 100 reads locked, no read slips | 99 of 100 | `make test-targets` (lock_plus, lock_minus) |
| The same at P = 4 | 87 and 89 of 100 reads locked, no read slips | 99 of 100 | `make test-targets-long` (lock_plus_p4, lock_minus_p4) |
| RMS timing jitter over the data field, 23.6 dB, 30 reads at 0, +1,000 and -1,000 ppm | 0.0280 T, 0.0244 T and 0.0284 T, no read slips | below 3 % of T | `make test-targets` (jitter_zero, jitter_plus, jitter_minus) |
| Hard-decision BER 1e-3, RTL against the floating-point chain replayed on the RTL's own waveforms, 13 reads | BER 1e-3 at 24.234 dB in the RTL and 23.951 dB in the model, 0.282 dB apart, 90 % interval 0.230 to 0.330 dB over sectors | 0.25 dB | `make test-targets` (ber) |
| The same gap over 36 reads (18.0 Mbit) at 22.5 to 25.5 dB, with its 90 % bootstrap interval over sectors | 0.339 dB, 0.302 to 0.373 dB | 0.25 dB | `make ber-loss` |
| SOVA model against the RTL's LLRs on the recorded equalizer output of the same 36 reads | 0 of 18,022,400 LLRs differ | 0 | `make ber-loss` |
| LLR magnitudes against the written bits, 655,360 data bits at 23.6 dB, 1.28 nats per LSB | 12.8 % at 31, but \|LLR\| 3 and 4 carry 2.3 and 2.7 times the errors their magnitude implies | at most 20 % at 31, bins of 20 expected errors within a factor of 2 | `make test-targets` (llr) |
| The same on the SOVA model's own decisions, 1,999,360 bits at 23.6 dB | 11.0 % at 31, every checked bin within a factor of 1.55 | as above | `make unit-sova-llr` |
| Timing lock at 24.5, 25 and 26 dB, 100 reads at each offset, on a build with a four-lane LMS that was taken out again | 64 and 59, 62 and 58, 63 and 80 of 100 reads locked | 99 of 100 at some SNR | `make test-lock-snr` |
| Data-mode level scale of y against the target levels, 40,960-bit sector, from data bit 8,192 | 0.9931 at 23.6 dB, 0.9987 at 30 dB | within ±2 % of 1.0 | `make test-targets` (agc_level_236, agc_level_300) |
| Reads that lose their sync mark at SYNC_TOL 2 (1 at the former reset) | 1.8e-4 (7.1e-3) in the floating-point chain at 23.6 dB, 1.0e-3 (1.0e-2) from the RTL's errors at 24.0 dB, on RTL before the soft output, not measured again | none stated | `make sync-mark` |
| Amplitude ramp of ±1 dB over a 40,960-bit sector, and a 0.5 dB step | 0 bit errors, tap drift at most 7 LSB, phase drift at most 0.0093 T | 12 LSB, 0.04 T | `make test-targets` (agc_ramp_up, agc_ramp_down, agc_step) |
| Preamble gain over the initial sampling phase, 8 phases 1/8 T apart, read by the gain probe | within 1.02 % of the mean | ±2 % | `make test-targets` (agc_phase) |
| Gain after a 0.5 dB amplitude step | 0.690 of the step made up within 2,048 bits, then within 0.114 dB of the expected gain | at least half, 0.2 dB | `make test-targets` (agc_step) |
| Main path on the builds P 4, taps 8 and 16, D 16 and 64 | 0 bit errors | 0 | `make test-builds` |
| Farrow interpolator against an independent Lagrange model | bit-exact at ω 1, 1.0012, 1.37 | bit-exact | `make unit-timing` |
| Timing loop latency, NCO decision to correction | 16 clocks with the loop normalization on or off | 18 | `make unit-timing` |
| Loop normalization (SNR code per fragment, pattern code per block, scaled word sum and shifts) against an independent reference | bit-exact, 4,149 words at P = 8 and 8,338 at P = 4 | bit-exact | `make unit-timing` |
| Zero-phase start frequency preset, noiseless preamble | within 16.9 ppm with 15 sub-windows, within 58.0 ppm in a second window of 6 to 8 | none stated | `make unit-timing` |
| Phase jump with the loop closed at once, noiseless 2T preamble at ±1,000 ppm, P 8 and 4 | one correction: landing within 0.004 T, at most 0.022 T of movement over the next 32 words | a quarter of the jump | `make unit-timing` |
| Phase detector word sums against a reference with the slicer tie rule and the lane mask | bit-exact, 14,974 sums at P = 8 and 30,013 at P = 4, lane mask set | bit-exact | `make unit-timing` |
| SOVA against an independent fixed-point model, P 8 with D 16, 32, 64 and P 4, with the small-reliability and piecewise streams | bit-exact, 240 checks | bit-exact | `make unit-sova-ref` |
| SOVA latency at the default build | 217 clocks | 224 (W + B/P + 16) | `make unit-sova-ref` |
| SOVA block-edge LLRs against a continuous SOVA at BER 1e-3 | no LLR differs | at most 0.1 % in the edge bits | `make unit-sova-ref` |
| Fixed-point detector against the floating-point PDNP Viterbi on the same FIR outputs, 22.5 to 25 dB, metric 20 units per nat | 0.068 dB mean loss | none stated | `make ber-detector` |
| Output buffer: beat order and uniqueness in the beat FIFO, AXI4-Stream rules | proved unbounded | proved | `make formal-outbuf` |
| Output buffer: every beat, sector and read end leaves once and in order | bounded proof, depth 15 | proved | `make formal-outbuf` |
| Acquisition lock in the floating-point model, 256-bit preamble, 23.6 dB | 73 and 80 of 100 reads | 99 of 100 | `make test-acq` |
| Residual jitter in the floating-point model, 23.6 dB | 2.25 % and 2.33 % of T RMS | below 3 % | `make test-acq` |
| RTL line and branch coverage over the top-level cases | 96.7 % (827 of 855) and 96.2 % (966 of 1,004), all 15 cover points of the test plan hit | 90 % | `make coverage` |
| ASAP7 cells after synthesis, default build, macros not counted | 620,036 (SOVA 371,202, timing 105,662, equalizer 82,528, frontend 18,164, output buffer 15,421, registers 15,434, sequencer 7,111, framer 4,107) | the first complete synthesis per unit plus 10 %: frontend, timing, output buffer, registers and sequencer over (+12.2, +64.1, +92.8, +34.2 and +24.8 %), block +16.8 % | `make synth` |
| Memories | 9 fakeram7_2048x39, 38 fakeregfile_32x46, 3 fakeregfile_128x64 | in macros | `make synth` |
| Worst setup slack before placement, 2,500 ps | +353.6 ps at the slow corner (sequencer `side_o`), +1,358.3 ps at the fast corner, every unit positive | 0 or more | `make synth` |
| Recursions: NCO, loop filter, ACS, LMS, buffer pointers | +1,224.2, +1,267.4, +1,298.6, +1,348.1 and +1,880.4 ps of slack | 0 or more | `make synth` |
| Clock-gate enables (37 ICGx1 cells) | setup +2,132.3 ps (WC), +2,335.6 ps (BC), hold +114.3 ps (WC), +52.4 ps (BC) | 0 or more | `make synth` |
| Worst clock-domain crossing against its 2,500 ps bound | +1,660.8 ps (pclk to clk), +2,333.4 ps (clk to pclk) | 0 or more | `make synth` |
| Layout of the frontend (17,753 cells), 42 % utilization | every net routed, 0 DRC violations, setup +706.7 ps (WC), +1,287.8 ps (BC), hold +37.5 ps (WC), +25.2 ps (BC), 791 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_frontend` |
| Layout of one SOVA engine (28,188 cells), 43 % utilization | every net routed, 0 DRC violations, setup +681.0 ps (WC), +855.1 ps (BC), hold +56.0 ps (WC), +5.6 ps (BC), 2,225 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_sova_engine` |
| Layout of the SOVA sideband FIFO (352 cells), 43 % utilization | every net routed, 0 DRC violations, setup +1,185.3 ps (WC), +1,409.0 ps (BC), hold +10.9 ps (WC), +2.4 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_sova_side_fifo` |
| Layout of the SOVA collector (510 cells), 24 % utilization | every net routed, 0 DRC violations, setup +1,366.4 ps (WC), +1,471.2 ps (BC), hold +29.7 ps (WC), +29.0 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_sova_collect` |
| Layout of the SOVA dispatcher (746 cells), 45 % utilization | every net routed, 0 DRC violations, setup +1,113.9 ps (WC), +1,429.7 ps (BC), hold +20.4 ps (WC), +16.9 ps (BC), 321 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_sova_dispatch` |
| Layout of the framer (4,390 cells), 43 % utilization, port clocks with its tree latency | every net routed, 0 DRC violations, setup +534.3 ps (WC), +855.6 ps (BC), hold +33.0 ps (WC), +26.6 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_framer` |
| Layout of the output buffer (15,205 cells), 51 % utilization, 9 macros, port clocks with its tree latency | every net routed, 0 DRC violations, setup +250.8 ps (WC), +965.0 ps (BC), hold +67.6 ps (WC), -22.4 ps (BC), 726 hold buffers | routed, clean, 0 or more: hold missed at BC | `make pnr UNIT=rfl_outbuf` |
| Layout of the sequencer (7,097 cells), 27 % utilization, port clocks with its tree latency | every net routed, 0 DRC violations, setup +427.1 ps (WC), +679.4 ps (BC), hold +37.9 ps (WC), +35.4 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_sequencer` |
| Layout of the zero-phase start (29,718 cells), 41 % utilization, with its CORDIC and least-squares solve | every net routed, 0 DRC violations, setup +364.8 ps (WC), +1,151.4 ps (BC), hold +62.5 ps (WC), +26.3 ps (BC), 457 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_zps` |
| Layout of the least-squares solve (22,625 cells), 40 % utilization | every net routed, 0 DRC violations, setup +380.1 ps (WC), +1,144.0 ps (BC), hold +40.4 ps (WC), +45.1 ps (BC), 31 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_lsq` |
| Layout of the timing sub-filters (8,817 cells), 43 % utilization | every net routed, 0 DRC violations, setup +1,195.7 ps (WC), +1,507.2 ps (BC), hold +25.4 ps (WC), +28.4 ps (BC), 196 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_subfilt` |
| Layout of the Horner stages (23,007 cells), 41 % utilization | every net routed, 0 DRC violations, setup +1,103.3 ps (WC), +1,516.4 ps (BC), hold +38.6 ps (WC), +23.3 ps (BC), 356 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_horner` |
| Layout of the NCO (5,332 cells), 42 % utilization | every net routed, 0 DRC violations, setup +671.7 ps (WC), +1,249.0 ps (BC), hold +28.1 ps (WC), +32.3 ps (BC), 2 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_nco` |
| Layout of the repacker (2,718 cells), 41 % utilization | every net routed, 0 DRC violations, setup +1,113.5 ps (WC), +1,460.7 ps (BC), hold +12.9 ps (WC), +38.2 ps (BC), 158 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_repack` |
| Layout of the phase detector (15,503 cells), 41 % utilization, with the hang-up detector | every net routed, 0 DRC violations, setup +167.0 ps (WC), +699.9 ps (BC), hold +38.6 ps (WC), +30.7 ps (BC), 255 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_pd` |
| Layout of the pattern code (5,579 cells), 42 % utilization | every net routed, 0 DRC violations, setup +525.8 ps (WC), +1,184.3 ps (BC), hold +12.2 ps (WC), +30.8 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_pattern` |
| Layout of the SNR code (6,855 cells), 41 % utilization | every net routed, 0 DRC violations, setup +832.7 ps (WC), +929.8 ps (BC), hold +22.0 ps (WC), +30.6 ps (BC), 1 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_snr` |
| Layout of the normalization code (200 cells), 48 % utilization | every net routed, 0 DRC violations, setup +1,312.4 ps (WC), +1,555.1 ps (BC), hold +51.4 ps (WC), +50.6 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_norm` |
| Layout of the timing loop filter (1,869 cells), 42 % utilization | every net routed, 0 DRC violations, setup +334.4 ps (WC), +1,127.4 ps (BC), hold +64.2 ps (WC), +52.9 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_loop` |
| Layout of the lock detector (481 cells), 44 % utilization | every net routed, 0 DRC violations, setup +842.3 ps (WC), +1,341.1 ps (BC), hold +67.5 ps (WC), +40.7 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_tim_lock` |
| Layout of the equalizer window (437 cells), 52 % utilization | every net routed, 0 DRC violations, setup +945.2 ps (WC), +975.3 ps (BC), hold +49.0 ps (WC), +47.9 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_eq_window` |
| Layout of one FIR lane (7,907 cells), 41 % utilization | every net routed, 0 DRC violations, setup +832.7 ps (WC), +1,336.2 ps (BC), hold +74.7 ps (WC), +58.9 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_eq_fir_lane` |
| Layout of the slicer (4,523 cells), 43 % utilization | every net routed, 0 DRC violations, setup +1,154.9 ps (WC), +1,490.1 ps (BC), hold +15.8 ps (WC), +26.2 ps (BC), 131 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_eq_slicer` |
| Layout of the LMS (13,629 cells), 42 % utilization | every net routed, 0 DRC violations, setup +545.2 ps (WC), +791.5 ps (BC), hold +28.5 ps (WC), +30.2 ps (BC), 121 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_eq_lms` |
| Layout of the DC trim (713 cells), 47 % utilization | every net routed, 0 DRC violations, setup +730.2 ps (WC), +887.0 ps (BC), hold +7.9 ps (WC), +32.8 ps (BC), 0 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_eq_trim` |
| Layout of the register block on pclk and clk (14,244 cells), 46 % utilization | every net routed, 0 DRC violations, setup +97.5 ps (WC), +723.1 ps (BC), hold +37.2 ps (WC), +24.4 ps (BC), 3 hold buffers | routed, clean, 0 or more | `make pnr UNIT=rfl_regs` |
| Whole netlist from X in Icarus, 620,036 cells and 50 macros | all 9 control outputs known from the first clock of reset and at their reset values after it, ID read back | known | `make gls-reset` |
| main_4k with eight units as gates (frontend, equalizer, framer, output buffer, sequencer, register file, counters and snapshot), 140,669 cells | 6 sectors right, 0 bit errors, FIR check 0 lanes differ | 0 | `make gls-test` |
| main_4k on the whole netlist, 620,036 cells and 50 macros, timing, gain and sync-mark probes not bound | 6 sectors right, 0 bit errors, FIR check 0 lanes differ | 0 | `make gls-top` |
| Mutants drawn across the units (deliberate test bugs) | 30 rows: 26 killed, 3 proved equivalent (m03, m04, m08), 1 survived and waived with its reason (m33) | every row killed, equivalent or waived | `make mutants` |

## Known issues

Each line is an open problem, a missed target or a part not built yet, with
its reason. Expected failures are marked xfail in the cases files with the
same reasons.

- Adjacent-bit swaps at 30 dB remain an open data-corruption defect, so the
  block is not released. dibit_30db_b (`make test-top`, xfail) swaps a pair
  of neighbouring data bits with LLRs of ±1 where the floating-point chain
  on the same waveform makes no error. The floating-point detector on the
  RTL's own y makes the same swap, because the FIR taps are trained at the
  bit instants, and with the phase near half a sample y is up to about
  1.3 dB noisier than with least-squares taps until the LMS converges
  (Riffle-RDC Frontend and Equalizer Microarchitecture, section 2.10). At
  P = 4 the detector's integer prediction and the 8-bit BRANCH_M turned a
  close call that the floating-point detector keeps by 10 LSB² into a swap
  (dibit_30db_p4). That case passes since the reset ACQ_TA was lowered,
  which changed its read, but the rounding is not fixed. A third case
  (dibit_30db) was the branch metric's limit at a PDNP weight of 1.5 and
  passes since the training caps the weight at 1.0.
- Single-bit errors at 30 dB remain on the build with SOVA depth D = 16, an
  open data-corruption defect. A soak of the present RTL outside the make
  targets ran 44 reads on each of the builds with 8 taps, 16 taps, D = 16
  and D = 64 (24 random 32,768-bit sectors at 30 dB, 4 sync_timeout and
  4 DC offset reads, and 240 reads of 4,096 bits at 23.6 dB and ±1,000 ppm).
  It found no slip and no other failure, and one wrong bit at D = 16 (seed
  120001, a main read of one 32,768-bit sector, data bit 10,440, LLR +6)
  that the floating-point chain and the D = 32 and D = 64 builds decide
  right, about 1.3e-6 per bit. An earlier soak of about 1,450 simulations
  on older RTL found single-bit errors at D = 16 at a similar rate. Apart
  from main_4k, main_32k and split, which `make test-builds` runs on every
  build, the cases run only on the default and four-lane builds, so this
  error has no case row.
- The loops take the words of an asperity's run before its TA_ASSERT-th word
  over the threshold, at most (TA_ASSERT - 1)·TA_RELEASE words, and every
  word of a run that stops short of TA_ASSERT. The frontend takes its share
  back when `hold` rises, but the LMS and the DC trim keep theirs (the trim
  at most 0.25 Y LSB per word, 3 Y LSB at the reset values). A held run has
  no limit like TA_MAX, so an offset whose words stay over the threshold
  with dips shorter than TA_RELEASE words holds every loop until the gate
  falls, and the loops do not follow it. A bench of the frontend alone,
  outside the make targets, with word means alternating 20 and 10 LSB
  against TA_THRESH 16, kept `hold` set from the fourth word over the
  threshold to the end and the DC estimate at 0. This can corrupt data, and
  no case runs such an offset.
- Asperities below TA_THRESH that still shift y by about one target level
  leave wrong bits past the span of the interface datasheet (section 10.2),
  an open data-corruption defect. ta_unflagged_12 (`make test-top`, xfail)
  has 8,543 wrong bits up to 597 words past the span's end after -12 LSB
  asperities of 20 to 36 words, and ta_unflagged_12_p4 (`make
  test-targets`, xfail) 3,093 up to 1,351 words at P = 4. The loops follow
  such an asperity, and after it the DC estimate settles about 8 ADC LSB
  off with the gain about 12 % low, where the slicer decides one level off
  with a small error, for about 1,000 to 1,500 words. A hold from TA_THRESH/2
  mended these cases in a trial build but broke the tracking of baseline
  wander (wander_6lsb 2,689 bit errors), so it was not kept.
- An asperity over TA_THRESH whose runs of words over it end before
  TA_ASSERT words raises neither `hold` nor `ta`, so every loop takes it,
  and it can leave wrong bits past the span, an open data-corruption
  defect. In ta_unflagged_20_p4 (`make test-targets`, xfail) a +20 LSB
  asperity of 25 words at P = 4 and TA_ASSERT 12 stays over the threshold
  for at most 9 words before 4 words under it end the run, and the read
  slips one bit and does not recover, 14,230 wrong bits from 5 bits past
  the span's end. A probe outside the make targets of 320 such layouts of
  ±20 to ±28 LSB and 20 to 40 words at TA_ASSERT 8 and 12 found this one
  failure, and its model refused 51 layouts near the threshold.
- An asperity that outlasts TA_MAX has no bound on the data bits it leaves
  wrong. After the forced release the DC estimate is wrong when the
  asperity ends, so `ta` can rise again, and the read can stay wrong to its
  end. No case covers it.
- A repacker overflow while the read gate is low (in a gap between
  fragments at ω below 1) drops interpolants without RATE_ERR. The next
  rise starts the fragment as after reset, so no data is lost, but the lane
  rule of the timing probe (interface datasheet, section 10.4) breaks across
  such a gap.
- A stall of the AXI4-Stream port may refuse at most 65,535 sectors in a row
  behind one stored sector (84 ms of 4,096-bit sectors at P = 8), because
  the output buffer counts them in 16 bits. A longer stall wraps the count
  and loses sectors. An assertion flags it, and no case reaches it.
- A window of the zero-phase start with no clean run of six sub-windows is
  measured again in a second window only where a second window of six
  sub-windows or more fits before SYNC_WIN_START. Otherwise it keeps the
  phase-only jump from its last clean sub-window or, with no clean run of
  two, the zero jump. In the floating-point model the phase-only jump slips
  16 of 288 reads at P = 8 and ±500 to ±1,000 ppm, and the zero jump slips
  nearly every read at ±1,000 ppm, because the tracking shifts cannot pull
  in the frequency (Riffle-RDC Timing Acquisition Note, sections 8.10 and
  8.11). This holds at the reset SYNC_WIN_START of 256 bits, so a read whose
  preamble asperities leave no clean run of six in the reset window is not
  protected at a frequency offset. At ω_nom the hang-up move takes a loop
  that closed near ±T/2 off that point, but only with 15P + 32 preamble bits
  after the window's last word, because the move is taken only within a span
  of 32/P + 1 words. With the reset 256-bit preamble, or a second window
  that ends late, no move lands on the preamble (Riffle-RDC Design Review
  Log, DR-31 and DR-32). A span that sees fewer than three hung words gives
  no move, so a loop can stay in the dead zone. Of 600 model reads each
  closed at phases from 0 to 0.9 T on a 520-bit preamble at 23.6 dB, 1 at
  P = 8 and none at P = 4 end in the dead zone on the target channel, and 1
  and 7 on the PW50/T = 2 channel, where one read at each P that closed near
  the bit centre was moved the wrong way and left 216 and 296 data bits more
  than 0.25 T off (Riffle-RDC Timing Acquisition Note, section 8.11). On
  copies of the timing unit bench outside the make targets, at 3.5 LSB of
  noise, 1 of 7 seeds at each P took no move. STATUS.LOCK stays set while the loop sits there, because the
  detector's sums are zero. An asperity inside the second window can leave
  it no clean run of two, and it then takes the zero jump, which slipped 19
  of 72 model reads at 23.6 dB and P = 8 against 6 for the first window
  alone (DR-28). While the loop stays open for a second window, the
  decision-directed gain loop runs from ACQ_TRACK on an unlocked preamble.
  Its effect was not measured, and the top-level cases end the second window
  at bit 400.
- The rst_format and reads kinds of the testbench wait 20,000 clocks after
  the waveform for the port to drain, so a refused backlog of more than
  about 22,500 beats fails such a case for the testbench's own reason. Their
  check that the lock opens at the end does not allow for a first
  descriptor that the open-read limit keeps in the FIFO, and the model
  cannot judge a spare rise while more than sixteen reads may be open. A
  probe outside the make targets found these, and no case row reaches
  them.
- The testbench's check that the sync mark is unique in its window assumes
  the first preamble bit at window bit -2 or later, but the mark check of
  `make test-targets` sees -3 at P = 8.
- The reset release is timed only in part. `make synth` bounds the release
  from each reset synchronizer to the port of every laid-out unit by the
  units' 30 % input budget, and checks recovery, removal, setup and hold on
  the reset loads of the shells, but before placement, with ideal clocks, no
  wire and one stand-in buffer for each unit and shell. The earliest release
  at a unit's port, which the unit layouts take to come at least 5 % of the
  period after the clock, and the wires and buffer tree of the top-level
  reset nets are timed in no run, because they need a layout of the whole
  block, which is not made. Before placement the release reaches the first
  port 36.3 ps after the clock at the fast corner (`make synth`), against
  the 125 ps that the units assume.
- Timing lock within 256 preamble bits is missed at 23.6 dB, with 73 and 65
  of 100 RTL reads at +1,000 and -1,000 ppm against 99 (`make test-targets`,
  lock_plus and lock_minus), 87 and 89 at P = 4 (`make test-targets-long`,
  lock_plus_p4 and lock_minus_p4), and 73 and 80 in the floating-point model
  (`make test-acq`). The frequency estimate from a 256-bit preamble has
  about 225 ppm RMS error at this SNR. `make test-lock-snr` was last run on
  a build with a four-lane LMS that was taken out again, where no SNR of
  24.5, 25 and 26 dB locked 99 of 100 reads at both offsets (at most 80).
- The BER target is missed. Over the 36 reads of `make ber-loss` the RTL
  reaches BER 1e-3 0.339 dB after the floating-point chain replayed on the
  same waveforms, 90 % interval 0.302 to 0.373 dB, against 0.25 dB. The
  loss table puts 0.184 dB on the LMS (one lane per word 0.075, leak 0.054,
  update start 0.043 and held taps 0.036 dB, less 0.024 dB for the error of
  the 8-bit y), 0.041 dB on the FIR's tap and output rounding and 0.073 dB
  on the detector. A four-lane LMS took the gap of an earlier design to
  0.224 dB but gave 2 bit errors at P = 4 in throughput_p4, so it was taken
  out again (Riffle-RDC Frontend and Equalizer Microarchitecture, section
  2.9).
  The `ber` line of `make test-targets` is xfail for as long as `make
  ber-loss` misses the target. On its 13 reads it gives 0.282 dB, 90 %
  interval 0.230 to 0.330 dB.
- The RTL's LLRs overstate their confidence at 23.6 dB. At most 20 % sit at
  31 (12.8 % measured), but the lowest magnitudes carry more errors than
  the datasheet's 1.28 nats per LSB implies (`make test-targets`, llr,
  xfail). The PDNP tables are trained on a record with less noise than the
  RTL's equalizer output, so the metric differences overstate the nats. On
  the SOVA model's own decisions the calibration holds (`make
  unit-sova-llr`, 11.0 % at 31, every checked bin within a factor of 1.55).
- The SNR measure of the loop normalization uses the coherent DFT total,
  which loses tone power to the frequency offset. At ω_nom 1.0012 and
  +1,000 ppm a traced scratch build read 52 to 54 even at 30 dB, below the
  first threshold of 56, so the SNR factor did not act in the +1,000 ppm
  target cases, and the floating-point model reads 48 to 57 there
  (Riffle-RDC Timing Recovery Unit, section 3.9). No make target repeats the
  trace.
- In `make unit-timing` at P = 8 the noisy hang-up run (3.5 LSB of noise,
  loop closed 0.3 T late) loses STATUS.LOCK near the end of its fragment and
  does not regain it (expected failure printed as XFAIL). The move and the
  hold error of 0.020 T pass. At this noise the lock metric of the data
  field passes its threshold on about a quarter of the seeds at P = 8, with
  the hang-up move of either rule, and the earlier move of the span leaves
  this seed's loss too late in the fragment to lock again.
- In `make unit-timing` at P = 4, the pull-in of a forced ±750 ppm preset
  error on a noiseless preamble holds 0.119 and 0.114 T with the reset
  normalization, and holds 0.071 and 0.067 T with the lane mask set and
  both factors off, against the 0.06 T of the loop's own shifts (expected
  failures printed as XFAIL).
- An asperity that the testbench places near TA_THRESH before preamble bit
  160 is refused by its model, which cannot predict whether `ta` rises, so
  no top-level case has an asperity early in the preamble. The reset ACQ_TA
  of 16 bits, which flags such an asperity, rests on the floating-point
  model (Riffle-RDC Timing Acquisition Note, section 8.8). Nine ta_sync
  seeds of the soak were refused the same way, and so were 20 of 200 layouts
  of a probe of data-field asperities of ±18 to ±29 LSB outside the make
  targets, mostly at TA_ASSERT 12, so those asperities near the threshold
  were not judged.
- A DC offset that appears in the data field so close to TA_THRESH that
  some of its words fall under it is not reloaded at TA_MAX, because the
  reload now needs a run of words all over the threshold, so `ta` recurs on
  it. No case covers it.
- At the reset SYNC_TOL of 2, 44 % of the reads that miss their mark match
  falsely inside the data and are misframed instead of timing out. Over all
  reads this is 4.4e-4 per read against 6.8e-4 at SYNC_TOL 1, from the RTL's
  errors at 24.0 dB (`make sync-mark`, before the soft output and the
  four-lane LMS). The cases that may miss their mark (`sync_either`) still
  program SYNC_TOL 1.
- A baseline drift of 3 LSB over 2,048 T with 3 LSB of DC gives 118 bit
  errors in a 32,768-bit sector at 30 dB (`make test-top`, wander_2k,
  xfail), because the frontend's DC loop is near its crossover at that
  period. The
  equalizer's DC trim fixed the same drift over 4,096 T. The trim's gain,
  share, limit and rest after an asperity are fixed values with no register.
- A drift of 6 LSB over 4,096 T, twice the drift for which the datasheet
  states no bit error, gives 3 to 7 bit errors in some reads at 30 dB:
  wander_6lsb (`make test-top`, xfail) has 5. Run once by hand on seeds
  7008 to 7017 with the case's arguments, 4 of the 10 reads had bit errors,
  and 3 of 10 on the RTL before the AGC_TARGET reset was mended. The case
  passed until the testbench wrote AGC_TARGET with the trained registers.
  That write holds the value that the case had before, but adds two APB
  accesses, so the waveform starts later after reset, and the gain of the
  read departs by 1 LSB at its word 117. What state carries the start time
  into the read was not traced.
- At P = 4 the reset TA_ASSERT of 4 words spans 16 bits, so runs in random
  data can raise `ta` on plain data. Firmware must program TA_ASSERT to 8 or
  more, or raise TA_THRESH, at P = 4. The 64-sector case at P = 4 runs with
  TA_THRESH 24.
- The preamble gain loop does not finish in 256 bits from a GAIN_INIT 30 %
  below the trained gain: at bit 256 it is 10.8 to 11.2 % low, and at bit
  448 still 7.5 to 8.0 % low (agc_low cases of `make test-top`, which print
  both gains). The datasheet states no bound for that case.
- LMS_MU must be 10 or more in closed loop. At 9 the main_32k scenario
  showed 2 bit errors in a run of `make test-top` with `+lms_mu=9` added,
  which no case row repeats.
- In reads whose mark may be found or missed (the lock and jitter cases),
  the scoreboard ties each sector to the candidate fragment whose written
  bits it matches best, so a sector framed from the wrong one of two such
  fragments would not be caught there. The cases with a certain mark
  outcome check the order strictly. The scoreboard does not predict a false
  mark found after a slip, and after a preamble asperity about the first
  2,500 bits of each data field are not sign-checked.
- The frontend-to-timing latency is 26 clocks against a budget of 8, because
  of the zero-phase start's 16-word delay line. The end-to-end latency stays
  within its budget.
- The zero-phase start's solve (`rfl_tim_lsq`) splits one product into two
  13 x 6 products, forms n·Σy² as a 6 x 14 product and uses 32-bit adds,
  past the one-stage rule of a 10 x 10 multiply or two 16-bit adds.
- The block is over its area budget. It synthesizes to 620,036 cells against
  530,646 (+16.8 %), and the frontend (+12.2 %), the timing unit (+64.1 %),
  the output buffer (+92.8 %), the register block (+34.2 %) and the
  sequencer (+24.8 %) are more than 10 % over their budgets (`make synth`),
  each with its reason in its note. The frontend grew by its restore and the
  run tracking of `hold`. The timing unit grew by the loop normalization,
  the zero-phase start's clean-set fit, the detector's tie rule and lane
  mask, and the hang-up move. The output buffer grew by the sixteen read-end
  records and the fifteen spill entries of its sector queue, which keep
  every read end, length and TRUNCATED flag through a stall of up to sixteen
  waiting reads. The register block grew by the configuration registers
  added since the budget was set and by the descriptor FIFO's one-clock
  flush, and the sequencer by its captured configuration.
- The output buffer is not signed off. `make pnr UNIT=rfl_outbuf` fails its
  hold check at the BC corner by 22.4 ps at `axis_req_o[46]`, an output
  straight from a flop, so the output buffer is not signed off. Its port
  clocks carry the latency of its own tree (164 ps early, 408 ps late), and
  the late figure, that of the WC corner, also sets the output hold
  requirement at BC, where the unit's tree is only 178 to 237 ps. Hold
  repair left the path as it was with no margin (-25.4 ps at `stat_o[2]`)
  and with a 40 ps margin, the two runs made (Riffle-RDC Synthesis and
  Layout, section 4.3). Every other unit listed in the results passes. The
  framer, the timing sub-filters, the Horner stages, the NCO and the other
  units without a note of this release were laid out in earlier runs, from
  RTL that has not changed since. The whole block, the equalizer and timing
  shells, the SOVA wrapper and the four-lane equalizer shell were not laid
  out, and the whole block is beyond the build machine's memory. Only the
  framer, the sequencer and the output buffer have their clock-tree latency
  in the table of port clocks. Hold repair still adds 2,225 buffers at the
  SOVA engine's inputs, whose run with its latency was not made.
- The gate-level runs are partial. The timing, gain and sync-mark probes
  bind to RTL module names and are left out of `make gls-top`, and `make
  gls-test` keeps the timing unit and the SOVA as RTL, so no case that needs
  those probes has run on gates, and only main_4k has. Verilator runs use
  the project's own models of the sequential cells
  (`dv/gls/rfl_gls_seq_cells.sv`). No run used delays (SDF) or a routed
  netlist.
- The reset of one FIFO side asserting inside the running side's setup
  window (review finding DR-17) is covered only in part. The edge cases
  sweep the reset over ten clock offsets around a pop, and a zero-delay
  simulation cannot show a setup violation.
- The macro libraries are read once, so the fast corner times the macros
  with their one NLDM view.
- The output buffer takes 9 fakeram7_2048x39 macros at P = 8 to hold two
  sectors of 40,960 bits.
- The formal proof of the whole output buffer is bounded at depth 15. A
  one-beat sector can take the flags of a later sector, which is outside the
  specified sector range (at least 512 beats) and is not reachable in use.
- Row m33 of the mutant table survives and is waived with its reason in the
  table.
