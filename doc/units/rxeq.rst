Receive equalizer
=================

``abt_rxeq`` holds four identical equalizer pairs. Each pair is a 32-tap FFE
with decimated LMS, followed by a 24-tap training DFE with a two-level slicer
and, once the partner precodes, by the receiver modulo and a PAM16 slicer. The
whole pair is one pipeline that advances by one stage per symbol, in cycles
with ``eq_valid_i``. The pipeline clock of each pair is gated by that strobe,
so the same logic serves 5G and 2.5G and every latency below is a whole number
of symbols.

Datapath
--------

The FFE computes ``y(n) = 4 sum_(k=0..31) c_k x(n-k)`` on the AGC output.
The input ``x`` is a quarter of the level, so a signal of up to 128 levels fits
the s5.11 range of ``eq_i``. On the 100 m reference channel at 5G the precoded
data can peak near 31 in ``eq_i`` units at the held gain, beyond the 16 of
s4.11 (converter note, Equalizer input range). The main cursor is tap 10 (``FFE_MAIN``):
after initialization ``c_10 = 1.0`` and every other tap is zero, so ``y(n)``
decides the symbol whose main sample is ``x(n-10)``. Ten taps reach ahead of
the main cursor (see Main tap position). Two products and their
sum form one carry-save tree, then a four-input adder stage and a four-input
adder with rounding give ``y``.

In training the DFE subtracts the post-cursor ISI of the past PAM2 decisions
``a`` (-9 or +9):

``z(n) = y(n) - sum_(k=1..24) b_k a(n-k)``

The products with a decision are shift-adds (``9b = 8b + b``). Taps 3 to 24
are summed in transposed form two symbols ahead, tap 2 one symbol ahead, and
tap 1 is speculative: both candidates ``y - 9b_1 - ...`` and ``y + 9b_1 - ...``
are registered, and the previous decision selects one. The loop through the
decision is therefore a 2:1 mux and a sign bit. Each register of the
transposed sum is as wide as its own terms need at 72 levels a term, from
s7.10 for tap 24 alone to s11.10 for the sums of 15 taps or more.

In data mode the DFE is bypassed, ``z = y``, and the output is wrapped to
[-16, 16) by dropping the bits above the s4.11 sign. The DFE keeps running in
the background, and its result is not used.

==== ================================================================
Adv  Work (stage count from the advance that takes ``x(n)``)
==== ================================================================
0    ``x(n)`` into the delay line (top 15 bits, s5.9)
1    products of 2 taps summed, 16 partial sums
2    16 partial sums to 4
3    4 partial sums to ``y(n)``, rounded to s7.11 and saturated
4    ``y - 9b_1`` and ``y + 9b_1`` (first-tap candidates)
5    tap 2 and the transposed sum of taps 3..24 subtracted, saturated
6    decision: candidate chosen by ``a(n-1)``, or ``y`` in modulo mode
7    soft value, code, slicer error, detector outputs registered
==== ================================================================

Formats
-------

======================= ========= =====================================================
Quantity                Format    Notes
======================= ========= =====================================================
``eq_i``                s5.11     a quarter of the level, the top 15 bits (s5.9) enter the filter
FFE tap                 s1.14     ``ffe_taps_o``, the filter uses the top 14 bits (s1.12)
FFE tap accumulator     s1.26     12 bits below the port format for LMS
FFE pair sum            s8.14     products of taps 2i and 2i + 1 summed and truncated, in units of ``x c``
``y``, ``z``            s7.11     saturating
DFE tap                 s3.10     ``dfe_taps_o``, the THP coefficient format
DFE tap accumulator     s3.20     10 bits below the port format for LMS
``soft_o``              s4.7      ``z`` wrapped, rounded half up, wrapping again
``slicer_err_o``        s4.11     saturating
``ted_sample_o``        s7.7      training: pair A's main-tap input, data: ``z`` rounded half up, saturating, moved with a clipped decision
``ted_decision_o``      s5.0      integer level, saturating at -31 and +31
``mse_o``, ``mse_lt_o`` u0.16     squared level units
======================= ========= =====================================================

Slicers
-------

* Training: ``a = +9`` (code 12) if ``z >= 0``, else ``a = -9`` (code 3).
  The soft value is ``z`` wrapped and rounded, and the error is
  ``e = z - a``.
* Data: ``w`` is ``z`` wrapped to [-16, 16) in s4.11 and the code is
  ``floor((w + 16) / 2)``, which is the top four bits of ``w`` with the sign
  inverted. The level is ``2c - 15`` and the error ``e = w - (2c - 15)``,
  always within [-1, 1).
* The detector decision is ``a`` in training. In data it is the unwrapped
  decision, the level plus the multiple of 32 that the wrap removed, saturated
  at -31 and +31. When it saturates, ``ted_sample_o`` is lowered by the same
  whole number of levels, so it is still the decision plus the slicer error.
  Without that correction the saturated decisions would offset the detector
  by 0.0016 of the main cursor on the 100 m channel at 5G, where 1.9 % of the
  unwrapped values lie beyond 31 (``startup_study.py``). It costs one 9-bit
  subtractor.

``slicer_err_o`` is ``e``, positive when the soft value lies above the level.

In training ``ted_sample_o`` is not ``z`` but pair A's FFE input at the main
tap, scaled by the filter gain of 4 (``line[FFE_MAIN + STAGE_OUT]``, so it
leaves with the decision of its own symbol). Behind the FFE and DFE the
detector has no slope, because the FFE zeroes the precursor and the DFE the
postcursor of ``z`` at any phase, so the loop would drift with the taps. The
pulse ahead of the FFE ties the lock phase to the channel. The switch follows
``modulo_active_o[0]``. Where pair A's pin is -1.0 the input has the sign
opposite to the decisions, so the training sample is negated (saturating at
the top code), and the detector sees the same products as on a cable that
does not swap the pair.

Precode switch
--------------

A pair switches from the DFE to the modulo at the decision of the symbol that
the PCS names. The PCS raises ``rx_precode_i`` in a cycle with
``rx_strobe_i``, and the partner's first precoded symbol leaves the deskew unit
exactly ``PRECODE_LEAD`` strobes later on every pair. Pair ``p`` reaches that
symbol ``PRECODE_LEAD - D_p`` strobes after the announcement, where ``D_p`` is
its deskew delay, so it loads a counter with

``PRECODE_LEAD - 1 - L - D_p``

and counts the advances after the announcing cycle. ``L`` is the number of
advances between an output and the strobe that carries it with delay zero: 3
at 5G and 1 at 2.5G (one cycle to ``sym_valid_o`` and two through the deskew
unit). The decision made in the advance that takes the counter to zero is the
first modulo decision. The deskew delays are taken at block boundaries, as in
the deskew unit. They must not change between the announcement and the switch.

``rx_precode_i`` is registered on entry, beside a flag that its cycle had
``rx_strobe_i`` in EXCHANGE, so the announcement is taken one cycle after it
came. A pair's counter is loaded with its count in every cycle while the pair
is not armed, so it holds the count of the announcing cycle when the
announcement is taken, and an advance in the taking cycle is counted with it.
The switch therefore comes on the same advance as if the announcement had been
taken in its own cycle, with the deskew delay and rate of that cycle.

``modulo_active_o[p]`` is high from the cycle after the switch. It is cleared
in every state other than EXCHANGE, DATA and RESTORE. Only the first
announcement on a strobe in EXCHANGE is taken, which is the sequencer's rule
too. An announcement in another state, and one that comes while a pair is
armed or already slices the modulo, is ignored.

At the top level the ``top_precode_phase_*`` tests train a master on the
100 m channel at 2.5G and on the 10 m channel at 5G with skewed pairs, and
start training 0 to 3 cycles late with the partner's first precoded symbol
moved by 0, 21, 42 or 63 symbols. The testbench checks every decision of the
64 strobes before the switch (PAM2) and of the 64 from it on (PAM16),
whatever ``pcs_rx_valid_o`` shows. A copy of the design that switches one
advance late at 5G, or one early at 2.5G, fails there at the switch symbol
itself on two or three of the four pairs.

Every link test of the top-level testbench also announces once on a strobe
early in EQ and, at 2.5G, once in the cycle after a strobe in EXCHANGE, before
the real announcement. It fails on a valid RX strobe before the switch. A copy
of the sequencer that takes any announcement fails
``top_precode_phase_2g5_c0_s1`` there, with DATA entered 1,252 strobes early.

Adaptation
----------

Both LMS loops are decimated. A phase counter of each pair advances with the
pipeline, and in phase ``g`` (0 to 7) the FFE updates taps ``4g .. 4g+3`` and
the DFE taps ``b_(3g+1) .. b_(3g+3)``, so every tap is updated once in 8
symbols at both rates. The error of symbol ``n`` is used one advance after it
is registered, with the samples and decisions of that same symbol.

* FFE: ``c_k -= 2^-mu_ffe * e * x(n-k)``, with ``e`` clipped to [-2, 2)
  (s1.10) and ``x`` truncated to s5.7, in both training and data. Because
  ``x`` is a quarter of the level, the step in level terms is
  ``2^-(mu_ffe+2)``.
* DFE: ``b_k += 2^-mu_dfe * e * sign(a(n-k))``, in training only, with
  ``ctl_i.dfe_adapt`` or in TIMING (see Start-up).
* The step is an arithmetic right shift (rounding down). Every tap saturates at
  its accumulator range. A step as large as that whole range takes any tap to
  its limit, as every larger step does, so the step registers hold the step
  clipped to one bit more than the accumulator (s2.26 for the FFE, s4.20 for
  the DFE) and the tap adders are one bit wider than that.
* ``ctl_i.freeze[p]`` stops both loops of pair ``p``. The DFE also stops in
  modulo mode.
* While ``ctl_i.tim_mode`` is not ``TIM_OFF``, pair A does not update its main
  tap, so the FFE cannot follow the timing loop by sliding its main cursor. The
  tap stays at its pin after initialization, so in a slave the AGC sets pair A's
  gain (see Start-up). The pin is 1.0, or -1.0 where pair A's bit of
  ``cfg_i.rx_invert`` is set (see Pairs that do not follow the partner).

Taps are written in this order of priority:

1. ``ctl_i.state == ST_IDLE`` and ``ctl_i.pipe_restart`` (entry to LISTEN or
   AGC) set the FFE to the unit impulse at tap 10 and the DFE to zero, so a
   fallback to full training starts from the same taps as the first training.
   Reset does the same. Where the pin of pair A is -1.0, its main tap is set
   to -1.0 instead. The pin is on from the restart of LISTEN in a slave, so
   the slave's pair A takes the sign there, while reset and IDLE leave 1.0.
   A slave's entry to AGC (``ctl_i.role`` is ``ROLE_SLAVE``) leaves the taps
   of pair A, and of every other pair whose ``mse_o`` is under 0xC000, as
   LISTEN trained them, and restarts the rest (see Start-up).
2. ``ffe_load_i`` loads all 128 FFE taps from ``ffe_load_taps_i`` in one
   cycle, with the accumulator bits below s1.14 cleared. It is taken in any
   cycle, advance or not. A load of the least-squares start writes the FFE
   and DFE taps of one pair in the same way (see Connection).
3. LMS.

``ctl_i.dfe_export`` stops the DFE LMS of every pair until the state returns
to one before EQ (IDLE, LISTEN, AGC, ECHO, NEXT, SILENT or TIMING).
``dfe_taps_o`` always shows the taps that the DFE uses, so from the export on
it holds the exported set, which the partner then uses as its precoder. The
FFE keeps adapting and settles on that target.

``rxeq_ffe_lms_s1`` checks the FFE update on its own (``tb_abt_rxeq_ffe``). After the
unit impulse and 64 advances without adaptation, the bench loads random taps and then
runs 6,000 cycles with an advance in three of four, random samples over the whole s5.11
range and random errors, one in sixteen beyond the clip, at a step shift of 11.
``check_ffe_lms.py`` replays the rules above on the traced ports and requires every tap
after every advance, bit for bit. The rules fix neither the phase of the counter nor the
delays from the ports, so the script tries every phase and every delay of the error (0
to 4 advances), of the samples (0 to 24) and of the adaptation enable (0 to 4), and
passes if one of them holds throughout. In ``make test`` and under Verilator with the
build of ``make coverage`` exactly one did, with the error two advances, the samples ten
and the enable two behind the ports, and the phase that the start state gave. Part of
the update's state has no reset, so the test starts the FFE from random two-state values
(``@random_init``). In a four-state run every tap turned unknown two advances after
adaptation began. Copies of the script with the clip left out, with the sample kept in
s5.9 or with a step one bit larger fail on the same trace.

Start-up
--------

The block gets no reference sequence from the PCS, so training is decision
directed from the first symbol. The DFE adapts in TIMING as well as in EQ.
The sequencer sets ``ctl_i.dfe_adapt`` in TIMING, and the unit also adapts the
DFE whenever the FFE adapts there (``ctl_i.state`` is ``ST_TIMING`` and
``ctl_i.ffe_adapt`` is high), so both enables agree. On the 100 m channel the eye is closed at first. The DFE sees white
decisions, learns the long post-cursor tail within a few thousand symbols and
opens the eye. An FFE trained alone is slower.

Three settings decide whether the 100 m channel trains:

* Input range. Without the factor 4 in the FFE, 15 % of the training samples
  clip at 16 levels at 5G even with a mean magnitude of 9 levels, and no pair
  converged.
* Gears. The first gear must be ``mu_ffe = 11`` and ``mu_dfe = 11`` or smaller
  steps. With ``mu_ffe = 10`` a third of the pairs of the 100 m channel at 5G
  did not converge, and an FFE step raised to 10 after convergence made the MSE
  worse. A second gear of 12 for both after 20,000 symbols lowered the MSE of
  the converged pairs by about 1 dB and slowed the two slow pairs.
* AGC target. Pair A of a slave keeps ``c_10 = 1.0``, so its gain comes from the
  AGC alone. The target (mean magnitude of ``eq_i``) must be the value at which
  pair A's MMSE main tap is 1.0. The AGC cannot see the main cursor, so the
  target follows the cable like ``echo_parts``:

  ============================= ============================ ===============
  Channel                       Target, mean ``eq_i``        ``agc_target``
  ============================= ============================ ===============
  short cable, no ISI           2.25                         0x240
  100 m reference, 2.5G         2.63                         0x2A0
  100 m reference, 5G           3.25                         0x340
  ============================= ============================ ===============

  A target of 2.25 on the 100 m channel at 5G leaves pair A's combined main
  cursor near 0.8. A master, and pairs B to D of a slave, adapt ``c_10``, but
  the target still sets the scale of their input and with it their effective
  FFE and DFE steps (register map, Reset values).

A slave trains its equalizers in LISTEN, on the partner's signal with its
own transmitter silent, and keeps those taps over its entry to AGC on every
pair that trained there. AGC, ECHO and NEXT do not adapt them, so TIMING
starts from equalizers that already decide the partner's symbols, at a phase
that the held frequency has moved by up to about 0.3 UI since LISTEN and
that the timing loop then trims back (timing note, The phase trim of
TIMING). The taps are kept because a slave that restarts them on AGC entry,
as a master does, decides wrongly on pair A through most of TIMING at 5G,
and the timing detector's target then walks the phase by a whole symbol.

LISTEN ends on the frequency lock, which can rise before every pair has
trained. A pair whose short-term MSE (``mse_o``) is at or above 0xC000
(-1.25 dB) at the entry to AGC has not trained, and it restarts there from
the unit impulse instead, because its taps would carry wrong decisions into
TIMING. The MSE is read in the cycle of the entry, before the restart clears
it. Pair A is kept whatever its MSE, because it is pinned and its decisions
drive the timing detector in TIMING. Over the 24 slave draws of
``make regress`` pairs 1 to 3 read -1.6 to -8.8 dB at the end of LISTEN
where they had trained, and seven of them read -0.2 to -0.9 dB and were
restarted, each of which trained again in TIMING or after a restart in EQ.
The entry to LISTEN restarts every pair, so a fallback still trains from
the unit impulse.

``rxeq_keep_listen_s1`` trains every pair on PAM2 through one post-cursor in
a slave's LISTEN and checks that a slave's entry to AGC leaves all FFE and
DFE taps as they were, that its entry to LISTEN and a master's entry to AGC
restart every pair, and that every pair had left the restart taps before
each entry. It then trains a slave's LISTEN again with pairs 0 and 2 on loud
noise alone, checks that their MSE is at or above 0xC000 and that of pairs 1
and 3 under it, and that the entry to AGC restarts pair 2 and keeps the
taps of pairs 0, 1 and 3. A copy of the unit that restarts a slave's taps
on AGC entry fails the first check on all four pairs. The test passes in the
simulator and under Verilator (``make coverage``) with the same taps and MSE
values.

``dv/unit/rxeq/startup_study.py`` runs the reference equalizer on the committed
channels with the partner's PAM2 through the cable, ADC noise from the channel
metadata, echo and NEXT left at -50 dB of their own power, the AGC settled on
the target above, and pair A pinned. Each row is 8 seeds of 4 pairs, over
40,000 symbols at 5G and 24,000 at 2.5G, with TIMING for the first 3,072. A
pair counts as converged when its last 2,000 decisions are all right, and as
inverted when they are all wrong at one delay.

======= ==== =========== ========= ======== ========== ============ ========== ==========
Channel Rate Variant     Converged Inverted Last wrong MSE < -10 dB MSE pair A MSE others
======= ==== =========== ========= ======== ========== ============ ========== ==========
100 m   5G   chosen      32/32     0        37,491     16/32        -0.7 dB    -5.2 dB
100 m   5G   FFE first   31/32     0        37,497     14/32        3.6 dB     -4.9 dB
100 m   5G   CMA first   31/32     0        37,497     16/32        3.6 dB     -5.3 dB
100 m   5G   input x 1   0/32      0                   0/32         11.3 dB    10.4 dB
100 m   5G   large steps 0/32      0                   0/32         16.5 dB    16.1 dB
100 m   2.5G chosen      32/32     0        3,309      25/32        -8.1 dB    -11.7 dB
100 m   2.5G FFE first   32/32     0        9,771      24/32        -3.8 dB    -13.9 dB
100 m   2.5G CMA first   32/32     0        6,577      24/32        -3.8 dB    -13.9 dB
100 m   2.5G input x 1   25/32     0        21,975     0/32         3.9 dB     4.8 dB
100 m   2.5G large steps 5/32      0        21,696     0/32         7.2 dB     10.6 dB
10 m    5G   chosen      32/32     0        650        11,333       -16.2 dB   -16.7 dB
10 m    5G   FFE first   32/32     0        1,137      13,974       -15.7 dB   -14.7 dB
10 m    5G   CMA first   32/32     0        1,137      13,975       -15.7 dB   -14.7 dB
10 m    5G   large steps 32/32     0        1,738      24/32        -13.0 dB   -9.7 dB
10 m    2.5G chosen      32/32     0        451        9,405        -13.8 dB   -13.7 dB
10 m    2.5G FFE first   32/32     0        0          10,699       -13.1 dB   -12.6 dB
10 m    2.5G CMA first   32/32     0        0          10,709       -13.1 dB   -12.6 dB
10 m    2.5G large steps 32/32     0        1,028      24/32        -10.8 dB   -7.8 dB
======= ==== =========== ========= ======== ========== ============ ========== ==========

The chosen rows are with the main tap at 10 and the other rows with the main
tap at 6. The variants are:

* chosen: FFE and DFE from the first symbol, ``mu_ffe = 11``, ``mu_dfe = 11``,
* FFE first: the DFE waits for EQ, ``mu_dfe = 12``,
* CMA first: as FFE first, with the FFE error in TIMING replaced by
  ``y (y^2 - 81) / 128`` (a constant-modulus phase),
* input x 1: the FFE without the factor 4, where the 100 m signal clips at 16
  levels (on the short cable it equals chosen, so those rows are left out),
* large steps: ``mu_ffe = 9``, ``mu_dfe = 10``.

MSE is in squared levels over the last 2,000 symbols. "Last wrong" is the
latest symbol with a wrong decision among the converged pairs, and "MSE
< -10 dB" the symbol by which every pair got there, or how many did.

Decisions settle well before the MSE does. On the 100 m channel at 5G the FFE
needs more than 40,000 symbols (100 us) to reach the MSE that PAM16 needs, and
the EQ state must allow for it. The pair with the 0.5 precursor (pair B) and
pinned pair A converge slowest. A CMA phase needs two more multipliers per
pair and did not converge more pairs, so it is not built.

Main tap position
-----------------

On both reference cables pair 1 is sampled where the cursor ahead of the peak
is large, 0.5 of the peak at 100 m and 0.6 at 10 m. The FFE cancels it with a
response that reaches ahead of the main tap and decays like 0.5^k or 0.6^k,
so six taps ahead of the main tap are too few. With ``FFE_MAIN`` at 6, pair 1
stays near -11 dB on the 10 m cable and near -6 dB on the 100 m cable while
the other pairs go on converging. The main tap at 10 costs four symbols of
latency against 6 and no multiplier, and the other pairs move by up to 1.6 dB
either way, which is within the scatter of the reference between LMS starts.

The main tap is at 10. The canceller error in DATA is aligned by
``SLICER_LAG`` (canceller sum), which follows the main tap and is 20, because
a slicer error four symbols late turns the error of a bin by up to 180
degrees. With that lag the 5G error block would miss the deadline of an
update delay of 5 blocks by two cycles, so the 5G update delay is 6 blocks
(coefficient update note, Update delay and latency budget).

The table gives the floating-point reference (``gen_rxeq_vectors.py``) on
seed 4 with pair A pinned, as in a slave, decision directed from the first
symbol, with both steps at 2^-11 for 20,480 symbols and 2^-12 after. MSE is
over the last 8,192 of 256,000 symbols. The optimum is the least-squares
FFE and DFE for ideal past decisions, for pair 1.

=========== ========= ======== ======== ======== ======== ==============
Cable, 5G   Main tap  Pair 0   Pair 1   Pair 2   Pair 3   Pair 1 optimum
=========== ========= ======== ======== ======== ======== ==============
100 m       6         -12.8 dB -5.8 dB  -14.4 dB -12.3 dB -14.8 dB
100 m       10        -11.2 dB -10.3 dB -13.1 dB -13.5 dB -15.8 dB
10 m        6         -19.4 dB -12.0 dB -18.3 dB -17.9 dB -27.2 dB
10 m        10        -19.6 dB -16.0 dB -18.2 dB -18.0 dB -29.8 dB
=========== ========= ======== ======== ======== ======== ==============

At 100 m pair 1 is still well above the optimum, and no pair reaches the EQ
exit threshold of -14.1 dB within 256,000 symbols. A linear analysis of the
LMS modes from the same start predicts pair 1 within 1.5 dB. The remaining
error of pair 1 sits in modes with time constants of millions of symbols at
these steps (3 million for the largest one at 2^-11). They belong to the FFE
response near the band edge, where the 100 m channel is 27 dB down.

A fixed prefilter ``x(n) - 0.875 x(n-1)`` ahead of the FFE lowers the largest
eigenvalue 15 times. With a step of 2^-8 the same analysis still leaves pair 1
at -12.6 dB after 256,000 symbols. We did not build it, because
it would also move the AGC target of a slave's pair A.

Start-up limit on the 100 m channel
-----------------------------------

We followed the mean tap error of the decimated LMS from the unit impulse at
tap 10 in a linear model (``dv/unit/rxeq/ffe_mode_study.py``, seed 1). For
each pair it takes the least-squares FFE and DFE for ideal past decisions at
the decision delay of the initial main tap and gives the MSE that the loops
would reach without gradient noise and with every decision right. The
simulated LMS has gradient noise and wrong decisions on top, and in our
floating-point runs over 262,000 symbols it stayed 1 to 5 dB above this
bound.

========================= ===== ===== ======== ======== ======== ======== ============
100 m, 5G                 FFE   DFE   Pair 0   Pair 1   Pair 2   Pair 3   Largest mode
                          step  step  262,000  262,000  262,000  262,000  rate
========================= ===== ===== ======== ======== ======== ======== ============
optimum                               -18.5 dB -15.8 dB -18.7 dB -18.6 dB
register defaults         2^-11 2^-11 -15.4 dB -11.7 dB -15.6 dB -15.4 dB x1.0
larger DFE step           2^-11 2^-8  -16.6 dB -13.1 dB -16.8 dB -16.6 dB x1.1
best pair of steps found  2^-10 2^-6  -17.4 dB -13.7 dB -17.5 dB -17.4 dB x2.4
prefilter 0.875           2^-7  2^-5  -17.0 dB -14.4 dB -17.5 dB -17.0 dB x1.8
========================= ===== ===== ======== ======== ======== ======== ============

The defaults row uses 2^-11 throughout, so it is faster than the second gear
of the register defaults. We searched FFE steps of 2^-8 to 2^-12 (2^-5 to
2^-12 behind the prefilter) and DFE steps of 2^-5 to 2^-11, with the largest
mode rate held to 2.5 times that of the defaults.

Pair 1 is limited by one direction of the joint FFE and DFE weights. Its
optimum puts the largest FFE tap one position after the initial main tap
(``c_10 = 0.42``, ``c_11 = 1.23``, ``b_1 = 1.42``) and cancels the 0.5
precursor with ten alternating taps ahead of it. At 262,000 symbols the
remaining FFE error alone would add about 24 dB of MSE and the DFE error alone
as much, but the two nearly cancel, because a move of the FFE response by one
tap is almost undone by the DFE. The mode that carries most of the remainder
is an FFE response at the band edge, where the channel is 27 dB down, with a
time constant of about 3 million symbols at the default steps. A larger step only helps until the low-frequency modes, which
carry most of the input power, reach the stability limit of an update that
arrives 10 symbols late. No schedule and no prefilter that we tried brings
pair 1 below the EQ exit threshold of -14.1 dB with margin within the
262,144 symbols of the EQ state, even in the linear bound. The 10 m channel
converges at the defaults (-20.8 to -21.5 dB at 262,000 symbols in the same
bound).

The steps of the best row speed up the largest mode by 10 times on the 10 m
channel, so a faster schedule would need its own gears per cable. Other
schemes are compared in the next section.

Adaptation schemes against the EQ state
---------------------------------------

We compared schemes for the 32-tap FFE and the 24-tap training DFE with
``dv/unit/rxeq/eq_adapt_study.py`` on the 100 m reference channel at both
rates, seed 1. Its linear part takes the least-squares FFE and DFE of each
pair for ideal past decisions and follows the mean tap error through TIMING
(384 blocks) and EQ (4,096 blocks). Both states restart the gear schedule, so
the first gear runs 320 blocks in each. The figure is the MSE at the end of
EQ without gradient noise and with every decision right. "Fastest mode" is
the largest rate per symbol of the mean dynamics. We take 0.06 as the limit
of the delayed, decimated update (see below).

========================================= ======== ======== ======== ======== ========
100 m, 5G (linear bound, end of EQ)       Pair 0   Pair 1   Pair 2   Pair 3   Fastest
========================================= ======== ======== ======== ======== ========
least-squares optimum                     -18.5 dB -15.8 dB -18.7 dB -18.6 dB
register defaults (2^-11, then 2^-12)     -15.0 dB -11.5 dB -15.2 dB -15.1 dB 0.036
both steps held at 2^-11                  -15.4 dB -11.8 dB -15.7 dB -15.4 dB 0.036
DFE 2^-8                                  -16.7 dB -13.2 dB -16.9 dB -16.7 dB 0.040
FFE 2^-10, DFE 2^-8                       -16.9 dB -13.2 dB -17.2 dB -16.9 dB 0.075
best decision delay per pair, 2^-11       -15.4 dB -13.1 dB -15.7 dB -15.4 dB 0.036
gradient weighted by 1 + 4 (1 - cos w)    -15.0 dB -10.5 dB -15.4 dB -15.0 dB 0.038
DFE preset to its optimum, 2^-11          -18.5 dB -14.8 dB -18.6 dB -18.5 dB 0.036
FFE preset to its optimum, 2^-11          -15.8 dB -13.0 dB -15.9 dB -15.8 dB 0.036
FFE decoupled from the DFE, 2^-10         -18.1 dB -14.3 dB -18.0 dB -18.1 dB 0.040
FFE decoupled from the DFE, 2^-9          -18.3 dB -14.7 dB -18.6 dB -18.3 dB 0.079
========================================= ======== ======== ======== ======== ========

========================================= ======== ======== ======== ======== ========
100 m, 2.5G (linear bound, end of EQ)     Pair 0   Pair 1   Pair 2   Pair 3   Fastest
========================================= ======== ======== ======== ======== ========
least-squares optimum                     -24.1 dB -23.0 dB -24.2 dB -24.3 dB
register defaults (2^-11, then 2^-12)     -17.1 dB -16.2 dB -17.0 dB -17.1 dB 0.015
both steps held at 2^-11                  -18.3 dB -17.3 dB -18.2 dB -18.3 dB 0.015
DFE 2^-8                                  -21.4 dB -19.7 dB -21.2 dB -21.4 dB 0.019
FFE 2^-10, DFE 2^-8                       -22.0 dB -20.5 dB -21.9 dB -22.0 dB 0.034
best decision delay per pair, 2^-11       -18.3 dB -17.3 dB -18.2 dB -18.3 dB 0.015
gradient weighted by 1 + 4 (1 - cos w)    -18.7 dB -17.9 dB -18.7 dB -18.7 dB 0.016
DFE preset to its optimum, 2^-11          -23.9 dB -22.6 dB -23.9 dB -24.0 dB 0.015
FFE preset to its optimum, 2^-11          -19.2 dB -18.3 dB -19.3 dB -19.2 dB 0.015
FFE decoupled from the DFE, 2^-10         -22.5 dB -21.3 dB -22.4 dB -22.5 dB 0.020
FFE decoupled from the DFE, 2^-9          -23.6 dB -22.3 dB -23.6 dB -23.6 dB 0.040
========================================= ======== ======== ======== ======== ========

With ``--seed 2`` the 5G rows come out within 0.2 dB of these.

The variants are:

* best decision delay: the optimum at decision delays of -1 to +2 around
  that of the initial main tap, each from the unit impulse at tap 10, best of
  the four for each pair. Any delay but +0 needs a re-seat of the FFE after
  TIMING, because a blind start locks to the largest cursor.
* weighted gradient: the FFE gradient multiplied by a fixed symmetric
  three-tap filter that lifts the band edge 9 times, which leaves the
  optimum unchanged.
* presets: one half of the taps starts at its joint optimum and the other
  half from the unit impulse or zero. Neither is known at the start, so these
  rows only show where the slow modes lie.
* decoupled: the DFE is taken to be at its conditional optimum at every
  symbol, so the FFE sees the Schur complement of the DFE block. A design
  would remove from each FFE regressor the part that the past decisions
  explain, using a learned correlation of the line with the decisions.

The decision-directed runs (``--float``) use the floating-point equalizer of
the bench from a blind start on the same timeline, with the squared error
clipped at 1 as in the MSE unit. In the table the exit is the first EQ block
end at which every pair's short-term MSE is below -14.1 dB. The MSE is taken
over the last 2,048 symbols of EQ, or over the 2,048 symbols before that
exit.

============ ================================ ======== ======== ======== ======== ===========
Rate         Scheme                           Pair 0   Pair 1   Pair 2   Pair 3   EQ exit
============ ================================ ======== ======== ======== ======== ===========
5G           register defaults, end of EQ     -12.9 dB -10.0 dB -11.4 dB -14.5 dB none
5G           DFE 2^-8, before the exit        -44.5 dB -8.7 dB  -70.1 dB -49.2 dB block 1,200
2.5G         register defaults, before exit   -13.8 dB -10.4 dB -12.0 dB -15.0 dB block 383
2.5G         register defaults, end of EQ     -15.0 dB -13.3 dB -13.8 dB -15.8 dB
2.5G         DFE 2^-8, before the exit        -11.8 dB -12.6 dB -13.6 dB -12.0 dB block 912
2.5G         DFE 2^-8, end of EQ              -16.1 dB -16.0 dB -16.6 dB -15.5 dB
5G           second gear 2^-10 and 2^-7       -0.3 dB  -0.3 dB  -0.3 dB  -0.3 dB  none
5G           second gear 2^-10 and 2^-8       -0.3 dB  -0.3 dB  -0.3 dB  -0.3 dB  none
2.5G         second gear 2^-10 and 2^-8       -5.6 dB  -6.1 dB  -8.2 dB  -9.3 dB  none
5G           decoupled, FFE 2^-11             0.0 dB   0.0 dB   0.0 dB   0.0 dB   none
2.5G         decoupled, FFE 2^-11             0.0 dB   0.0 dB   0.0 dB   -15.2 dB none
============ ================================ ======== ======== ======== ======== ===========

What we found:

* The update delay sets the largest step. The FFE update reaches the filter
  10 symbols after its sample and each tap moves once in 8 symbols. At 5G the
  defaults already run the fastest mode at 0.036 per symbol, and a second
  gear of 2^-10 and 2^-7 (0.079) diverged in the decision-directed run, and
  so did 2^-10 and 2^-8. At 2.5G the input carries less low-frequency power
  and 2^-10 with 2^-8 keeps the mean rate at 0.034, yet that run diverged too,
  so the mean rate is not the whole limit there.
* The decision delay is not the cause. The optimum changes by 0.4 dB at most
  over four delays, and the best delay leaves pair 1 at 5G at -13.1 dB in the
  bound.
* The slow modes are joint FFE and DFE modes, not band-edge modes of the
  input alone. Weighting the gradient towards the band edge makes pair 1
  worse, and so did the prefilter of the previous section.
* A DFE that sits at its optimum removes most of the slow error (the DFE
  preset and decoupled rows), but pair 1 at 5G still ends within 0.7 dB of
  the exit threshold in the bound at a stable step. The decoupled FFE, built
  with a correlation learned over about 1,000 symbols (2^-10) from the start
  of EQ, diverged on seven of eight pairs. We take the cause to be the
  estimation error. The update matrix is the input correlation less the
  product of the learned correlations, and the eigenvalues that decoupling
  should speed up are the smallest of that difference, so an error of a few
  percent in the learned correlation can make it indefinite. No gradient
  scheme we found gives pair 1 at 5G margin within the EQ state.
* A start near the joint optimum of both filters can be computed. With
  ``--solve`` the script trains with the register defaults through TIMING,
  keeps the FFE line, the past decisions and each decision, and solves the
  least-squares taps from the sample covariance of a window. Each solution
  is scored on the last 8,192 symbols kept, against the decisions. It
  reaches the optimum on every pair at both rates from 2,048 symbols (table
  below), so a solve after TIMING would give pair 1 at 5G its full 1.7 dB of
  margin.
* The solve needs exactly the sample covariance of the regressors it is
  applied to. A symmetric random error of 1e-4 of the largest covariance
  entry lost 7 to 17 dB at 5G (pair 1 ended at +1.0 dB) and 10 to 13 dB at
  2.5G. Cheaper statistics (the FFE block made Toeplitz from 32
  autocorrelation lags, the decisions taken as white, with and without a 1 %
  diagonal load) ended above -2 dB on every pair.
* The covariance of a full window needs 528 products of two line samples per
  symbol, far beyond the 18 multipliers left. The vectors need not be
  consecutive, though. Four multipliers a pair (the LMS multipliers, idle
  while the statistics are gathered) form one vector's products in 132
  cycles, and 512 vectors taken 132 symbols apart (67,584 symbols) left pair
  1 at 5G at -15.1 dB, 1,024 vectors at -15.5 dB. The covariance of one pair
  is 1,596 words, which at 32 bits is about the size of the snapshot RAM
  (we did not check whether 32 bits are precise enough).
  Neither the solver nor the storage has been designed.
* With a DFE step of 2^-8 from the blind start, the error of three pairs at
  5G went to zero (below -200 dB at the end of EQ), which only a DFE that
  reproduces its own past decisions can give. The DFE must not be faster in
  TIMING.
* At 2.5G an exit on the short-term MSE alone comes at the first block end
  at which all four short-term MSEs happen to be below the threshold, and
  the export then fixes the partner's precoder. In the defaults run that
  came at block 383 with pair 1 at -10.4 dB over the last 2,048 symbols. The
  PAM16 slicer SNR is about 19.3 dB above the negative MSE in dB, so the
  four pairs stood at 29.7 to 34.3 dB. A faster schedule moves this exit
  rather than the MSE at it. The sequencer also waits for the long-term MSE
  (see MSE), and the study's exit follows it, with the long-term average
  starting at one squared level at the start of TIMING. With that rule the
  same defaults run finds no exit within EQ, with pairs 1 and 2 at -13.3 and
  -13.8 dB over the last 2,048 symbols, so at 2.5G the floating-point
  equalizer with the register defaults converges to about the threshold and
  no further.

======================================== ======== ======== ======== ========
Least-squares start, sample covariance   Pair 0   Pair 1   Pair 2   Pair 3
======================================== ======== ======== ======== ========
5G, 2,048 consecutive symbols            -18.4 dB -15.6 dB -18.6 dB -18.3 dB
5G, 8,192 consecutive symbols            -18.5 dB -15.7 dB -18.7 dB -18.4 dB
5G, 256 vectors 132 symbols apart        -17.5 dB -14.1 dB -17.9 dB -17.5 dB
5G, 512 vectors 132 symbols apart        -18.1 dB -15.1 dB -18.4 dB -18.1 dB
5G, 1,024 vectors 132 symbols apart      -18.2 dB -15.5 dB -18.6 dB -18.2 dB
2.5G, 2,048 consecutive symbols          -24.1 dB -22.9 dB -24.2 dB -24.0 dB
2.5G, 8,192 consecutive symbols          -24.2 dB -23.0 dB -24.3 dB -24.2 dB
2.5G, 256 vectors 132 symbols apart      -22.9 dB -21.9 dB -23.4 dB -22.9 dB
2.5G, 512 vectors 132 symbols apart      -23.7 dB -22.4 dB -23.8 dB -23.7 dB
2.5G, 1,024 vectors 132 symbols apart    -24.0 dB -22.7 dB -24.1 dB -24.0 dB
======================================== ======== ======== ======== ========

The register defaults keep their steps, because no gradient scheme that
fits the equalizer wins at both rates (see also Start-up limit on the 100 m
channel). The least-squares start wins in floating point, and a start that
needs no covariance is designed in the next section.

Least-squares start
-------------------

The start replaces both filters once per pass with the MMSE-DFE of the
channel that the pair sees, and LMS then goes on from there. Because the
training symbols are white PAM2, the channel is all that the normal
equation needs. We take it from the pair's own decisions, so no reference
sequence is needed.

Let ``u(n)`` be the FFE input in levels (``4 x(n)``) and ``s(n)`` the sign of
the training decision made on output ``n``. Each pass runs two steps:

* Channel identification. An FIR on the decision signs learns
  ``G(l) = E[u(n) s(n-l)]`` for ``l = -31 .. 256`` (288 lags), with
  ``e = u(n) - sum_l G(l) s(n-l)`` and ``G(l) += 2^-9 e s(n-l)``. The
  regressor is a vector of signs, so the update is a sign change and a
  shift, and every mode of this loop has the same rate. The noise power is
  the mean of ``e^2`` over the second half of the window.
* Solve. With ``T`` the 32 x 32 Toeplitz matrix of the autocorrelation
  ``R(k) = sum_l G(l) G(l+k)`` and ``H_d[k][i] = G(i-k)`` for the DFE span
  ``i = 1 .. 24``, the FFE solves
  ``(T - H_d H_d^T + noise I) c = 9 [G(0), G(-1), .., G(-31)]``
  by 48 iterations of conjugate gradients, whose product is formed
  from ``R`` and ``H_d`` and never from a stored matrix. The DFE taps follow
  as ``b_i = sum_k c_k G(i-k) / 9``. Both are loaded and the delayed LMS
  updates in flight are dropped.

The reference model runs two passes from the first symbol of EQ with
windows of 8,192 symbols at 2^-9. The pairs take their windows in turn
(pair 0 to 3, then again). One solver serves them in window order and
needs 22,892 cycles per pair, and a pair's taps are loaded when its solve
ends. The identification holds its taps until the solver has read them, so
the next window opens only after that read and after 320 symbols of the next
pair's history. EQ can be left only after the eighth load. The first pass works on decisions that still contain errors on
the slow pairs, and the second pass, on the decisions of the first start,
reaches the optimum. Once its second taps are loaded, a pair's FFE and DFE
run at the tracking steps of DATA (``SHIFT_TRACK`` of their gear registers)
for the rest of EQ, because the gradient noise of the EQ gears costs pair 1
at 5G more than 1 dB (see below). A pinned pair (pair A of a slave) is
solved with its main tap held at its pin of 1.0 or -1.0 and takes the same
steps (see Solver and Connection).

Three choices decide whether the start beats LMS:

* Identification, not correlation. The plain cross-correlation over the
  window carries the other lags' ISI as its error, which is 45 dB above the
  noise at 5G. Its start ended between -9.2 and +1.2 dB on the four pairs
  even over 57,344 symbols. Identification subtracts the ISI that it has already
  learned, so its error falls to the noise.
* The noise from the residual. The input power less the power of ``G``
  looks cheaper, but the noise lies 45 dB under the input power, and the
  scatter of a 16,384-symbol power estimate is larger than the noise. With
  that noise the 5G start left the pairs between -2.6 and -17.0 dB after
  the second pass.
* Lags to 256. The through response of the 100 m channel at 5G has a long
  low-frequency tail. Over 16,384 symbols the least-squares residual of
  pair 0 was -5.8 dB with lags to 128, -15.7 dB to 200 and -20.6 dB to 256
  (squared levels),
  and the tail beyond the identified lags acts as white noise in the solve,
  which it is not.

``dv/unit/rxeq/ls_start_study.py`` trains the floating-point equalizer of
the bench with the register defaults through TIMING on the 100 m channel,
identifies from the decisions of the first EQ symbols, and scores each
start on 8,192 later symbols against the decisions (seed 1, 5G):

==================================================== ======== ======== ======== ========
100 m, 5G, start scored on later symbols             Pair 0   Pair 1   Pair 2   Pair 3
==================================================== ======== ======== ======== ========
optimum on the scored symbols                        -18.4 dB -15.8 dB -18.8 dB -18.6 dB
correlation, 16,384 symbols, lags to 256             -5.5 dB  2.4 dB   -6.3 dB  2.6 dB
correlation, 57,344 symbols, lags to 256             -9.2 dB  -8.4 dB  1.2 dB   -3.5 dB
identification 2^-10, 16,384 symbols, lags to 128    -13.9 dB -10.7 dB -13.6 dB -11.4 dB
identification 2^-10, 16,384 symbols, lags to 192    -17.8 dB -14.9 dB -18.0 dB -17.9 dB
identification 2^-10, 16,384 symbols, lags to 256    -18.3 dB -15.6 dB -18.6 dB -18.4 dB
identification 2^-10, 8,192 symbols, lags to 256     -17.5 dB -15.2 dB -17.8 dB -18.0 dB
identification 2^-9, 8,192 symbols, lags to 256      -18.4 dB -15.5 dB -18.5 dB -18.3 dB
identification 2^-11, 24,576 symbols, lags to 256    -18.5 dB -15.7 dB -18.6 dB -18.5 dB
==================================================== ======== ======== ======== ========

Those rows solve in floating point with 32 iterations. The scored symbols
follow the longest window of a run, so the optimum moves by up to 0.2 dB
between rows. The solver's
vectors were then held in block floating point (one exponent per vector,
also for ``G`` and the two quotients), with 16,384 symbols at 2^-10 and lags
to 256:

=========================== ======== ======== ======== ========
Mantissa, iterations        Pair 0   Pair 1   Pair 2   Pair 3
=========================== ======== ======== ======== ========
floating point, 24 or more  -18.3 dB -15.6 dB -18.6 dB -18.4 dB
20 bits, 24                 -18.2 dB -13.0 dB -18.5 dB -18.4 dB
16 bits, 32                 -18.3 dB -15.4 dB -18.5 dB -18.4 dB
18 bits, 32                 -18.3 dB -15.4 dB -18.5 dB -18.4 dB
14 bits, 48                 4.6 dB   -8.3 dB  0.5 dB   -16.2 dB
16 bits, 48                 -17.3 dB -15.1 dB -17.4 dB -17.7 dB
18 bits, 48                 -18.3 dB -15.6 dB -18.6 dB -18.4 dB
=========================== ======== ======== ======== ========

We take 18 bits and 48 iterations. With the chosen windows (8,192 symbols
at 2^-9) that solver gave -18.2, -15.5, -18.3 and -18.1 dB, against
-18.5, -15.7, -18.7 and -18.4 dB for the optimum on the same symbols. ``G`` kept to 12 fraction bits in the
identification gave -18.2, -15.6, -18.5 and -18.3 dB with that solver.

With ``--float`` the script follows the decision-directed equalizer of the
bench through TIMING and all of EQ with the register defaults and two passes
of 16,384 symbols. The MSE is over 2,048 symbols (squared levels). The
exit in this script is the first EQ block end with every short-term MSE
under -14.1 dB and does not wait for the start, so it falls on a dip
before the loads.

=============================================== ======== ======== ======== ========
Decision directed, seed 1                       Pair 0   Pair 1   Pair 2   Pair 3
=============================================== ======== ======== ======== ========
100 m, 5G, after the first load                 -16.0 dB -10.5 dB -14.0 dB -14.8 dB
100 m, 5G, after the second load                -17.1 dB -14.3 dB -17.6 dB -17.2 dB
100 m, 5G, end of EQ                            -17.4 dB -14.4 dB -16.9 dB -17.5 dB
100 m, 5G, end of EQ, loops stopped after load  -18.2 dB -15.6 dB -18.3 dB -18.5 dB
100 m, 5G, end of EQ, 2^-13 after load, 18 bits -18.0 dB -15.1 dB -17.7 dB -18.0 dB
100 m, 2.5G, after the second load              -23.6 dB -22.3 dB -23.5 dB -23.7 dB
100 m, 2.5G, end of EQ                          -23.5 dB -22.4 dB -23.5 dB -23.3 dB
10 m, 5G, after the second load                 -35.2 dB -29.3 dB -34.4 dB -34.9 dB
10 m, 5G, end of EQ                             -35.1 dB -29.1 dB -33.9 dB -34.9 dB
=============================================== ======== ======== ======== ========

After the start the LMS of the register defaults (2^-12 in the second gear)
costs pair 1 at 5G about 1.2 dB of gradient noise against loops that stop,
which leaves it 0.3 dB under the exit threshold at the end of EQ. A step of
2^-13 after the load keeps most of it.

In the whole receive chain of the reference model (``model_link_ls_start``,
decision directed, register defaults, seed 3) the start gives the figures
below. The MSE is the mean over the last 128 symbols of EQ, which end at
the block of the eighth load, so pair 3 is mostly shown before its second
start. DATA runs 256 blocks (16,384 symbols), and the slicer SNR and the
symbol errors are taken over its second half, the cancellation over its
last 16 blocks.

=========== ========= ================================ ================ ================ =============
Link        EQ blocks MSE at EQ exit                   Slicer SNR       Cancellation     Symbol errors
=========== ========= ================================ ================ ================ =============
100 m, 5G   2,995     -19.2, -16.4, -18.6, -18.9 dB    35.2 to 38.6 dB  55.0 to 56.1 dB  0 of 4 x 8,192
100 m, 2.5G 1,564     -24.4, -23.3, -25.3, -24.9 dB    42.7 to 44.1 dB  58.5 to 59.2 dB  0 of 4 x 8,192
10 m, 5G    2,995     -35.1, -29.3, -33.5, -35.0 dB    48.7 to 53.7 dB  53.0 to 54.5 dB  0 of 4 x 8,192
=========== ========= ================================ ================ ================ =============

With the formats of this note in the model, the same runs left EQ after the
same 2,995, 1,564 and 2,995 blocks and gave slicer SNRs of 34.9 to 38.4 dB
(100 m, 5G), 42.5 to 44.0 dB (100 m, 2.5G) and 48.3 to 53.2 dB (10 m),
cancellation of 54.6 to 55.9, 58.3 to 59.0 and 52.7 to 54.5 dB, and no symbol
error. The table was not taken again.

These figures were taken with the schedule of the RTL (22,892 cycles per
solve, 48 iterations, the next window after the solver's read). With 20,480
cycles, 32 iterations and windows back to back the same runs left EQ after
2,688 blocks at 5G and 1,408 at 2.5G, with slicer SNRs of 35.1 to 38.4 dB
(5G), 42.6 to 44.0 dB (2.5G) and 48.7 to 53.6 dB (10 m) and no symbol error.
Pair 1 has the lowest slicer SNR on every link (35.2, 42.7 and 48.7 dB).
The start is the model's specified equalizer (``abt_rxeq.SPECIFIED``), and
``abt_rxeq.LMS_ONLY`` keeps the LMS alone for studies.

Other seeds and schedules, on the 100 m channel, run with 20,480 cycles per
solve and windows back to back:

* Seed 1 at 5G reached DATA after 2,879 EQ blocks with no symbol error, but
  pair 2 ran at 32.6 dB. Seed 2 at 2.5G reached DATA after 1,408 blocks at
  42.9 to 44.2 dB with no symbol error.
* Seed 2 at 5G timed out in EQ with pair 1 at -2.1 dB. Its LMS had not
  converged when its first window opened (-0.3 dB over the first 60,000
  symbols of EQ), so the first start changed nothing. The LMS then fell by
  itself to -31.8 dB, far under the optimum of -15.8 dB, which only a DFE
  that reproduces its own past decisions can give, and the second start,
  identified on those decisions, left the pair at -0.4 dB. The start needs
  decisions that follow the partner (see Pairs that do not follow the
  partner).
* Every pair identified and loaded together, 16,384 symbols at 2^-10 and no
  change of steps after the load (seed 3): EQ was left after 512 blocks
  with zero symbol errors, at 35.2 to 38.6 dB (5G), 42.8 to 44.3 dB (2.5G)
  and 48.8 to 53.6 dB (10 m). Trained on the known levels (aided), the 5G
  link gave the same figures, because the second pass reloads every tap
  from decisions that are then all right.
* The serial schedule with 16,384 symbols at 2^-10 and no change of steps
  (seed 3): the 2.5G and 10 m links made no symbol error, but at 5G pair 3
  made 5 errors in one burst in DATA block 203 at 37.4 dB, where the
  largest mean of the slicer error over a block was 0.12 levels (0.09 with
  8,192-symbol windows). That is the slow slicer error of the section of
  that name, and one seed cannot tell whether the shorter windows avoided it
  only by chance.

Hardware
~~~~~~~~

The channel identification (``abt_rxeq_ident``), the solver
(``abt_rxeq_solve``) and the schedule that shares them among the pairs
(``abt_rxeq_start``) are tested on their own, and one instance of the
schedule serves the four pairs in ``abt_rxeq`` (see Connection).

``abt_rxeq_ident`` identifies one pair. Every advance takes the sign of the
pair's training decision and the FFE input ``ID_PRE`` (31) advances older,
and the residual of that older output is formed over three
pipeline stages (groups of eight taps with the corrections of their negated
terms, then groups of six, then the last six with the input). Each tap then
takes ``+-(e >>> 4)`` with the sign that its sum used, ``ID_DELAY`` (3)
advances later. A clear starts a window of ``ID_WINDOW`` (8,192) advances,
and the squares of the residual over its second half are summed for the
noise. The taps and the noise hold from the end of the window until the
next clear. The taps and the residual pipeline have no reset, because a
clear starts every window, and a flag set by reset makes ``tap_o`` read zero
until that clear. The decision history (291 signs) has no reset either,
because the schedule runs ``START_PRIME`` (320) advances of a pair before
every clear. The history, the residual pipeline and the taps are clocked
through gates on their own enables.

================ ===== ===============================================================
Port             Dir   Function
================ ===== ===============================================================
``clear_i``      in    zero the taps, the residual pipeline and the noise, start a window
``valid_i``      in    one advance of the selected pair
``x_i``          in    FFE input of that pair ``ID_PRE`` advances before that of ``negative_i``, s4.11
``negative_i``   in    the training decision of the same output was -9
``index_i``      in    tap to read, lag ``index_i - 31``
``tap_o``        out   ``G`` at that lag, s3.16 in the units of ``eq_i``, zero from reset to a clear
``noise_o``      out   sum of 4,096 squared residuals, u13.22 in the units of ``eq_i``
``done_o``       out   the window is over (also after reset)
================ ===== ===============================================================

``index_i`` must stay under 288 (``ID_LAGS``), because the read of a larger
index is not defined, and the elaboration check (``make elab``) marks the
read for that reason. The solver's read slot is clamped to 287, so no larger
index reaches the port in operation, and ``a_read_in_range`` checks the index
whenever ``done_o`` is high. We left the read unfolded, because a fold as in
``abt_ecsum`` would add logic for indices that never occur, and the check
still marked such a read when we tried it.

The taps carry 16 fraction bits because with 14 the start of pair 3 on the
10 m channel came out 1.4 dB worse than with floating-point taps. The
residual sum takes their top 15 bits (s3.11).

Synthesized within ``abt_rxeq_start`` (see Schedule) on ad0ab1f, before the
identification read the FFE's delay line, it came to 6,915 um2 with 7,418
flip-flops and one multiplier (the square). Its worst path met the clock by
181 ps, from ``negative_i`` into the first residual stage, where the
constraints give the port 30 % of the period. In that run the clock gates
saved about 440 um2 of hold selects, and leaving the taps and the residual
pipeline without reset saved 575 um2 of flip-flops. The tap read port (a
288-way select of 20 bits) is in that area and would give way to a rotating
read in the solver's order, which needs a change of the port.

``rxeq_ident_5g_s1``, ``rxeq_ident_2g5_s2`` and ``rxeq_ident_10m_s3`` drive
the identification with the FFE input and decisions of the floating-point
equalizer of the bench, trained with the register defaults through TIMING
on the 100 m channel (pair 1) at both rates and on the 10 m channel at 5G
(pair 3). ``gen_ident_vectors.py`` computes the taps and the noise bit for
bit, and the bench compares every tap and the noise after the window, and
again after a reset in the middle of a second window, where all must be
zero and ``done_o`` set. The script also solves the start from the
fixed-point taps and from the model's floating-point identification of the
same window and fails when the first is more than 0.3 dB worse on the next
8,192 symbols. The three tests pass in the simulator and under Verilator:

====================== ========================== ===========================
Test                   Start from the fixed point Start from floating point
====================== ========================== ===========================
``rxeq_ident_5g_s1``   -15.48 dB                  -15.49 dB
``rxeq_ident_2g5_s2``  -22.71 dB                  -22.75 dB
``rxeq_ident_10m_s3``  -34.76 dB                  -34.94 dB
====================== ========================== ===========================

Copies of the module with the update sign taken one advance early, or with
the noise summed over the whole window, failed ``rxeq_ident_5g_s1`` (289
and 1 mismatches).

Solver
^^^^^^

``abt_rxeq_solve`` solves one pair at a time. A start pulse takes the noise,
and the solver then reads the 288 identified taps twice through ``index_o``,
first for their block exponent and then, one tap every four cycles, for the
autocorrelation ``R(0..31)`` and the 56 lags -31 to 24 that the target and
the DFE span need. The noise is added to ``R(0)``, and ``r`` and ``p`` start
from ``[G(0), G(-1), .., G(-31)]``. Every iteration then runs these steps on
the eight lanes:

* ``q = H_d^T p`` (24 sums of 32 products),
* ``A p = T p - H_d q`` (32 sums of 32 and 24 products, aligned by the
  exponents),
* ``p . A p``, ``alpha``, ``x += alpha p``, ``r -= alpha A p``, ``r . r``,
  ``beta`` and ``p = r + beta p``.

With ``pin_i`` set at the start pulse the main tap ``x_10`` is held at
4/9, which leaves as 1.0, and the others minimize the error with it. With
``pin_negative_i`` set as well the pin is -4/9, which leaves as -1.0. The
solve then runs one iteration more, first. That iteration takes ``p`` as the
pin alone, ``r`` as the target with its main entry cleared, ``alpha`` as 1
and ``beta`` as 0, so that it leaves ``x`` at the pin and ``r`` at
``b - A x`` without its main entry. From then on the main entry of every
``A p`` is cleared, which keeps it at zero in ``r`` and ``p``, and an
assertion checks that. The 48 iterations that follow are the normal ones on
the 31 free taps.

Each vector holds 22-bit mantissas with one exponent and ``R`` holds 24 bits.
Dot sums are formed in 56 bits, autocorrelation sums in 52 and elementwise
results in 48, and all are then rounded to the vector's new exponent, eight
entries a cycle. The two quotients come
from a restoring divider of one bit a cycle on the normalized mantissas.
After the last iteration the DFE taps ``b_i = sum_k x_k G(i-k)`` are formed
on the lanes, and the FFE taps ``9/4 x`` (the target is 9 and ``G`` is in
the units of ``eq_i``) and the DFE taps are rounded and saturated into the
formats of the tap registers, one a cycle, in place in ``x`` and in the
DFE results.

==================== ===== ==============================================================
Port                 Dir   Function
==================== ===== ==============================================================
``start_i``          in    start a solve, taken only while ``busy_o`` is low
``pin_i``            in    hold the main tap at 1.0, taken with ``start_i``
``pin_negative_i``   in    with ``pin_i``, hold the main tap at -1.0 instead
``noise_i``          in    ``noise_o`` of the identification, taken with ``start_i``
``index_o``          out   identified tap to read, as ``index_i`` of the identification
``tap_i``            in    the tap at ``index_o`` in the same cycle
``busy_o``           out   a solve is running
``done_o``           out   one-cycle pulse, ``ffe_o`` and ``dfe_o`` show the new taps
``ffe_o``            out   32 FFE taps, s1.14 per level of input
``dfe_o``            out   24 DFE taps, s3.10 in symbol units
==================== ===== ==============================================================

A solve takes 22,892 cycles, of which the autocorrelation takes about 1,450.
In every iteration the elementwise steps, the normalizations and the
quotients add about 95 cycles to the 330 of the products. The taps stay on
``ffe_o`` and ``dfe_o`` until the next solve has taken the block exponent of
its identified taps, about 290 cycles after its start.

The mantissas are 22 bits for margin, where 20 bits passed all three solver
tests. With 18 bits, as in the model's block floating point, the 100 m
channel at both rates met the bench's tolerance, but the 10 m channel ended
2.8 dB worse than the floating-point solve, because its noise is 35 dB under
the signal and the residual does not fall below the rounding of 18 bits.
Truncation in place of rounding cost pair 1 of the 100 m channel at 5G
0.3 dB with 18 bits.

The solver is split along its data path. ``abt_rxeq_solve_operands``
selects the operands of the eight lanes, ``abt_rxeq_solve_lanes`` holds the
lanes, and ``abt_rxeq_solve`` holds the control, the vectors, the
normalizers, the divider and the output conversion. The package
``abt_rxeq_solve_pkg`` holds the lane operation and the word helpers. The
choices below keep its area down:

* Every read of ``R`` or ``G`` takes eight consecutive lags, so one shifter
  over the 56 stored lags, or over ``R`` mirrored to lags -31 to 31, serves
  all lanes in place of a 56-way and a 32-way select per lane.
* The autocorrelation window is held in ``A p``, which is free until the
  first span product.
* An elementwise term is scaled to at most 46 bits (a product of a 21-bit
  quotient and a 22-bit mantissa under 2^42, shifted left by at most 4, or a
  mantissa shifted left by at most 25), so a lane result fits 48 bits. The
  288 autocorrelation products of 22-bit words are each at most 2^42, so
  their sums fit 52 bits. The dot sums keep 56 bits, because the DFE span
  term is shifted by the difference of two exponents, which has no bound.
  Assertions check both bounds in simulation.
* A lane result is scaled and summed in one stage after the products, a
  cycle ahead of the dot sums. The drains still wait for the dot sums.
* One normalizer per lane serves every vector, and the autocorrelation sums
  read the wide results through its select.
* The taps are converted in place, so the solver has no output registers.

The solver's eight 24 x 22 multipliers are its only multipliers. In the
same synthesis of ad0ab1f the solver came to 9,189 um2 with 8,869
flip-flops, and the lane products met the clock by 302 ps. Clock gates on
the vectors were tried as well and saved nothing, because synthesis folds
the hold select into the write select of each vector flip-flop.

``rxeq_solve_5g_s1``, ``rxeq_solve_2g5_s2`` and ``rxeq_solve_10m_s3`` take
the channels, seeds and pairs of the identification tests.
``gen_solve_vectors.py`` identifies the pair bit for bit as
``gen_ident_vectors.py`` does and gives the taps to the solver. After the
solve it scores the solver's taps on the next 8,192 symbols, as the
identification bench does, against the model's floating-point solve of the
same taps (48 iterations) rounded to the same formats, and fails when the
solver is more than 0.3 dB worse. The model's 18-bit solver came within
0.1 dB of floating point on the 100 m channel, and the identification is
allowed the same 0.3 dB against its own model. A reset in the middle of a
second solve must then leave a third solve equal to the first, tap for tap.
The three tests pass in the simulator and under Verilator with the same
figures:

===================== =========== ========================= =========== ============
Test                  Solver taps Floating point in formats Unrounded   Largest step
===================== =========== ========================= =========== ============
``rxeq_solve_5g_s1``  -15.43 dB   -15.41 dB                 -15.48 dB   0.011
``rxeq_solve_2g5_s2`` -22.59 dB   -22.49 dB                 -22.71 dB   0.016
``rxeq_solve_10m_s3`` -33.09 dB   -32.77 dB                 -34.76 dB   0.033
===================== =========== ========================= =========== ============

``rxeq_solve_pin_5g_s1`` and ``rxeq_solve_pin_2g5_s2`` solve pair 0 of the
100 m channel with ``pin_i`` set, against the model's solve with the main
tap held at 1.0, and also check that the main tap leaves within one LSB of
1.0. They pass in the simulator:

========================= =========== ========================= =========== ============
Test                      Solver taps Floating point in formats Unrounded   Largest step
========================= =========== ========================= =========== ============
``rxeq_solve_pin_5g_s1``  -18.01 dB   -18.12 dB                 -18.14 dB   0.0031
``rxeq_solve_pin_2g5_s2`` -23.82 dB   -23.87 dB                 -23.97 dB   0.0088
========================= =========== ========================= =========== ============

``rxeq_solve_pin_swapped_5g_s1`` and ``rxeq_solve_pin_swapped_2g5_s2``
negate the pair's input ahead of the identification, as a cable that swaps
the pair does, keep the decisions of the partner's symbols and set
``pin_negative_i``. They check the main tap within one LSB of -1.0 and score
the taps against the model's solve with a pin of -1.0. They passed in the
simulator and under Verilator with the same figures, in the same 23,335
cycles as a pin of 1.0:

================================= =========== ========================= =========== ============
Test                              Solver taps Floating point in formats Unrounded   Largest step
================================= =========== ========================= =========== ============
``rxeq_solve_pin_swapped_5g_s1``  -18.15 dB   -18.21 dB                 -18.16 dB   0.0025
``rxeq_solve_pin_swapped_2g5_s2`` -23.72 dB   -23.84 dB                 -23.96 dB   0.0062
================================= =========== ========================= =========== ============

The last column is the largest difference of a solver tap from the rounded
floating-point tap. The formats of the tap registers alone cost the 10 m
channel 2.0 dB against unrounded taps (4.2 dB with truncation), mostly in
the 2^-10 steps of the DFE taps against decisions of 9.

Copies of the module with the sign of the DFE-span term in ``A p`` flipped,
or with the divider's remainder left unshifted on a zero bit, failed
``rxeq_solve_5g_s1`` at 1.9 and 5.4 dB.

Every solve of these seven tests must also keep to the schedule of the reference model
(``solve_cycles``, ``pin_cycles`` and ``read_cycles`` of ``abt_rxeq.Start``), which
``gen_solve_vectors.py`` writes beside the taps. A solve must take exactly 22,892 cycles
from its start pulse to ``done_o``, or 23,335 with the pin, and ``reading_o`` must fall
within 1,453 cycles of the start, because the next window of the identification opens
after that read. All seven tests gave those counts, with the reads over after 1,451
cycles, in ``make test`` and under Verilator with the build of ``make coverage``. Mutant
m50 of the mutation table took 24,774 cycles with the same taps and failed
``rxeq_solve_5g_s1`` on the count alone.

Schedule
^^^^^^^^

``abt_rxeq_start`` holds one identification and one solver. Window ``w``
(0 to 7) identifies pair ``w mod 4``, so every pair gets two passes in pair
order. The solver starts on a window as soon as the window has closed and
the solver is free. At that start the pair select moves to the next pair,
whose history then fills for ``START_PRIME`` (320) advances, and the next
window opens once that is done and the solver has read the identified
taps (``reading_o`` low, 1,453 cycles after its start). The identification
holds its taps until then, so no copy of them is needed. A load is a
one-cycle pulse on the pair's bit of ``load_o`` while ``ffe_o`` and
``dfe_o`` hold its taps. The load comes the cycle after the solver's
``done_o``, and the taps stay until the next solve has taken the block
exponent of its identified taps, some 290 cycles later.

================ ===== ===============================================================
Port             Dir   Function
================ ===== ===============================================================
``run_i``        in    the start runs while high and starts again from window 0 when it rises
``adv_i``        in    one advance of every pair
``x_i``          in    FFE input of each pair, ``eq_i`` saturated to s4.11
``negative_i``   in    the training decision of the same output was -9, per pair
``load_o``       out   one-cycle pulse per pair, load ``ffe_o`` and ``dfe_o`` now
``ffe_o``        out   32 FFE taps, s1.14, packed
``dfe_o``        out   24 DFE taps, s3.10, packed
``final_o``      out   per pair, its last load has been given
``done_o``       out   all eight loads have been given
================ ===== ===============================================================

Because the solver is slower than a window at both rates, it sets the pace,
and the last load comes 8 solves after the first window closes. The model
waits for the solver's read and the history in the same way.

``rxeq_start_5g_s1`` and ``rxeq_start_2g5_s2`` drive all four pairs with the
FFE inputs and decisions of the floating-point equalizer of the bench,
trained with the register defaults through TIMING on the 100 m channel.
The bench logs the first advance of every window and every load, and
``gen_start_vectors.py`` checks that the windows come in pair order 0 to 3
twice and each load goes to the pair of its window, identifies each window
bit for bit and scores each load as the solver bench does (0.3 dB against
the model's solve). The bench also checks ``final_o`` after every load,
``done_o`` at the end and that both clear when ``run_i`` falls.

================== =========== ================== ======================
Test               Last load   Loads, solver taps Floating point, formats
================== =========== ================== ======================
rxeq_start_5g_s1   191,651 adv -18.09, -15.50,    -18.01, -15.51,
                               -18.42, -18.16,    -18.35, -18.00,
                               -18.09, -15.36,    -18.11, -15.40,
                               -18.47, -18.29 dB  -18.48, -18.28 dB
rxeq_start_2g5_s2  100,081 adv -23.75, -22.50,    -23.75, -22.51,
                               -23.64, -23.89,    -23.62, -23.82,
                               -23.67, -22.65,    -23.62, -22.60,
                               -23.62, -23.68 dB  -23.69, -23.74 dB
================== =========== ================== ======================

The loads are listed in window order (pairs 0 to 3, then again). A copy of
the module that identified each window on the FFE input of the pair in the
solver, and marked a pair final one load early, failed
``rxeq_start_2g5_s2`` on seven loads (18.2 to 20.1 dB) and on four checks of
``final_o``.

Connection
^^^^^^^^^^

``abt_rxeq`` runs the start while the state is EQ and restarts it from
window 0 on every entry. The solver has no clear, so a solve that is still
running when EQ is left runs to its end and is dropped without a load, and
the first solve of the next entry waits for it. Its connections are these:

* The input of each pair is read from the FFE's own delay line
  ``STAGE_DEC + ID_PRE`` (37) advances back. The training decision of the
  output whose newest sample is ``STAGE_DEC`` (6) advances back comes with
  it (``dec_q`` of the DFE, ``decision_o``), so the identification gets the
  sample ``ID_PRE`` advances older than that decision, whose residual it
  forms (see Hardware). This is how ``u(n)`` and ``s(n)`` meet in the model.
  One advance more or less shifts ``G`` by one lag and the solved FFE by one
  tap. The FFE's line holds only the top 15 bits of s5.11, so the FFE delays
  the two bits under them beside it, and the start saturates the sample to
  s4.11 (16 bits). The training signal passes 16 with a probability under
  10^-15 per symbol on the reference channels at the held gain (the through
  sum of magnitudes times 9 levels is at most 17.2), so the saturation costs
  the start nothing and keeps its identification in s4.11. The line is
  shared with the filter, which shifts it on every advance, while the
  identification only takes advances while the start runs. A window opens
  only after ``START_PRIME`` (320) advances of its pair, so every sample of
  a window is the one that a line of the identification's own would hold.
* A load of pair ``p`` writes its 32 FFE taps through the FFE's
  ``load_i`` (shared with the snapshot restore, which never runs in EQ) and
  its 24 DFE taps through the DFE's ``load_i``, with the accumulator
  bits below the tap formats cleared. The outputs still in the pipeline were
  formed with the old taps, so the FFE LMS of the pair stays off for
  ``START_FFE_HOLD`` (10) advances and the DFE LMS for ``START_DFE_HOLD``
  (6) after the load. Holding ``adapt_i`` low also drops the updates in
  flight.
* Once ``final_o`` of a pair is set, its FFE and DFE take
  ``shift_track`` of ``GEAR_FFE`` and ``GEAR_DFE`` in place of the gears of
  the control word, for the rest of EQ and in EXCHANGE. The flag clears in
  the states before EQ.
* A pinned pair (pair A while the timing loop runs, that is, a slave) is
  solved with ``pin_i`` set (and ``pin_negative_i`` where its pin is -1.0),
  and its load writes back the live main tap, so
  the timing loop keeps its reference. It then takes the tracking steps as
  the other pairs do. Its solve takes 443 cycles more (23,335 against
  22,892), which the model's schedule adds.
* ``start_done_o`` (``done_o`` of the start) goes to the sequencer, which
  leaves EQ only at a block end where it is high and every MSE is under
  ``mse_eq_threshold``.

The model does the same. Its start pushes each symbol after the output that
used it, and a load drops the pending LMS updates. Its LMS has no pipeline,
so it needs no hold.

The restart bench (``tb_abt_rxeq_restart.sv``, run by the
``rxeq_restart_*`` tests and ``rxeq_turn_open_window_s3``) runs the unit for
up to 320,000 symbols at 5G, long enough for the loads of every pair. It
checks the latency of the load port, that ``start_done_o`` rises after the
loads of every pair within 64 advances of the model, and that a pair on its
tracking steps moves by at most 8 LSB (FFE) and 2 LSB (DFE) over two cycles
across a restart of another pair. The hold is not looked at there, and it is checked
only by the top-level link tests and the model comparison in them. The blind-training
runs of the equalizer bench set ``lms_only``, because their reference
trains by LMS alone and the first load, about 31,000 symbols into EQ, goes
to pinned pair A. A load raises
the short-term MSE of its pair for a short time, probably because the
outputs in the pipeline mix the old and new taps. On the 10 m links at 5G
of e8b80da the last load (pair 3) left that pair at -14.5 to -15.6 dB
short-term at the EQ exit, against -26.9 to -27.7 dB long-term.

The start adds 9 multipliers and no SRAM (591 of 600 multipliers in all,
with 264 in the filter bank and update). Synthesized alone by the script of
``make synth`` on ad0ab1f, before the start read its input from the FFE's
delay line, with ``abt_rxeq_start`` as the top (the design's constraints,
400 MHz, slow corner), the start (identification, solver and schedule) came
to 16,129 um2 with 16,318 flip-flops and met the clock by 181 ps. In
``make synth`` of the same commit the start held the same 16,318
flip-flops, about 10 % of the cell area of the design.

With the RTL's 22,892 cycles and the wait for the solver's read the last
load comes after 191,651 symbols (2,995 of the 4,096 EQ blocks) at 5G and
100,081 symbols (1,564 blocks) at 2.5G. Sixteen solver multipliers (599 of
600) would bring the 5G figure near that of 2.5G.


Fractional-delay stage
----------------------

We looked at a per-pair fractional-delay stage ahead of the FFE, so that pair 1
would be equalized as if it were sampled nearer its peak. The stage is a
four-tap Lagrange interpolator with one symbol of bulk delay, its
coefficients rounded to 2^-6 so that each is a sum of at most three shifts
(``-1/16, 13/16, 9/32, -1/32`` for a quarter symbol, ``-1/16, 9/16, 9/16,
-1/16`` for a half), selectable per pair among delays of 0, 1/4, 1/2 and 3/4
symbol. On the s5.9 line that the FFE takes, the quarter and three-quarter
phases need seven shifted terms and the half phase six, the sum fits s6.15
(22 bits) before it is rounded back, and the stage holds three 15-bit samples
and adds one symbol of latency per pair. The cancellers are trained before
TIMING and sit ahead of it, so the stage would not disturb them, and the
phase would have to be fixed in TIMING before the FFE converges.

``eq_adapt_study.py --fractional`` filters the plant input of every pair by
each phase of the stage, takes the least-squares FFE and DFE at the decision
delay of the largest cursor of the filtered response, and follows the linear
bound of the register defaults through TIMING and EQ, as in Adaptation
schemes against the EQ state (seed 1). ``--ideal`` does the same with a
16-tap Kaiser-windowed sinc at eighth-symbol steps, to see what any digital
delay could give.

============== ===== ======== ======== ======== ======== ========================
Cable, rate    Delay Pair 0   Pair 1   Pair 2   Pair 3   Pair 1 optimum
============== ===== ======== ======== ======== ======== ========================
100 m, 5G      0     -15.0 dB -11.5 dB -15.2 dB -15.0 dB -15.8 dB
100 m, 5G      1/4   -14.9 dB -10.7 dB -14.9 dB -14.9 dB -15.8 dB
100 m, 5G      1/2   -5.9 dB  -4.2 dB  -6.3 dB  -6.0 dB  -16.1 dB
100 m, 5G      3/4   -14.9 dB -10.1 dB -15.1 dB -14.9 dB -15.3 dB
100 m, 2.5G    0     -17.1 dB -16.2 dB -17.0 dB -17.1 dB -23.0 dB
100 m, 2.5G    1/4   -16.2 dB -15.2 dB -16.1 dB -16.2 dB -23.0 dB
100 m, 2.5G    1/2   -6.9 dB  -6.6 dB  -7.1 dB  -6.9 dB  -22.7 dB
100 m, 2.5G    3/4   -16.6 dB -15.7 dB -16.6 dB -16.6 dB -23.0 dB
10 m, 5G       0     -19.2 dB -19.0 dB -19.2 dB -19.2 dB -29.7 dB
10 m, 5G       1/4   -18.4 dB -18.1 dB -18.3 dB -18.4 dB -29.9 dB
10 m, 5G       1/2   -15.3 dB -9.2 dB  -10.3 dB -15.3 dB -29.9 dB
10 m, 5G       3/4   -19.1 dB -17.4 dB -19.0 dB -19.1 dB -28.2 dB
10 m, 2.5G     0     -19.7 dB -19.5 dB -20.1 dB -19.6 dB -33.0 dB
10 m, 2.5G     1/4   -18.9 dB -18.6 dB -19.2 dB -18.9 dB -33.0 dB
10 m, 2.5G     1/2   -15.8 dB -9.2 dB  -10.0 dB -15.7 dB -32.8 dB
10 m, 2.5G     3/4   -19.6 dB -19.3 dB -18.8 dB -19.5 dB -33.0 dB
============== ===== ======== ======== ======== ======== ========================

The pair columns are the bound at the end of EQ. Delay 0 is the design
without the stage. With the four-tap stage the best phase of every pair, on
both cables and at both rates, is delay 0. The half-symbol phase has a zero
at the band edge, as every real half-symbol delay has, which the FFE must
undo, and it is far worse than the others with the windowed sinc too.

The windowed sinc gives pair 1 at 5G at best -12.4 dB at
a quarter symbol (-12.1 dB at an eighth), 1.7 dB above the exit threshold of
-14.1 dB, and gains the other pairs at most 0.1 dB. At 2.5G and on the 10 m
cable no pair gains more than 0.2 dB. The optimum of pair 1 at 5G stays
between -15.1 and -16.3 dB at every phase. We read this as the stage filtering
symbol-spaced samples: it can move the cursors (the precursor of pair 1 at
5G falls from 0.50 to 0.34 of the peak at a quarter symbol) but not what the
sampling phase has folded into the band, which sets the optimum. The slow
joint mode of the previous sections stays as well.

Two rules were scored on the expected cursors of the filtered response:

* Mueller-Muller: the phase whose ``h(+1) - h(-1)``, per unit of the largest
  cursor, is nearest zero. It picks a half or three-quarter symbol on several
  pairs and loses up to 10 dB against delay 0.
* Largest cursor: the phase with the largest cursor per unit of input power.
  It keeps delay 0 on pair 1 at 5G and picks a half symbol on pair 2, losing
  8.9 dB there.

The decision-directed equalizer has stayed 1 to 5 dB above this bound, so
a bound above the threshold leaves no margin to find there, and the
floating-point runs were not repeated with the stage. The
stage gives pair 1 no margin and is not built. The least-squares start
(see Least-squares start) is what takes the 5G link on the 100 m channel out
of EQ.

MSE
---

Each pair keeps three averages of ``e^2``, with ``e`` clipped to
magnitudes below 1 and the square truncated to u0.16:

* ``mse_o``: ``A += e^2 - A / 2^7`` and ``mse_o = A / 2^7`` (about 128 symbols),
* ``mse_lt_o``: the same with ``2^13`` (about 8192 symbols). It holds while
  ``ctl_i.freeze[p]`` is high.
* ``mse_block_o``: the plain mean of 64 consecutive squares, new after every
  64th symbol counted from the last reset or ``ctl_i.pipe_restart``. It is
  the sequencer's jump check (sequencer note, Freeze).

All start from zero at reset and on ``ctl_i.pipe_restart``, and include the
error of a symbol two cycles after its ``sym_valid_o``.

The jump check takes the block mean rather than ``mse_o`` because it
separates a lost pair from the scatter of a healthy one best. On pair 1 of
``top_link_master_5g_long_s1``, in a run recorded for 05c8cb4 with the FFE
tracking DATA at 2^-13 (long-term MSE 0x0701 to 0x07BD), the highest value
in 200,000 DATA symbols was 0x0BBF for ``mse_o`` and 0x1076 for the block
mean, but a pair that loses its signal for two blocks lifts ``mse_o`` only
to about 0.63 of its random-decision value of 0x5555, while at least one of
its block means reaches that value. An exponential average over 32
symbols reached 0x118F on the same pair. The figures come from the soft
values and decisions that the test records (``dv/model/mse_jump_study.py``).

The sequencer leaves EQ only when both averages of every pair are under
``MSE_THRESH.EQ``, because the short-term average alone scatters by several
dB around its mean on the 100 m channel, and a pair that leaves EQ on one of
its dips carries unconverged taps into DATA (sequencer note, State changes).

Slow slicer error
-----------------

In DATA the slicer error keeps a small slow part. We measure it as the share
of the error power that lies in its mean over 128 symbols, which is about
0.8 % for white noise (``dv/model/slow_error_study.py`` on the dump of each
test, second half of DATA, with the error taken from the soft values and
codes). These runs are of a28954a, whose FFE tracked DATA at 2^-13:

=============================== ========== =========================== ============ ==========
Test                            DATA       Share, pairs 0 to 3         Largest mean Kurtosis
                                symbols                                (levels)
=============================== ========== =========================== ============ ==========
``top_link_master_5g_s1``       13,649     3.5, 2.3, 3.1, 2.8 %        0.067        2.4 to 2.9
``top_link_master_5g_long_s1``  101,157    3.2, 2.6, 3.2, 2.5 %        0.090        2.7 to 2.9
``top_link_master_2g5_s1``      12,330     1.1, 1.1, 0.8, 1.0 %        0.020        2.5 to 3.5
``top_model_short_5g_s1``       7,618      19.2, 5.5, 7.5, 2.7 %       0.026        2.4 to 2.8
``top_link_slave_p100_s1``      13,634     3.1, 1.7, 3.3, 2.4 %        0.069        2.6 to 3.2
``top_link_slave_2g5_p100_s4``  12,333     0.3, 1.0, 1.0, 0.8 %        0.021        2.9 to 4.7
=============================== ========== =========================== ============ ==========

The means are close to Gaussian (kurtosis 2.4 to 4.7 over 60 to 790 means,
against 3), their largest value is 0.090 levels, and no test made a symbol
error.

The slow part comes from the through response's tail beyond the FFE's reach.
On the 10 m channel at 5G the FFE exported by ``top_model_short_5g_s1``
leaves a through response whose taps beyond 24 symbols hold -57 dB of the
main cursor and sum to +0.019 of it, which lifts the error spectrum of pair 0
at the lowest frequencies. The partner's levels and precoded values are
white. Stopping the FFE, the canceller update or the DC estimate in DATA on
copies of the design moved the share of pair 0 on that link by at most one
point.

The slow part also comes in bursts. On pair 1 of the 100 m link at 5G, with
the FFE tracking at 2^-13, one swing of the 32-symbol mean from +0.13 to
-0.12 levels raised the short-term MSE 0x0433 over the long-term MSE, past
the capture margin, with the noise and the residual echo and NEXT at their
usual power (known issues, jump_margin_100m).

We tried a decision-directed baseline-wander loop against this residual on a
copy of the design with the FFE tracking at 2^-13 (not kept): per pair, an
accumulator of the slicer error with a step of ``2^-k`` per symbol, whose
value was subtracted from ``y`` ahead of the DFE and the receiver modulo.
Over the 3,143 block ends of ``top_link_master_5g_long_s1`` it did not
narrow the rise of pair 1's short-term MSE over its long-term MSE, which is
what makes a block end unhealthy:

====== ============ ============== ============= ======================== =====================
Seed   Step         Highest rise,  Unhealthy     Deviation of the rise,   Slicer SNR, pair 1
                    pair 1         block ends    pairs 0 to 3
====== ============ ============== ============= ======================== =====================
1      no loop      0x0433         1             111, 213, 98, 96         34.70 dB
1      2^-5         0x0384         0             108, 219, 97, 97         34.68 dB
1      2^-6         0x035C         0             110, 213, 96, 96         34.70 dB
1      2^-7         0x03F4         0             111, 212, 97, 96         34.71 dB
1      2^-8         0x0403         1             112, 212, 97, 96         34.70 dB
2      no loop      0x051B         2             112, 204, 98, 103        34.75 dB
2      2^-5         0x04E9         4             114, 202, 99, 103        34.73 dB
2      2^-6         0x04A1         4             113, 200, 98, 102        34.75 dB
====== ============ ============== ============= ======================== =====================

The loop ran in DATA only. Steps of 2^-3 and 2^-4 added loop noise (17 and
1 unhealthy block ends on seed 1, pair 1 0.7 and 0.16 dB lower), and
running it in EQ and EXCHANGE as well, behind the DFE, changed the training
and gave 0 to 41 unhealthy block ends. In ``top_link_master_5g_s1`` the
slicer SNR moved by 0.05 dB at most. In ``top_link_master_2g5_s1`` it fell
by 0.05 to 0.16 dB on every pair. In ``top_link_master_short_s2`` (10 m) it
rose by 1.2 dB on pair 0 with a step of 2^-5 (50.37 to 51.57 dB) and by 0.2
to 0.3 dB on pairs 1 and 2, and fell by 0.1 dB on pair 3, so on that link
the slow error is a real share of the error power, as the table above says.
These runs are seed 1 (seed 2 for the 10 m link) in the simulator.

The loop removes a slow mean of the error, while the rise that makes a block
end unhealthy is a slow change of the error power. Part of it is the
short-term MSE's own noise. An exponential average over 128 symbols of a
Gaussian error squared scatters by ``sqrt(2/255)`` times its mean, which is
0x00A7 on pair 1 at its slicer SNR of 34.70 dB, against a deviation of
0x00D5 of the rise. The rest is the wander of the FFE taps under the
gradient noise of the tracking step of DATA (2^-13 in these runs), whose
misadjustment comes and goes over hundreds of symbols. On a copy of the
design with ``GEAR_FFE`` ``SHIFT_TRACK`` at 15 the deviation of pair 1's
rise fell to 0x0092, 0x0099 and 0x009A on seeds 1 to 3, the estimator's own
scatter at the higher SNR, while the share of the 128-symbol mean in the
error power stayed at 2.2 to 3.2 %. On the 10 m link the same step took
pair 0's share from 23 % to 15 % and its slicer SNR up by 1.7 dB
(``top_link_master_short_s2``), so there part of the slow mean is the wander
of the taps as well. The loop is therefore not built.

The FFE tracks DATA at 2^-14, because at 2^-15 the FFE of pair 0 in a slave
at +100 ppm did not follow the sampling phase and the pair was lost in DATA
(interface specification, Register map, Reset values). In ``make test`` of
this tree the rise of pair 1 in ``top_link_master_5g_long_s1`` has a
deviation of 159 (0x009F) and reaches at most 0x0354, and every block end is
healthy. The share of the slow mean was not measured at 2^-14.

Pairs that do not follow the partner
------------------------------------

A pair can reach a low MSE in EQ while its decisions are not the partner's
symbols, and a pair can also leave TIMING without following the partner at
all. ``abt_rxeq_lock`` watches every pair for three such states, in windows
of 8,192 decisions that start on entry to EQ. It acts on the first two at the
end of a window only while the pair's ``mse_o`` is under 0x4000 (-6 dB), and
on the third only while ``mse_o`` is at or above 0xC000 (-1.25 dB).

* Inverted decisions. The pair has converged with its FFE negated, so every
  decision is the partner's symbol inverted. Its MSE and DFE taps are those
  of a healthy pair, because the DFE learned on the inverted decisions, but
  the PAM16 slicer would negate every level. Pair 1 of
  ``top_link_slave_0ppm_s1`` did this from about EQ block 1,500 on in a run
  recorded before 6474cdf, which built these checks, with a correlation of
  -1.00 with the partner's symbols in every later window, at a decision
  delay two symbols short of the other pairs.
* Own decisions. The FFE output carries nothing of the decided symbol and
  the DFE reproduces its past decisions, as in the model's decision-directed
  run of dfe_self_lock, where every FFE tap went to zero.
* Untrained. The slicer error reaches a level on most symbols, so the
  clipped MSE stays near 0 dB, above the 0x4000 under which the other two
  checks act, and its mean of ``y a`` can stay above 4.5 levels as well (5.4
  and 5.6 levels on pair 1 of ``top_link_slave_m100_s3`` at -0.2 to -0.8 dB
  in EQ, on a copy of 822601f without this check).

Polarity. A converged pair that decides the partner's symbols has a main
FFE tap that is positive and clearly the largest, unless the cable swaps the
pair's wires. Early in EQ, before a pair's first solver load, this does not
hold. The LMS FFE can carry two taps of nearly equal size and opposite sign,
and on a pair that decides right the negative one can be the larger. The
detector compares one tap per advance and keeps the largest magnitude of
each sign over the window. The expected sign is negative on a pair whose bit
of ``cfg_i.rx_invert`` (``POLARITY.INVERT``) is set and positive otherwise.
The pair is turned when the largest tap of the other sign exceeds the
largest tap of the expected sign by more than a quarter, in integer codes
of the s1.14 taps:

* expected sign positive: ``negative > positive + (positive >> 2)``
* expected sign negative: ``positive > negative + (negative >> 2)``

A turn loads the pair's FFE with its own taps negated (saturating at the
top code) through the load port, with the LMS hold of a load. The decisions turn the right way up in that advance,
and the DFE keeps its taps, which are right for both polarities. The turn
also restarts the pair's start (its open window is dropped, its solve in
flight is void and both passes are owed again), because a window identified
on the inverted decisions solves to a negated FFE, whose load would undo the
turn. A pinned pair is never turned, because a turn would negate its pin. A cable that swaps the
wires of a pair leaves that pair with inverted decisions unless software sets
its bit when the PCS reports it. With the bit set on the 100 m channel at 5G
(``top_link_swapped_5g_s1``, pair 1 swapped) the pair converged inverted and
was turned at the sixth window end, 768 blocks into EQ, the first at which its
MSE was under 0x4000. The turn owed the start both passes again, and EQ lasted
about 3,370 blocks against about 3,000 with the bit clear. The link reached
DATA with no symbol error, with the same figures under Verilator. With the bit
clear
(``top_link_swapped_clear_5g_s1``) the pair was never turned and ended EQ
deciding every symbol inverted.

The margin is needed, because a turn on any lead of the other sign also
turns pairs that decide the partner's symbols. In a slave at -100 ppm on the
100 m channel at 5G, seed 3 (``top_link_slave_m100_s3``, ``make regress``),
such a rule turned pairs 2 and 3 ten times between blocks 256 and 2,048 of
EQ, the first of them while the pair decided the partner's symbols. Every
turn voided the pair's solve in flight, so EQ reached ``LIMIT.BLOCKS``
(4,096) with the last pass of pair 3 still in the solver, and the link
returned to LISTEN. With the margin no pair of that run is turned, EQ ends
after about 3,370 blocks and the link reaches DATA. The unit tests
``rxeq_lock_ambiguous_*`` and ``rxeq_lock_margin_exceeded_*`` place a lead
on either side of the margin (table below).

A slave's pair A is pinned, so its bit sets the sign of the pin instead. The
main tap is pinned at -1.0 where the bit is set, the start solves the other
taps around that pin, and the training sample of the timing detector is
negated (Adaptation, Slicers and Least-squares start above). The pair then
trains as on a cable that does not swap it, and its largest tap, the pin,
has the expected sign. We ran pair 0 of a slave swapped on the 100 m channel
at 5G, seed 1, in the simulator (``make test``). With its bit set
(``top_link_swapped_slave_pair_a_5g_s1``) the link reached DATA with no
symbol error, with pair 0 within 0.10 dB of its model (figures of
``make test`` of this tree). In that run pair 1
had not trained when LISTEN ended and was restarted on AGC entry and again
in EQ (Start-up above, Untrained below). With the bit clear
(``top_link_swapped_slave_pair_a_clear_5g_s1``) pair 0 decided all 256
symbols of the check inverted, and the other pairs all 256 right.

========================================= ====== ====== ====== ====== ============
Slicer SNR in DATA, dB                    Pair 0 Pair 1 Pair 2 Pair 3 Model pair 0
========================================= ====== ====== ====== ====== ============
``top_link_slave_0ppm_s1``                37.17  35.24  38.07  37.30  37.33
``top_link_swapped_slave_pair_a_5g_s1``   37.34  35.34  38.02  37.84  37.44
========================================= ====== ====== ====== ====== ============

Own decisions. The detector correlates each training decision with the FFE
output of its own symbol, ``C = mean(y(n) a(n)) / 9`` in levels (``y`` to
s7.4, window mean truncated). It takes ``y`` from the DFE's own delay of two
advances and delays it by one more. For a pair that follows the partner ``z`` is
``a`` plus a small error, and the feedback of past decisions does not
correlate with a white training symbol, so ``C`` is close to 9 levels on
any channel. If ``C`` is under 4.5 levels the pair restarts:

* its FFE returns to the unit impulse at tap 10 (its pin of -1.0 there on
  a pinned pair with its bit set) and its DFE to zero, with
  the LMS hold of a load,
* its tracking steps end and the start owes it ``START_PASSES`` windows
  again. A window of that pair in identification is dropped and opened
  again after ``START_PRIME`` advances, and a solve of it in flight is not
  loaded. ``start_done_o`` stays low until the pair's new loads are given,
  so the sequencer cannot leave EQ in the meantime.

Untrained. A pair whose ``mse_o`` is at or above 0xC000 at four window ends
in a row restarts in the same way, whatever its mean of ``y a``. The count
starts on entry to EQ and again after each restart, so a restarted pair has
four windows (32,768 symbols) to train before the next one. A pair that
trains slowly can sit near -1.25 dB for a few windows after TIMING (pair 1
of ``top_link_slave_p100_s4``, restarted on AGC entry, read -0.3, -1.2 and
-2.9 dB at EQ blocks 0, 256 and 512 before it followed the partner), which
is why one window end is not enough.

The count of a pair is cleared in the block (``abt_rxeq_lock``) and in the
model (``dv/model/abt_rxeq.py``) alike:

* at the window end of a restart of an untrained pair,
* at every window end where ``mse_o`` is under 0xC000. A restart by the mean
  and a turn both need ``mse_o`` under 0x4000 at their window end, so the
  count is zero after either, although neither action clears it itself,
* when the state leaves EQ (``run_i`` low), so every count runs from the
  entry to EQ. The model clears its counts on that entry.

``rxeq_restart_untrained_between_s4`` places a restart by the mean between
untrained windows. Pair 1 sees noise alone (2.0 rms in units of ``eq_i``)
and is frozen from the entry to EQ, so ``mse_o`` reads 0xEA5B and 0xE3C1 at
the first two window ends. Its input is cut 64 symbols into the third window
and the freeze ends 256 symbols later. The DFE then starts from zero behind
a dead line and locks onto constant decisions, and at the third window end
``mse_o`` is 0x000A with a mean of zero, so the pair restarts by the mean.
We froze the pair because a DFE that had adapted on the noise settled
differently in the block and in the model (0x4D9A against 0.0 at that
window end), and the block then did not act. The noise returns 64 symbols after
the restart, the count runs 1, 2 and 3 at window ends 4 to 6, and the pair
restarts again at window end 7. Both restarts come one advance after the
model's window ends, the other pairs decide every symbol right and
``start_done_o`` stays low, as in the model, because the noise pair never
gets its passes. A count kept through the third window end would restart
the pair at window end 5 instead. A copy of the RTL with that fault (a
deliberate test bug, run by hand and not kept) fails the test there (EQ
advance 40,961), and a model changed the same way fails
``gen_restart_vectors.py``, whose expected restarts are those of this
section. ``model_rxeq_lock`` makes the same check on the model alone, and it
fails on another of its assertions (known issues, model_rxeq_lock).
``rxeq_restart_untrained_between_s4`` passed in ``make test`` of ad71271, and
``make coverage`` of the same commit ran it under Verilator with none failing
(README, CI time).

Both actions are taken in the cycle after the window end and only while
the state is still EQ. In the cycle of a restart ``start_done_o`` is held
low as well, so an EQ exit cannot meet it. A restart wins over a turn in
the same window. ``C`` does not see an
inverted pair, because its decisions are made from its own FFE output, and
neither check sees a pair that follows the partner at another decision
delay, which the deskew unit absorbs. No register shows either event. A
sticky status bit per pair, set by a restart or a turn, would let software
count them.

======================================== ========================================================
Test                                     Checks
======================================== ========================================================
``rxeq_lock_trained_s1``                 DFE, MSE and detector at 5G on the partner's PAM2
                                         through five cursors, DFE loaded with the post-cursors,
                                         positive main FFE tap: no restart and no turn
``rxeq_lock_forced_2g5_s2``              the same chain at 2.5G on a line of noise alone, DFE
                                         loaded to repeat the decision 24 symbols back: a
                                         restart at every window end
``rxeq_lock_inverted_s3``                the trained channel with the line and the FFE taps
                                         negated: every decision inverted, a turn at every
                                         window end
``rxeq_lock_cable_s4``                   the expected sign negative and the FFE taps negated
                                         behind the trained channel: every decision right, no
                                         turn
``rxeq_lock_cable_inverted_s5``          the expected sign negative and the line negated behind
                                         positive FFE taps: every decision inverted, a turn at
                                         every window end
``rxeq_lock_untrained_s6``               a line of noise alone at 8 levels rms behind a DFE that
                                         starts at zero: MSE near -0.3 dB and a window mean near
                                         5.8 levels, a restart at the fourth window end after
                                         the detector's run was cut and at every fourth after it
``rxeq_lock_ambiguous_s7``               the trained channel behind FFE taps of 0.75 at the main
                                         tap and -0.825 three taps later, a lead of 1.1 within
                                         the quarter margin: no turn
``rxeq_lock_ambiguous_cable_s8``         the same with the expected sign negative and both taps
                                         negated: no turn
``rxeq_lock_margin_exceeded_s9``         the taps of ``_ambiguous_s7`` with a lead of 1.35,
                                         beyond the margin: a turn at every window end
``rxeq_lock_margin_exceeded_cable_s10``  the same with the expected sign negative and both
                                         taps negated: a turn at every window end
======================================== ========================================================

Each test checks every window mean, restart and turn against the bench's own
pairing of ``y`` with the sent symbol (or with the decision of the forced
lock), and every block MSE. The decisions that differ from the sent symbols
are counted and printed but not checked. The detector stays on whatever the
bench shows, so each window repeats the action. A copy of the detector that
ignores the expected sign fails ``rxeq_lock_cable_s4`` and
``rxeq_lock_cable_inverted_s5`` (run by hand). The ten tests passed in
``make test`` of ad71271, and ``make coverage`` of the same commit ran them
under Verilator with none failing (README, CI time).

Timing
------

Outputs wait for 64 advances after reset (priming), because the data registers
are not reset. Until then ``sym_valid_o`` stays low and neither LMS nor MSE
runs.

===================================================== ======== ========= ===========
Path                                                  Advances 5G cycles 2.5G cycles
===================================================== ======== ========= ===========
``eq_i`` of ``x(n)`` to outputs from ``y(n)``         7        8         15
main sample ``x(j)`` to soft value of symbol ``j``    17       18        35
===================================================== ======== ========= ===========

``sym_valid_o``, ``slicer_err_valid_o`` and ``ted_valid_o`` are one cycle high
after each advance once primed. The outputs hold until the next advance.

Ports
-----

========================= ===== ==============================================================
Port                      Dir   Function
========================= ===== ==============================================================
``eq_i``, ``eq_valid_i``  in    AGC output of each pair, one symbol per cycle with the valid
``rx_precode_i``          in    precode announcement, taken with ``rx_strobe_i``
``rx_strobe_i``           in    common deskewed strobe
``soft_o``, ``code_o``    out   soft value and decision of each pair, with ``sym_valid_o``
``slicer_err_o``          out   slicer error, with ``slicer_err_valid_o``
``ted_sample_o``          out   pair A output for the timing detector, with ``ted_valid_o``
``ted_decision_o``        out   pair A decision for the timing detector
``modulo_active_o``       out   the pair slices precoded symbols
``mse_o``, ``mse_lt_o``   out   short- and long-term MSE of each pair
``mse_block_o``           out   mean square error of each pair's last 64 symbols
``dfe_taps_o``            out   DFE taps in s3.10, ``[pair][k-1]`` is ``b_k``
``ffe_taps_o``            out   FFE taps in s1.14, ``[pair][k]`` is ``c_k``
``ffe_load_i``            in    load ``ffe_load_taps_i`` into every FFE
``start_done_o``          out   the least-squares start has given its last load in this EQ
``timebase_i``            in    ``blk_start`` (deskew delays), ``rate``
``ctl_i``                 in    ``state``, ``role``, ``ffe_adapt``, ``dfe_adapt``, ``mu_ffe``,
                                ``mu_dfe``, ``freeze``, ``tim_mode``, ``dfe_export``,
                                ``pipe_restart``
``cfg_i``                 in    ``deskew_delay``, ``rx_invert``, ``lms_only`` and
                                ``shift_track`` of ``gear[GEAR_FFE]`` and ``gear[GEAR_DFE]``
========================= ===== ==============================================================

Multipliers
-----------

The FFE has 32 multipliers of 15 x 14 bits per pair (128), its LMS 4 of
12 x 13 per pair (16), and the MSE one 12 x 12 square per pair (4). The
channel identification of the start (``abt_rxeq_ident``) has one
12 x 12 square, and the solver has eight 24 x 22 multipliers. The
detector products of pair A are 15 x 6 and do not count.

The s5.11 input (converter note, Equalizer input range) widens only the FFE.
Each pair's delay line of 39 samples, the 16 pair sums and 4 partial sums of
the filter, and the 4 LMS samples and gradients each gain one bit, 67
flip-flops a pair and 268 in all, and the filter and LMS multipliers grow by
one bit of the sample. The LMS steps are clipped to the span of a tap (see
Adaptation), so their width does not depend on the input. The start's
identification stays in s4.11 (see Connection).
Synthesized alone by the script of ``make synth`` at 400 MHz on the slow
corner on a28954a, before the steps were clipped, one ``abt_rxeq_ffe`` came
to 3,157 um2 with 2,240 flip-flops and 65.5 ps of setup slack (into
``grad_q``), against 2,984 um2, 2,170 flip-flops and 85.5 ps with the s4.11
input, so the four pairs added about 690 um2 and 280 flip-flops there.

Verification
------------

``dv/unit/rxeq/tb_abt_rxeq.sv`` runs the four pairs and the deskew unit on
input from ``gen_rxeq_vectors.py``. It has two modes, synthetic channels with
the precode switch and data, and blind training on a committed cable plant.

In the synthetic mode each pair has its own six-tap ISI channel
(main cursor about 0.65), noise of 0.04 level units and its own arrival skew
(3, 0, 11 and 7 symbols). The partner sends 8000 PAM2 symbols and then 3000
PAM16 symbols precoded with the DFE taps that the hardware exported. The
script's equalizer runs the same algorithm on the same channels, with the
filter, LMS and MSE in the formats of this note. The bench checks:

* every decision from symbol 1000 on, against the transmitted codes, across
  the precode switch of all four pairs,
* the pair offsets found from the decisions against the arrival skews, and the
  deskew delays taking effect at the block boundary,
* the exported DFE taps against the post-cursors of the exported FFE convolved
  with the channel (within 0.03), and the main cursor and precursors,
* MSE over the last 2048 training and data symbols and the long-term MSE at
  the end of training. One pair's figure scatters by about 0.5 dB between two
  runs of the same algorithm, so each pair must be within 1.5 dB of the
  reference and the mean of the four pairs within 0.5 dB,
* FFE initialization, freeze of pair B, the snapshot load and the DFE hold
  after the export.

With ``+channel=ref100m`` or ``+channel=short10m`` the partner sends PAM2
through pair ``p`` of the committed through response, with the echo and NEXT
responses left at -50 dB, the ADC noise of the channel metadata and ADC
rounding. The AGC gain is fixed at the target of the Start-up table, and the
arrival skews are as above. The bench drives the control word of TIMING (FFE
only) for 3,072 symbols and then EQ, with ``mu_ffe = 11``, ``mu_dfe = 11`` and
``tim_mode`` at ``TIM_TRACK``, so pair A keeps its main tap. There is no data
section. The script runs the same training in the same formats, including the
pipeline delay of the LMS updates (an error reaches the FFE output 10 symbols
and the DFE output 6 symbols after its own). Each pair of the script starts
at the sample that the hardware takes in its first advance, runs no LMS and
no MSE for the 64 advances of priming, and counts its LMS phases from that
first advance. The hardware input of a pair is cut at its decision delay,
which the script finds from its own decisions, so it trains again until the
delays hold (at most three times). The symbol at which decisions
settle moves by thousands of symbols when the LMS start moves by a few, so the
bench checks every decision of the second half of training, and from 256
symbols after the reference's last wrong decision if that is later. It also
checks the pair offsets, pair A's main tap, and the MSE over the last 2,048
symbols and the long-term MSE with the tolerances above. The MSE window ends
64 symbols before the end of training, because the last input samples are
still in the pipeline when the input ends.

Two plusargs lengthen a plant run: ``+symbols=N`` trains for N symbols (up to
about 262,000), and ``+gear2=N`` changes both steps to 2^-12 from input
symbol N on, in the bench and in the script.

``rxeq_ted_s1`` drives the slicer of one pair in data mode with 20,000 random
FFE outputs, a quarter of them near the saturation at 31 levels, and checks
``ted_decision_o`` and ``ted_sample_o`` against a model in the bench.

======================= ========= ==== ==== ====== ================= =================
Test                    Plant     Rate Seed Result Largest pair diff Largest mean diff
======================= ========= ==== ==== ====== ================= =================
``rxeq_5g_s1``          synthetic 5G   1    pass   0.53 dB           -0.22 dB
``rxeq_5g_s2``          synthetic 5G   2    pass   0.51 dB           0.07 dB
``rxeq_2g5_s3``         synthetic 2.5G 3    pass   -0.73 dB          -0.27 dB
``rxeq_ref100m_5g_s4``  100 m     5G   4    pass   1.45 dB           0.36 dB
``rxeq_ref100m_2g5_s5`` 100 m     2.5G 5    pass   -0.35 dB          -0.08 dB
``rxeq_short10m_5g_s6`` 10 m      5G   6    pass   0.44 dB           -0.06 dB
``rxeq_ted_s1``         none           1    pass
======================= ========= ==== ==== ====== ================= =================

The differences are MSE of the hardware against the reference, over the
measurements of each test (training, data and long-term, or training and
long-term on a plant), negative where the hardware is lower. The vector seed is
the test seed, so both simulators train on the same vectors (``make test``),
and the six tests above gave the same figures under Verilator.

Pair 2 of ``rxeq_ref100m_5g_s4``, whose two largest cursors are nearly
equal, ends 1.45 dB above its reference, close to the window, so the
decision-directed training on the 100 m channel leaves the two apart by up
to that much. We also ran the 10 m run and the 100 m run at 2.5G by hand on
seeds 1 to 8 in the simulator. All passed, with the largest pair difference
0.60 dB on the 10 m channel and 1.37 dB on the 100 m channel (seed 4). On
the 100 m channel the FFE is still converging at the end of the test, and
the reference itself moves by up to 3.2 dB per pair when its LMS start is
shifted by a few symbols. The 10 m plant test runs at 5G only.

Plant-mode MSE of the hardware over the last 2,048 symbols of training, seed 4,
with pair A pinned, on bd26e08:

================================ ======== ======== ======== ========
Run, 5G                          Pair 0   Pair 1   Pair 2   Pair 3
================================ ======== ======== ======== ========
100 m, 40,000 symbols            -2.7 dB  -2.2 dB  -0.3 dB  -9.3 dB
100 m, 256,000 symbols, gear 2   -10.3 dB -10.0 dB -12.6 dB -13.7 dB
10 m, 40,000 symbols (seed 6)    -17.6 dB -16.9 dB -15.2 dB -17.3 dB
10 m, 256,000 symbols, gear 2    -20.4 dB -22.3 dB -17.9 dB -19.8 dB
================================ ======== ======== ======== ========

The long runs use ``+symbols=256000 +gear2=20480``, which is the EQ state of
the register defaults. On the 100 m channel they met every check. On the
10 m channel every decision was right, but the hardware was 1.8 to 2.8 dB
below the reference on every pair, so the run failed the MSE tolerance. Those
runs were made before the reference started where the hardware starts, and
over 256,000 symbols the hardware's least-squares start loads pairs 1 to 3,
which the script does not model. They have not been repeated.

Open points
-----------

* On the 100 m channel at 5G pair 1 does not reach the EQ exit threshold of
  -14.1 dB within the EQ state by LMS alone, and neither a gradient scheme
  that we studied nor a fractional-delay stage gives it margin (see
  Adaptation schemes against the EQ state and Fractional-delay stage). The
  least-squares start
  reaches DATA with zero symbol errors in the reference model on seed 3. The
  start fails on a pair whose decisions do not follow the partner when its
  window opens. Such a pair is restarted or turned (see Pairs that do not
  follow the partner), but a restart late in EQ may leave too few blocks for
  its new passes.
* On the 100 m channel at 5G the slowest pair of 32 made its last wrong
  decision at symbol 37,491 of 40,000, and half the pairs had not reached
  -10 dB. The EQ state limit must allow for that, and a faster FFE start is
  still wanted.
* The AGC target depends on the cable, because pair A's main tap is pinned at
  1.0 and the AGC measures the mean magnitude.
