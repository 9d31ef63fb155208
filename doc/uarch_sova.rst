==============================================
Riffle-RDC SOVA Detector Microarchitecture
==============================================

1. Design
=========

``rfl_sova`` detects P bits per clock with N_E identical engines. Each engine
runs a 16-state pattern-dependent noise-predictive soft-output Viterbi
algorithm over one overlapped window at a time, one trellis step per clock.
Consecutive blocks of B bits go to consecutive engines in round robin. A
dispatcher writes the sample stream into a shared ring, from which every
engine reads its window through two small prefetch banks. A collector gathers
the engines' LLRs in block order and delivers one word of P LLRs per clock. The
sideband of each word travels beside the engines in an order-matched FIFO.

Every register behind the input stage is clocked by a tick clock, which is
the channel clock gated by the registered ``valid_i``. The whole schedule is
therefore fixed in input words, and a bubble at the input stops the detector
for one clock and reappears at the output.

.. code-block:: text

   y_i ──► input ──► dispatcher ──► sample ring ──┬──► engine 0 ───┐
   side_i  register     │  starts, slots          ├──► engine 1 ───┤
                        │                         │      ...       ├──► collector ──► llr_o
                        │                         └──► engine N-1 ─┘        │
                        └────────────► sideband FIFO ──────────────────────┴──► side_o

The build quantities follow from ``rfl_cfg_t``, as listed in the following
table.

==========  =======================  ===========  ========================================
Symbol      Definition               Default      Meaning
==========  =======================  ===========  ========================================
P           ``lanes``                8            samples and LLRs per word
D           ``sova_depth``           32           survivor depth, 16 to 64 in steps of 16
U           D/2                      16           reliability update depth
A           ``sova_warmup``          16           warm-up bits ahead of a block
B           ``sova_block``           128          core bits of a block
W           A + B + D + U            192          window length in steps
N_E         ceil(P·W/B)              12           engines
T_W         N_E·B/P                  192          clocks between two windows of one engine
M           ceil(W/(2P))             12           ring entries read per window
==========  =======================  ===========  ========================================

2. Ports
========

The ports of ``rfl_sova`` are listed below. All are in the ``clk_i`` domain.

===========  =====  ================================  ============================================
Port         Dir    Type                              Description
===========  =====  ================================  ============================================
``clk_i``    in     logic                             channel clock
``rst_ni``   in     logic                             asynchronous reset, active low
``valid_i``  in     logic                             word valid, continuous except bubbles
``y_i``      in     logic [P-1:0][7:0]                equalizer output, signed, lane 0 earliest
``side_i``   in     ``rfl_side_t``                    sideband of the word
``cfg_i``    in     ``rfl_run_cfg_t``                 run configuration, tables of section 3
``valid_o``  out    logic                             LLR word valid
``llr_o``    out    logic [P-1:0][5:0]                LLRs, signed, lane 0 earliest
``side_o``   out    ``rfl_side_t``                    sideband of the same word
===========  =====  ================================  ============================================

The detector reads PDNP_PRED, PDNP_WEIGHT, BRANCH_M, LLR_SCALE and REL_SHIFT
from ``cfg_i`` and ignores the other fields. Every word in gives exactly one word
out, in order, with its own sideband.

3. Detection algorithm
======================

This section defines the output bit for bit. All widths and rounding rules
are part of the definition.

3.1 Trellis
-----------

Bits are b in {0, 1} and the written level is a = 2b - 1. The state before bit
k is s = {b_(k-1), b_(k-2), b_(k-3), b_(k-4)} with b_(k-1) as its most
significant bit. The branch that adds bit k is t = {b_k, s}, a 5-bit number
with b_k as its most significant bit. It leads to the state s' = t >> 1 and
belongs to the pattern class c = t >> 2 = {b_k, b_(k-1), b_(k-2)}. The two
branches into a state s' are t0 = 2s' and t1 = 2s' + 1, which leave the states
p0 = t0 mod 16 and p1 = t1 mod 16 and differ only in b_(k-4).

3.2 Samples, blocks and windows
-------------------------------

The detector numbers its samples y_x from the first valid word after reset.
Lane l of word n is sample x = nP + l. A sample with x below 0 is taken as 0.

Block k (k = 0, 1, 2, ...) holds the core bits x = kB to kB + B - 1. Its
window starts at s_k = kB - A and has W steps. Step i (0 to W - 1) processes
bit x = s_k + i. The windows of consecutive blocks overlap by W - B bits, and
every window is processed from scratch with the state described in
section 3.8.

3.3 Branch metrics
------------------

Step i uses y_x, y_(x-1) and y_(x-2) of the stream, so the predictor history
at a window start is the two samples ahead of the window (0 ahead of the
first word). For each class c, with P1_c and P2_c of PDNP_PRED[c] (signed,
1.6) and WSHIFT_c, WADD_c and BIAS_c of PDNP_WEIGHT[c]:

.. code-block:: text

   pred_c = (P1_c * y_(x-1) + P2_c * y_(x-2) + 32) >>> 6      arithmetic shift, rounds down
   z_c    = y_x - pred_c

For each branch t of class c, with the signed branch constant M_t = BRANCH_M[t]:

.. code-block:: text

   d_t  = z_c - M_t
   q_t  = min(|d_t|, 63)
   s_t  = q_t * q_t
   BM_t = min(255, (s_t >> WSHIFT_c) + (WADD_c ? s_t >> (WSHIFT_c + 1) : 0) + BIAS_c)

All intermediate values are exact integers. BIAS is unsigned.

3.4 Add-compare-select
----------------------

Path metrics are 12 bits wide and wrap modulo 4096. All 16 path metrics are 0
before step 0 of every window. At step i, for each state s':

.. code-block:: text

   M0 = (PM[p0] + BM_t0) mod 4096
   M1 = (PM[p1] + BM_t1) mod 4096
   e  = (M1 - M0) mod 4096
   dec_i[s']   = 1 if e >= 2048, else 0
   PM'[s']     = M1 if dec_i[s'] = 1, else M0
   g           = e if dec_i[s'] = 0, else 4096 - e
   delta_i[s'] = min(127, g >> REL_SHIFT)

Under the invariant of section 6 this equals the unwrapped computation, so a
model may use unbounded integers. There t1 wins only when its metric is
strictly smaller, and delta is the absolute metric difference shifted right
by REL_SHIFT and saturated to 127 (RelMax, 7 bits).

3.5 Survivors and the maximum-likelihood path
---------------------------------------------

Each state keeps a survivor register R[s'] of D - 2 bits by register
exchange. With the predecessor p = 2(s' mod 8) + dec_i[s'], step i sets

.. code-block:: text

   R'[s'] = ((R[p] << 1) | dec_i[s']) mod 2^(D-2)

Bit 0 of R'[s'] is b_(x-4) of the survivor of s' and bit n is b_(x-4-n).

The best state beta_i after step i is the state with the smallest PM'
(modulo comparison as in section 3.4, the lower index on a tie). At step i,
the detector reads r = R'[beta_(i-1)], the register after step i of the state
that was best after step i - 1, and takes from it the state and the bit at
the survivor depth:

.. code-block:: text

   m_i = 8*r[D-7] + 4*r[D-6] + 2*r[D-5] + r[D-4]      maximum-likelihood state
   h_i = r[D-3]                                       its decision bit

m_i is the state reached after the delayed step j = i - D + 3 on the
maximum-likelihood path, and h_i = dec_j[m_i] is that path's bit
b_(s_k + j - 4).

3.6 Reliability update
----------------------

The update runs D - 3 steps behind the ACS. A second register exchange keeps a
competitor register C[s'] of U - 1 bits per state, driven by the delayed
decisions:

.. code-block:: text

   C'[s'] = ((C[p] << 1) | dec_j[s']) mod 2^(U-1),   p = 2(s' mod 8) + dec_j[s']

The reliability vector rho[0..U-1] (7 bits each) and the hard-decision vector
eta[0..U-1] follow the maximum-likelihood path. At step i, with j = i - D + 3,
m = m_i and the competitor registers before this step's update:

.. code-block:: text

   diff  = C[2(m mod 8)] XOR C[2(m mod 8) + 1]
   delta = delta_j[m]
   rho'[0] = delta                     eta'[0] = h_i
   rho'[n] = min(rho[n-1], delta) if bit n-1 of diff is 1, else rho[n-1]
   eta'[n] = eta[n-1]                  for n = 1 to U - 1

Entry n of rho' and eta' belongs to window offset j - 4 - n. The two paths into
m differ in their oldest state bit, so entry 0 always takes delta. The entry
leaving the vector, n = U - 1, is final after this step and belongs to window
offset w = i - D - U, that is bit s_k + i - D - U. A bit's LLR is thus final
D + U steps after the bit.

3.7 LLR
-------

With rel = rho'[U-1], eta = eta'[U-1] and LLR_SCALE as unsigned 2.2:

.. code-block:: text

   magnitude = max(1, min(31, (LLR_SCALE * rel + 2) >> 2))
   LLR       = -magnitude if eta = 1, else +magnitude

The product is rounded half up. The detector never emits 0, which is
reserved for erasure, so a bit with rel = 0 (every metric difference on its
competitors below 2^REL_SHIFT) leaves with magnitude 1. Because the shift and
the clamp are monotone, taking the minimum of rel along the path gives the
same result as shifting and clamping the minimum of the unshifted
differences.

Block k outputs the LLRs of window offsets w = A to A + B - 1, made final at
steps i = A + D + U to W - 1. The tail of every window ends exactly with its
last core bit.

3.8 Window start
----------------

Only the path metrics are set at a window start. The registers R and C, the
vectors rho and eta, beta_(-1) and the delayed dec and delta of steps j below 0
keep whatever the engine last held. They influence only entries of bits ahead
of the window start, which never reach the output, so a model may start them
at any value.

3.9 Reference procedure
-----------------------

The procedure below restates sections 3.3 to 3.7 for one block.

.. code-block:: text

   s = k*B - A
   PM = [0]*16
   for i in 0 .. W-1:
       x  = s + i
       BM = branch_metrics(y[x], y[x-1], y[x-2])               # 3.3
       for sp in 0 .. 15:                                      # 3.4, 3.5
           p0, p1 = 2*(sp % 8), 2*(sp % 8) + 1
           M0, M1 = PM[p0] + BM[2*sp], PM[p1] + BM[2*sp+1]
           dec[i][sp]   = 1 if M1 < M0 else 0
           PMn[sp]      = min(M0, M1)
           delta[i][sp] = min(127, abs(M1 - M0) >> REL_SHIFT)
           Rn[sp] = ((R[p0 + dec[i][sp]] << 1) | dec[i][sp]) % 2**(D-2)
       PM, R = PMn, Rn
       r = R[beta_prev]                                        # 3.5
       m = 8*bit(r, D-7) + 4*bit(r, D-6) + 2*bit(r, D-5) + bit(r, D-4)
       h = bit(r, D-3)
       beta_prev = argmin(PM)                                  # lowest index on a tie
       j = i - D + 3
       diff  = C[2*(m % 8)] ^ C[2*(m % 8) + 1]                 # 3.6
       d     = delta[j][m]                                 # any value for j < 0
       rho, eta = [d] + [min(rho[n-1], d) if bit(diff, n-1) else rho[n-1]
                         for n in 1 .. U-1], [h] + eta[0 .. U-2]
       C = [((C[2*(sp % 8) + dec[j][sp]] << 1) | dec[j][sp]) % 2**(U-1)
            for sp in 0 .. 15]
       w = i - D - U
       if A <= w < A + B:
           output LLR of bit s + w from rho[U-1], eta[U-1]     # 3.7

3.10 Reliability scale
----------------------

The training programs the PDNP tables for a metric of 20 units per nat. The
weight of class c stands for K/sigma_c^2 and BIAS_c for
K ln(sigma_c^2/sigma_min^2), with K = 10 and sigma_c^2 the residual variance
of the class, so that a path metric is 2K times the Gaussian negative
log-likelihood in nats. A branch on the true path then stays below 255 out to
about five sigma. The training programs a weight of at most 1.0, although
the format holds 1.5, so a class with a variance below K (10 LSB^2) gets fewer
units per nat than stated, and its LLRs come out too small. The reason is the
clip of the branch metric, given in section 5.2.

One LLR LSB stands for 2^REL_SHIFT / (5 LLR_SCALE) nats, with LLR_SCALE taken
as its 4-bit code. At the reset values REL_SHIFT = 5 and LLR_SCALE = 5 (1.25)
this is 1.28 nats per LSB, and 31 stands for 39.7 nats. Because one step of
rel is 1.6 nats at this setting, the magnitudes 2, 7, 12, 17, 22 and 27 do
not occur.

The reset values were chosen on the model of section 3 at 23.6 dB (``make
unit-sova-llr``: the trained channel of the reference testbench, 1,999,360
bits in 10 records, hard-decision BER 1.05e-3). An error probability of
1 / (1 + exp(1.28 \|LLR|)) is implied by each magnitude. The following table
gives the measured and the implied error counts.

=======  =========  =======  ========  =========
\|LLR|   Bits       Share    Errors    Implied
=======  =========  =======  ========  =========
1        7,971      0.40 %   1,676     1,734.1
3        7,801      0.39 %   254       164.1
4        13,135     0.66 %   92        78.0
5        21,455     1.07 %   40        35.6
6        32,481     1.62 %   17        15.0
8        48,222     2.41 %   8         1.7
9        68,101     3.41 %   7         0.7
10-30    1,580,101  79.03 %  0         0.3
31       220,093    11.01 %  0         0.0
=======  =========  =======  ========  =========

At most 20 % of the LLRs may sit at 31, and every magnitude with at least 20
implied errors must lie within a factor of 2 of them. Both hold, with 11.0 %
at 31 and a worst factor of 1.55 (magnitude 3). Note that the magnitudes 8
and 9 carry 5 to 10 times the implied errors. The SOVA is overconfident
there, because the update sees only competitors that merge within U bits,
but these bins hold too few errors to count.

On the RTL the scale is less accurate. In the ten ber-loss cases at 24.0 dB
(4,915,200 bits, the LLR report of ``make ber-loss``), 14.4 % of the LLRs
sit at 31, but the magnitudes 3 and 4 carry 2.0 and 2.6 times the implied
errors (727 against 357, and 411 against 159). The detector input of the
RTL, behind the adaptive equalizer and the DC trim, is noisier than the
record the tables were trained on, so its metric differences overstate the
nats. A line through the origin over the magnitudes below 31 gives 0.86
nats per LSB against the stated 1.28. The llr line of ``make
test-targets`` finds the same on the present RTL, on the 655,360 data bits
of llr_236 at 23.6 dB. There 12.8 % of the LLRs sit at 31, but the magnitudes
3 and 4 carry 2.3 and 2.7 times the implied errors, so the llr line is marked
xfail.

4. Microarchitecture
====================

4.1 Tick clock
--------------

``valid_i``, ``y_i`` and ``side_i`` are registered on the channel clock. The
registered valid enables the tick clock through ``rfl_clock_gate``. Tick n is
the tick-clock edge at which input word n enters the detector. All times in
this section are tick numbers. The tick clock also runs while ``rst_ni`` is
low, so the asynchronous reset of the tick domain is seen in simulation even
when it is held from time zero. The output register is clocked by the tick
clock, and ``valid_o`` is a channel-clock register set in the clock after
each tick once the first word is due.

4.2 Dispatcher and sample ring
------------------------------

The sample ring is one ``rfl_rf_ram`` of 128 entries, each holding two words
(2P samples). Entry e holds words 2e and 2e + 1 and is written at tick 2e + 1.
The ring has one read port. Engine e owns the read slot at the ticks that
are congruent to e + 1 modulo 2P, so N_E may not exceed 2P, which holds for
every build.

At tick S_k = kB/P, the first word of block k, the dispatcher starts engine
k mod N_E. It passes the ring entry (kB - A)/(2P) of the window start, the
collector word address kB/P (modulo 128), the write slot k mod P and a flag
for block 0. It also keeps the last two samples of the word ahead of each
window (the predictor history) for two blocks and presents them at the
window's first step.

4.3 Engine schedule
-------------------

An engine works through a window in three overlapping parts: it fetches ring
entries, it steps the trellis, and it writes LLR words. The times for block
k, with e = k mod N_E, are given in the following table.

========================================  ========================================
Event                                     Tick
========================================  ========================================
engine started                            S_k
ring entry m read (m = 0 to M - 1)        S_k + 1 + e + 2Pm
step i registered in the engine           S_k + 2P + 2 + i
path metrics after step i                 S_k + 2P + 9 + i
LLR of core bit c registered              S_k + W - B + 2P + 13 + c
LLR word w written to the collector       S_k + W - B + 3P + 13 + wP + (k mod P)
========================================  ========================================

The next window of the same engine starts at S_k + T_W. At D = 32 and D = 64
with P = 8, and at D = 32 with P = 4, T_W equals W and the engine steps from
the last step of one window into the first step of the next with no idle
clock. The fetches of the next window and the pipeline tail of the previous
one overlap. Fetched entries alternate between the two banks, each loaded
through its own clock gate, and the step counter selects the sample from the
bank of its current entry.

Samples of block 0 ahead of bit 0 are forced to 0 in the engine, since their
ring entries were never written.

4.4 Engine pipeline
-------------------

One step passes the pipeline stages below, one stage per tick. Stage 4 does
the work of one multiply of nine partial products, stage 6 one 6 x 6 square with
a select, stage 8 one ACS, and every other stage at most two adds of up to 16
bits with their selects.

=====  =========================================================================
Stage  Registered result
=====  =========================================================================
1      y_x, y_(x-1), y_(x-2)
2      the three samples, delayed
3      the three samples, delayed
4      z_c for the eight classes, saturated to 9 bits
5      q_t
6      s_t >> WSHIFT_c in 8 bits, and a flag for any higher bit
7      BM_t
8      PM, dec and the metric distance g (ACS)
9      survivor registers R, first two levels of the best-state tree, delta
       (g shifted and clamped) written to the delay RAM
10     beta, m and h, delayed dec and delta read from the delay RAM
11     competitor registers C, rho and eta
12     LLR, gathered into the word of P LLRs
=====  =========================================================================

Stage 4 computes the class error in one sum as

.. code-block:: text

   z_c = (64 y_x + 31 - P1_c·y_(x-1) - P2_c·y_(x-2)) >>> 6

which equals y_x - pred_c. The product terms are formed from the bit pairs of
y_(x-1) and y_(x-2). Each pair selects 0, P1_c, P2_c or P1_c + P2_c. The sign
pair carries the weight -128 and enters as selected, and the seven other pairs
are negated as their inverse plus one. Every term is added in offset binary
(sign bit inverted), so no sign extension reaches the adder tree, and the ones,
the offsets and the rounding constant are gathered into one constant. The pair
sums and the offset-binary tables are formed once for all engines, and each
negated pair is inverted after its selection.

The saturation of the branch metric at 255 makes most upper bits irrelevant,
and the datapath is narrowed as follows. With abs(BRANCH_M) at most 128, a class
error beyond the range -256 to 255 clips every q_t of the class to 63, so z_c
is saturated to 9 bits and d_t needs 10. The magnitude is taken as the ones'
complement of d_t plus its sign, and the clip to 63 is decided on the ones'
complement. Any bit of s_t >> WSHIFT_c at or above 256 saturates BM_t, so only
its low 8 bits and an overflow flag are kept. The WADD term is the kept value
shifted right by one, since s_t >> (WSHIFT_c + 1) equals (s_t >> WSHIFT_c) >> 1.

The shift by REL_SHIFT and the clamp to 127 act on the registered distance g
on its way into the delay RAM, so they stay out of the metric loop of stage 8.
The delay RAM of each engine holds dec and delta of the last D - 2 steps
(128 bits per step). It is written at every tick at the tick count and read
D - 2 ticks behind it, both modulo the RAM depth. The dispatcher keeps a
separate pair of address counters for each engine. A single tick bit that
drives the address pins of all N_E delay RAMs and also the ring read slots
takes 2,460 ps before placement at the slow corner, which leaves the ring read
address 1,178 ps short of the clock. Each counter steps from its own value,
so synthesis cannot merge the copies, and assertion ``a_delay_addr`` checks
every copy against the tick. With the copies, the worst SOVA path before
placement lies in the branch metrics, with the slack given in Riffle-RDC
Synthesis and Layout, section 3 (``make synth``).

4.5 Collector
-------------

Each engine gathers P consecutive LLRs of its block into a word, holds it in a
clock-gated register and writes it into the collector RAM (128 words of P
LLRs) at its slot, the tick in which the engine's word count modulo P equals
k mod P. The P engines that are writing core LLRs at any time belong to P
consecutive blocks, so they never meet on the single write port. Word n is
written at address n mod 128 and read at tick n + L_r with

.. code-block:: text

   L_r = W - B/P + 3P + 14

At most B - B/P + 1 words are in flight, below the 128 entries of the RAM.
The output register takes word n at tick n + L_r + 1.

4.6 Sideband FIFO
-----------------

The FIFO pushes the sideband of every word and pops one at every collector
read, so each sideband leaves with the LLRs of its own word. Eight sidebands
share one 64-bit entry of an ``rfl_rf_ram``. A sideband can be popped once its
entry is complete, which the read delay of L_r ticks always allows.

4.7 Storage
-----------

The storage of the detector is listed below. Each ``rfl_rf_ram`` is a row
of ASAP7 register-file macros tiled in width, with the project's own
simulation models of the macros.

======================  =========  ==============================  =========================
Storage                 Instances  Depth x width                   Macros at the default
======================  =========  ==============================  =========================
sample ring             1          128 x 16P                       2 x fakeregfile_128x64
delay RAM               N_E        2^ceil(log2(D-1)) x 128         3 x fakeregfile_32x46 each
collector               1          128 x 6P                        1 x fakeregfile_128x64
sideband FIFO           1          32 x 64, 64 x 64 at P=8, D=64   2 x fakeregfile_32x46
prefetch banks          2 N_E      16P bits, clock-gated
LLR word hold           N_E        6P bits, clock-gated
======================  =========  ==============================  =========================

5. Performance
==============

For a continuous input the detector delivers one word every clock with no
bubble. The latency, counted from the clock edge that samples ``valid_i`` to
the edge that samples ``valid_o``, is L_r + 3 clocks. It is listed per build
in the following table against the limit W + B/P + 16. Each bubble at the
input delays the words behind it by one clock.

====  ====  ====  ====  ====  =======  =====
P     D     W     N_E   T_W   Latency  Limit
====  ====  ====  ====  ====  =======  =====
8     16    168   11    176   193      200
8     32    192   12    192   217      224
8     48    216   14    224   241      248
8     64    240   15    240   265      272
4     16    168   6     192   165      216
4     32    192   6     192   189      240
4     48    216   7     224   213      264
4     64    240   8     256   237      288
====  ====  ====  ====  ====  =======  =====

The detector's cells in ``make synth`` at the default build, against its
budget, are given in Riffle-RDC Synthesis and Layout, section 3. It holds 41
register-file macros. The main items are given in the following table.
Their counts were taken before the reliability grew from 5 to 7 bits, which
widens the delay RAM word from 96 to 128 bits (no more macros), adds a
shifter and widens 16 registers from 5 to 12 bits in every engine.

============================  =========  ===========
Item                          Instances  Cells each
============================  =========  ===========
branch metrics                N_E        16.6k
ACS                           N_E        5.7k
register exchange, rho, eta   N_E        5.0k
============================  =========  ===========

One engine and the three shared parts were also laid out alone with ``make
pnr``. Their cells and slacks, and the RTL that each was laid out from, are
given in Riffle-RDC Synthesis and Layout, section 4.3.

5.1 Detection loss
------------------

The detector was compared with the floating-point PDNP Viterbi detector of
the BER model on identical equalized samples, so the timing loop and the
adaptive equalizer play no part. ``make ber-detector`` generates the records
of the floating-point chain (ideal timing, DC and gain, floating-point MMSE
FIR of 12 taps, PW50/T of 2, amplitude 16 LSB, AGC_TARGET 512, target
(8, 16, 8)), five records of 400,000 bits per SNR point from 22.5 to 25.0 dB.
Each detector in the table below adds one quantization of the design to
those above it, and the last one is the bit-exact model of section 3 with the
tables of the training script. The loss is the SNR that the floating-point
detector needs less for the same BER, averaged over the six points.

=====================================================  =========  ===========
Detector                                               Loss       BER 1e-3 at
=====================================================  =========  ===========
floating-point detector on floating-point y            0          23.66 dB
y rounded half up and saturated to 8 bits              0.027 dB   23.68 dB
P1 and P2 rounded to signed 1.6                        0.025 dB   23.68 dB
integer prediction and rounded BRANCH_M                0.053 dB   23.70 dB
shift-add weights, unrounded bias                      0.068 dB   23.72 dB
integer BIAS and shifted squares                       0.069 dB   23.72 dB
q at 63 and BM at 255                                  0.068 dB   23.72 dB
SOVA with D = 32 in windows of 2,048 bits              0.068 dB   23.72 dB
SOVA with D = 32 in windows of B = 128 and A = 16      0.068 dB   23.72 dB
=====================================================  =========  ===========

The detector is 0.07 dB behind the floating-point detector. About 0.03 dB
comes from the 8-bit samples, 0.03 dB from the integer prediction and the
rounding of BRANCH_M, and 0.015 dB from the shift-add weights. The windows, the
survivor depth and the saturation of the branch metric decide the same bits
as a long Viterbi detector on the same metrics.

The shift-add weights are spaced by factors of 1.5 and 4/3, while the eight
class variances at the operating point differ by a factor of about 1.3 in
all. The training now fixes K at 10 (section 3.10). Before, it searched K
within one octave for the value whose rounded weights kept the ratios
between the classes best, and before that it took 1.5 times the smallest
variance, with which classes whose variances differed by 10 % could get
weights 1.5 apart. The hard-decision errors of the three sets of tables on
the same records (``make ber-detector``, 1,957,740 bits per point) are given
below. Over the six points the loss was 0.122 dB with the earliest tables,
0.083 dB with the searched K and is 0.068 dB with K fixed at 10.

=======  ==============  ==============  ==============  ==============
SNR      Floating point  Earlier tables  Searched K      K = 10
=======  ==============  ==============  ==============  ==============
23.5 dB  2,400           2,625           2,586           2,560
24.0 dB  1,276           1,512           1,427           1,410
=======  ==============  ==============  ==============  ==============

When the equalizer taps are rounded to 2.8 and applied to the 8-bit frontend
output, as the training script programs them, the loss is 0.111 dB. That
share belongs to the frontend and the equalizer. The adaptation of the taps
was not part of this run.

5.2 Metric clip at high SNR
---------------------------

The competing path of an adjacent-bit error (a swapped pair of bits) differs
from the true path by 16 LSB on its first two branches at the target
(8, 16, 8), and by less on the branches behind them once the predictor is
applied. With a weight of 1.5 the branch metric reaches its clip of 255 at a
branch error of 13 LSB, so that event loses part of its distance even without
noise. From about 25.5 dB on the class variances fall below 8.2 LSB^2, where
K/sigma_c^2 rounds to 1.5. The noiseless distance of the event over 258
swapped pairs of random data, computed with the predictors of the training at
30 dB, is given in the following table.

========  ==============  ============  =============
Weight    Unclipped       Clipped       Loss
========  ==============  ============  =============
1.5       650 LSB^2       568 LSB^2     12.6 %
1.0       651 LSB^2       648 LSB^2     0.4 %
========  ==============  ============  =============

Top-level runs at 30 dB (case dibit_30db) swapped bit pairs with LLRs of
magnitude 1, where the floating-point detector on the same equalizer output
decides correctly. In dibit_30db the competing path has a branch error of
-17 LSB, which the clip takes from 433 down to 255, and it wins by 5 units.
The model of section 3 reproduces every LLR of the RTL on the recorded
detector input, and with the clip removed or with a weight of 1.0 it decides
the pair correctly. The training therefore caps the weight at 1.0, and the
tables below about 25.5 dB are unchanged.

6. Assertions
=============

The assertions below are compiled unless ``SYNTHESIS`` is defined.

===========================  ============  ==================================================
Assertion                    Module        Property
===========================  ============  ==================================================
``a_error_exact``            bm            z_c equals y_x - pred_c in plain integers,
                                           saturated to 9 bits
``a_pm_spread``              acs           max PM - min PM of the unwrapped shadow below
                                           2^11 - 255 after every step
``a_pm_shadow``              acs           PM equals the shadow modulo 4096
``a_dec_shadow``             acs           modulo decision equals the unwrapped decision
``a_distance_shadow``        acs           distance g equals the unwrapped absolute
                                           metric difference
``a_start_idle``             engine        a start finds no fetch outstanding
``a_bank_free``              engine        no ring entry loaded into the bank being read
``a_step_in_window``         engine        a window's first step follows the previous one's
                                           last step or an idle engine
``a_one_fetch``              dispatch      at most one ring read per tick
``a_fetch_in_slot``          dispatch      every ring read in its engine's slot
``a_delay_addr``             dispatch      every engine's delay RAM addresses equal the
                                           tick and the tick minus D - 2
``a_one_writer``             collect       at most one collector write per tick
``a_written_once``           collect       every word written once before it is read
``a_no_underflow``           side_fifo     no pop before the sideband's entry is complete
``a_no_overflow``            side_fifo     no push into a full FIFO
``a_no_read_during_write``   rf_ram        no read of the address written in the same tick,
                                           outside the driver's reset (always on for the
                                           survivor delay RAM)
``a_output_known``           sova          no unknown LLR on a valid word
``a_no_zero_llr``            sova          no LLR of 0 on a valid word
===========================  ============  ==================================================

7. Verification
===============

The unit testbench (``make unit-sova``) builds the detector at P = 8 with
D = 16, 32, 48 and 64 and at P = 4 with D = 16 and 64. Each build runs 1,200
noiseless words, 1,200 words with Gaussian noise of 2 LSB and 800 noisy words
with 5 % input bubbles, from random bits through the reset target and the
reset tables. It checks that every LLR is non-zero and carries the written bit
in its sign, that each word keeps its own sideband, that the output has no
bubble while the input is continuous and that the latency stays within the
limit of section 5. The assertions of section 6 are on.

The testbench does not check LLR magnitudes. They are left to the bit-exact
model of section 3.

The reference testbench (``make unit-sova-ref``) compares every LLR with the
model of section 3 at P = 8 with D = 16, 32 and 64 and at P = 4 with D = 32.
LLR_SCALE and REL_SHIFT are random wherever the tables are, and one stream
holds at least 20 % reliabilities of 0, that is metric differences below
2^REL_SHIFT. The model is also run over every stream in pieces of four
blocks, each piece with the block ahead of it for its warm-up and predictor
history, and must give the same LLRs as the design. The loss table of the
BER model runs the model in the same way. ``make unit-sova-llr`` checks the
reliability scale of section 3.10 against its limits.
