Timing recovery
===============

``abt_timing`` is a second-order loop on pair A. A Mueller-Muller detector
compares pair A's samples with their decisions, a proportional path and a
frequency integrator drive a phase accumulator, and the top 10 bits of the
accumulator are ``phase_code_o``. A code step is 1/1024 of a ``clk_i`` period
(interface specification, Number formats), so a symbol spans 1024 codes at 5G
and 2048 at 2.5G, and the code wraps once per ``clk_i`` period. A larger code
samples later.

In training the detector sample is pair A's FFE input at the main tap, and in
data mode it is the wrapped FFE output with the unwrapped decision (receive
equalizer note). The equalizer negates the training sample where pair A's
main tap is pinned at -1.0 (bit 0 of ``POLARITY.INVERT`` set), so the loop
itself makes no assumption about pair A's sign. The training sample is taken
ahead of the FFE and DFE because behind them the detector has no slope, and
the loop would drift with the taps.

Loop equations
--------------

With ``y`` the detector sample (``ted_sample_i``, s7.7) and ``d`` the decision
(``ted_decision_i``, an integer level) of consecutive symbols:

* detector: ``t(n) = y(n) d(n-1) - y(n-1) d(n) - 256 T``, in units of 2^-7
  squared levels, with ``T`` the signed ``cfg_i.ted_target`` while
  ``ted_train_i`` is high and 0 otherwise,
* proportional step: ``p(n) = round(t(n) * 2^(16 - kp))``,
* integrator step: ``i(n) = round(t(n) * 2^(16 - ki))``,
* rate factor: ``r = 1`` at 5G and ``r = 2`` at 2.5G (``timebase_i.rate``),
* frequency: ``f += r * i(n)``, saturating at +-(2^19 - 1),
* phase: ``phase += f`` in every cycle with ``timebase_i.sym_en``, plus
  ``r * p(n)`` once per detector output.

``kp`` and ``ki`` are ``ctl_i.tim_kp`` and ``ctl_i.tim_ki``. Both steps round
half up and are clipped to +-(2^19 - 1) before use. The shifts are sampled with the
detector difference, one cycle before the steps are formed, and the half LSB of a shift past
16 is added there. The phase accumulator has
30 bits and the frequency 20 bits (``FREQ_W``), both with an LSB of 2^-20 of a
code, so the frequency is in codes per symbol. 1 ppm is 1073.7 LSB at 5G and
2147.5 LSB at 2.5G, and the range is about +-488 ppm and +-244 ppm. The rate
factor keeps the gains per symbol equal at both rates, so the margins below
hold at 2.5G.

A symbol sampled early gives ``t > 0`` on average, which raises the code. A
detector output reaches the phase accumulator six cycles after its
``ted_valid_i``, and ``phase_code_o`` one cycle later.

Modes
-----

================= ========================================= ============================ ============
``tim_mode``      Phase                                     Frequency                    Lock detect
================= ========================================= ============================ ============
``TIM_OFF``       held at ``cfg_i.phase_code``              held                         cleared
``TIM_ACQUIRE``   frequency and proportional step           estimate, integrates, search runs
``TIM_HOLD_FREQ`` frequency only                            held                         held
``TIM_TRACK``     frequency and proportional step           integrates                   runs
``TIM_PHASE``     frequency and proportional step           held                         held
================= ========================================= ============================ ============

In ``TIM_OFF`` the accumulator is loaded with ``cfg_i.phase_code``, so the loop
starts from the programmed code. In ``TIM_HOLD_FREQ`` the partner is silent,
so the detector is ignored and the phase keeps advancing at the held
frequency. While ``ctl_i.freeze[0]`` is high the loop behaves as in
``TIM_HOLD_FREQ``.

``freq_load_i`` loads ``freq_load_value_i`` into the frequency in any mode and
wins over the integrator. The phase carries on from its live value.

On entry to LISTEN (``ctl_i.pipe_restart`` with ``ctl_i.state`` LISTEN) a
slave acquires as after reset. The frequency is set to zero, the lock run
and lock are cleared, the search starts again from its first candidate and a
new phase-first period begins. A fallback reaches LISTEN with the lock and
frequency of the old link, and the lock alone would otherwise end the new
LISTEN at the first ``cmd.proceed``, before pair A's equalizer and the AGC
have trained there. The phase carries on from its live value.

``TIM_PHASE`` trims the phase on the held frequency. A slave uses it in
TIMING, where the partner transmits again after the slave's own training.
``TIM_TRACK`` entered from ``TIM_HOLD_FREQ`` or ``TIM_PHASE`` runs under the
tracking guard below. A phase-first period that ran in ``TIM_PHASE`` is not
repeated when ``TIM_TRACK`` follows.

Phase first
-----------

Each time the detector comes on (``TIM_ACQUIRE``, ``TIM_TRACK`` or ``TIM_PHASE`` with
``ctl_i.freeze[0]`` low) the proportional path runs alone for 8,192 symbols,
and only then does the integrator join. The frequency is held meanwhile.

The detector is decision-directed. When the phase moves more than about half
a symbol past the pulse peak the decisions slip by a symbol, and a late sample
then reads as early. On the 100 m cable the plain Mueller-Muller zero lies
about a fifth of a symbol past the peak, so the late side of the S-curve is
narrow. An integrator that winds up on the first phase error, while the
equalizer is still converging, drives the phase across it, and the loop slips
on to its frequency limit.

Acquisition
-----------

``TIM_ACQUIRE`` adds three steps to the loop, all aimed at a partner whose
offset moves the phase towards the late side of the detector.

* The proportional shift is ``kp - 1`` during the phase-first period, so the
  held frequency leaves half the phase error. At 100 ppm that is about
  0.05 UI instead of 0.1 UI. A shift of ``kp - 2`` would leave too little
  phase margin at 5G (Gains).
* Over the second half of the phase-first period (symbols 4,096 to 8,191) the
  proportional steps are summed. The phase holds still against the partner
  there, so their mean is the remaining frequency error, and it is added to
  the frequency as the integrator joins. The integrator then starts within a
  few ppm of the offset. The estimate is only right when the period holds the
  phase. With the ring gears below (``kp`` 12) a 200 ppm offset slips, and
  the estimate is far off.
* At 5G, an acquisition whose frequency ends four lock windows in a row
  beyond 15/16 of its range (458 ppm) restarts from the next candidate of a
  search: -107,374 LSB (partner 100 ppm fast), then +107,374 (100 ppm slow),
  then 0, and so on. The restart loads the candidate, begins a new
  phase-first period and clears the lock run.

The search is there for the start-up of pair A's equalizer. At 5G the
equalizer needs up to about 40,000 symbols before its decisions are right
(receive equalizer note, Start-up), and until then the detector leans towards
a late sample. A slow partner moves the phase early, against that lean, and
the loop holds it while the equalizer converges. A fast partner moves the
phase late, the decisions slip, and the frequency runs to its limit. From the
right candidate the offset left is a few ppm, and the acquisition
goes on as at 0 ppm. At 2.5G the decisions settle within about 3,300 symbols,
inside the phase-first period, and a ringing loop at 200 ppm reaches 15/16
of the 2.5G range, so the search runs at 5G only.

Lock detect
-----------

Lock asks for two things: the phase holds against the partner, and the
frequency is still. The loop measures both over windows of 1024 symbols while
the integrator runs. For each window it sums the detector outputs ``t(n)``
and the frequency term of every symbol, and takes their means.

* The phase holds in a window when the mean of ``t(n)`` lies within 1,024 LSB
  of zero. Because ``t(n)`` already has the target taken off, this is the
  band around the lock point, on either side of the Mueller-Muller zero. With
  ``Kd`` near 15.9 (Gains) it is about 0.06 UI.
* A window that ends with the frequency at either limit, or in which the
  integrator clipped, never counts, because a clipped integrator is still
  (``timing_limit_s1``).
* A run starts with a window in which the phase holds, and its frequency mean
  becomes the reference. The next windows join the run while the phase holds
  and their frequency mean stays within ``cfg_i.lock_threshold`` LSB of the
  reference. At 2.5G the band is twice ``cfg_i.lock_threshold``, so the
  register means the same ppm at both rates.
* ``lock_o`` rises in the cycle after the end of the eighth window of a run,
  where the window's sums are judged, so the phase and the frequency must
  hold for 8,192 symbols. A window that fails starts a new
  run with itself as the reference, or with no run if its phase did not hold.
* While locked, a window keeps the lock as long as its phase holds and the
  frequency is off its limits and did not clip. A window that fails clears
  the lock.

The phase test is what makes the lock sound. A decision-directed loop can
hold a wrong frequency while its phase slips, and the frequency alone then
looks quiet (known issues, slave_timing). A slipping phase sweeps the
detector's S-curve, whose mean reaches several thousand LSB, so no run of
eight windows passes. The band is wide against the noise of a window mean,
which had a standard deviation of about 250 LSB in LISTEN of
``top_link_slave_0ppm_s1`` at 5G (read with a probe that is not part of the
testbench) and under 100 LSB in the unit bench.

The frequency test takes window means because the integrator wanders while
the phase holds. The proportional path carries the difference, so the
frequency at a window end can be a ppm or more away from the partner in a
loop that tracks well. With a target away from the detector zero the wander
grows, so a test on the frequency at each window end would not lock
``timing_target_s1`` and ``timing_2g5_target_s2`` within acquisition. We keep
the reference at the start of the run, not at the previous window, because a
ringing loop is nearly still at the peak of an overshoot, and a
window-to-window test lets lock rise there.

Windows count symbols (cycles with ``timebase_i.sym_en``) in ``TIM_ACQUIRE``
and ``TIM_TRACK`` with ``ctl_i.freeze[0]`` low, after the phase-first period.
A window in progress is dropped when the loop leaves those modes, and the lock
is held meanwhile. A restart of the search, a trip of the tracking guard or
the entry to LISTEN clears the run and lock. The detector is cleared in
``TIM_OFF`` and held in ``TIM_HOLD_FREQ`` and while pair A is frozen.

Tracking guard
--------------

A slave resumes tracking from a held frequency in two places: in EQ, from
the value held since LISTEN, and in DATA after a restore or a capture, from
the stored or frozen one. Both are within a few ppm of the partner. In the
first cycle of ``TIM_TRACK`` after ``TIM_HOLD_FREQ`` or ``TIM_PHASE`` the unit
keeps the frequency as the guard value, and a ``freq_load_i`` while tracking
replaces it. While lock is high, the mean frequency of every lock window whose
phase held replaces it as well, so that a partner drifting within its range is
followed (``timing_drift_s4``, +95 to +80 ppm). From then on, in every cycle of ``TIM_TRACK`` in which the frequency lies
more than 10,737 LSB (10 ppm at 5G, 21,474 LSB at 2.5G) from the guard value,
the frequency is set back to the guard value, the phase-first period starts
again and the lock run is cleared, as after a search restart. The guard ends
when the mode leaves ``TIM_TRACK``. A ``TIM_TRACK`` entered from any other
mode is not guarded.

The guard is there for a loop that resumes tracking on wrong decisions of
pair A. Such a loop can run its frequency to the limit and slip the phase by
many symbols, so that no pair converges. With the guard the frequency cannot
leave the band. A loop that tracks on right decisions stays within about
3 ppm of its held value (known issues, slave_timing), far inside the band.

The phase trim of TIMING
------------------------

A slave keeps the equalizer taps that LISTEN trained over its entry to AGC
(receive equalizer note, Start-up), so in TIMING pair A decides the partner's
symbols as soon as the partner's signal reaches the detector. ``TIM_PHASE``
then pulls back the drift of the held frequency since LISTEN with a detector
that has its slope. Until that signal arrives, the detector sees the silence
of NEXT through the receive path, its Mueller-Muller part is zero and the
target alone moves the phase early, by about 0.2 UI in the first 1,000
symbols of TIMING at 5G. The proportional path takes this back with the
drift.

The trim needs pair A's decisions to be right. With wrong decisions the
target stands alone against a Mueller-Muller part that they shrink, and the
phase walks a whole symbol early before it settles. A probe that unwraps the
phase code (not part of the testbench) shows the trim on
``top_link_slave_0ppm_s6`` of 1a2c895:

====================== =========== =========== =========== =============
Equalizer on AGC entry Entry to    Lowest in   End of      Pair 1, first
                       TIMING (UI) TIMING (UI) TIMING (UI) EQ block
====================== =========== =========== =========== =============
LISTEN taps kept       -0.43       -0.63       -0.39       -8.2 dB
====================== =========== =========== =========== =============

The probe read the phase every 1,024 symbols (256 in TIMING), in UI from an
arbitrary origin, and it was -0.32 UI when lock rose in LISTEN. Pair 1 is
given at the first EQ block.

Pair A's short-term MSE is no gauge of its decisions in TIMING. In the run
above it stayed between -0.3 and -2.8 dB through TIMING, while the detector
pulled the phase back to its target with the decisions right, and fell to
-15 dB only once the least-squares start had loaded in EQ. A hold
of the proportional path until that MSE falls under a level would therefore
hold it through TIMING and leave the drift since LISTEN in place, which is
what the trim is for. A bound on the sum of the proportional steps from the
end of the hold was tried on a copy of the unit of an earlier tree, while the
equalizer still restarted on a slave's entry to AGC, and not kept, because it
parks the phase where wrong decisions push it.

Detector target
---------------

The plain Mueller-Muller detector settles where the first post-cursor and
pre-cursor of pair A are equal. On the 100 m channel at 5G that point lies
late, and the equalizers of the other pairs do not train there (see below).
The target moves the lock point to where the detector mean equals
``256 T``, which is the first post-cursor less the first pre-cursor, times
the mean of ``y(n) d(n)`` and 2^7. The AGC holds the mean magnitude of the
equalizer input, so a constant target stands for a fixed share of the main
cursor. The top level sets ``ted_train_i`` while pair A's modulo is off, so
the target applies with the training detector (the FFE input at the main
tap) and not with the data detector, which sits behind the trained FFE and
has its zero at the trained phase.

We chose the reset value of ``TIMING.TED_TARGET`` from the through response
of pair 0 of the 100 m channel at 5G, interpolated as the testbench does:

* The Mueller-Muller zero lies 0.38 UI after the phase of the master tests,
  which samples every symbol at its main cursor (pairs 0 and 3; pair 1 at
  0.19 UI and pair 2 at -0.27 UI).
* At the phase of the master tests the first post-cursor less the first
  pre-cursor is 0.437 of the main cursor.
* The mean of ``y(n) d(n)`` is about 110 squared levels at the AGC target
  (Gains), and the mean magnitude that the AGC holds changes by less than
  1 % across these phases.

So the detector mean at the master's phase is 0.437 x 110 x 128, about
6,190 LSB, or 24 units. One unit is about 0.015 UI. Other cables need their
own value, as ``AGC.TARGET`` does.

The lock point still moves with pair A's gain and with its wrong decisions,
which shrink the detector mean but not the target. In the slave runs on the
100 m channel at 5G (section Verification) the sampling phase against the
partner's symbols, as the testbench notes it, lay between -0.095 and -0.050 UI
at the end of LISTEN and between -0.073 and -0.065 UI at the end of EQ. The
target is not scaled by ``y(n) d(n)``. That product stays large while the
decisions are wrong, because they follow the sample, so early in LISTEN a
scaled target would push the phase early without a detector slope to hold it.

A target away from the detector zero costs lock time. Away from its zero the
detector output carries more data-dependent ISI, and the frequency wanders
more. In the unit bench at +-100 ppm with a target of 8 (0.126 UI before the
zero of its pulse) the phase settles within 0.004 UI of the target, and lock
rises later than at the zero (section Verification, ``timing_target_s1`` and
``timing_2g5_target_s2``).

Gains
-----

For PAM2 at +-9 and a raised-cosine pulse with roll-off 0.5 the detector gain
``Kd`` is 15.9 LSB of ``t`` per code of phase error at 5G. On the 100 m cable
at 5G the training detector sees a main cursor of about 1.36 level per unit
symbol (the mean of ``y(n) d(n)`` in LISTEN of ``top_link_slave_0ppm_s1`` is
about 110 squared levels, read with a probe that is not part of the
testbench), and the slope of that pulse at the detector zero gives ``Kd``
near 15, close to the figure the margins below use. Per symbol the
proportional gain is then ``Kd * 2^(-4 - kp)``, about ``2^-kp``, and the
integral gain about ``2^-ki``. Larger pulse slopes raise the detector gain in
proportion.

The loop delay is set by the canceller pipeline. A phase code reaches the
detector through the whole receive path:

============================================= ========= ===========
Stage                                         5G cycles 2.5G cycles
============================================= ========= ===========
front end, code to the sample it sets         1         2
converter input                               2         4
canceller sum, ``rx`` to ``r``                297       356
AGC                                           2         4
equalizer, main sample to detector outputs    18        35
this unit, ``ted_valid_i`` to the code        7         7
total                                         327       408
total in symbols                              327       204
============================================= ========= ===========

The front end slot is what we assume for the analog front end model. Because
the delay in symbols is longest at 5G, 5G sets the gains.

We take the margins from the linearized loop, with the open-loop gain
``L(z) = (Kp + Ki / (1 - z^-1)) z^-D / (1 - z^-1)`` and ``D`` the delay in
symbols. The gears below keep ``ki = 2 kp + 2``, which gives a damping factor
of 1.0. The bandwidth is the -3 dB frequency of the closed loop.

=================== ==== ==== ============ ===== ===== ============ ======= ==============
Gear                kp   ki   5G crossover 5G PM 5G GM 5G bandwidth 2.5G PM 2.5G bandwidth
=================== ==== ==== ============ ===== ===== ============ ======= ==============
Acquisition, first  9    none 124 kHz      54    7.9                67
Acquisition         10   22   64 kHz       58    13.6  117 kHz      65      48 kHz
Tracking, training  11   24   32 kHz       67    19.8  46 kHz       70      21 kHz
Tracking, DATA      12   26   16 kHz       72    25.9  21 kHz       73      10 kHz
=================== ==== ==== ============ ===== ===== ============ ======= ==============

Phase margins (PM) are in degrees and gain margins (GM) in dB, computed with
``Kd`` of 15.9. "Acquisition, first" is the phase-first period of
``TIM_ACQUIRE`` with the proportional path alone at ``kp - 1``, which has a
gain margin of 12.0 dB at 2.5G. With ``kp - 2`` (shift 8) the 5G margins
would be 17 degrees and 1.9 dB.

The gears map onto ``GEAR_TKP`` and ``GEAR_TKI`` as ``shift0``, ``shift1`` and
``shift_track``. At 200 ppm the testbench reaches lock within 35,840 symbols,
because the phase-first period comes first and the frequency must then hold
for eight windows. The acquisition gear
(``dur0`` of 16 is 16,384 symbols) can therefore end before lock, and lock then
rises in the tracking gear. With the acquisition gear the frequency term moves
by more than 256 LSB in some lock windows at the testbench noise, and the lock
then falls again. We use a ``lock_threshold`` of 1024 (about 1 ppm). Note that a gear of kp 4
or ki 10 is far outside the stable range at this delay, and the frequency runs
to its limit.

Ports
-----

===================== ===== ====================================================
Port                  Dir   Function
===================== ===== ====================================================
``ted_sample_i``      in    pair A equalizer output, s7.7, with ``ted_valid_i``
``ted_decision_i``    in    pair A decision, integer level
``ted_train_i``       in    the sample is the training detector's, so the target applies
``phase_code_o``      out   sampling phase, 1/1024 of a ``clk_i`` period per step
``freq_o``            out   frequency term, signed, 2^-20 code per symbol
``lock_o``            out   lock, the phase held and the frequency still
``freq_load_i``       in    load ``freq_load_value_i`` into the frequency
``timebase_i``        in    ``sym_en``
``ctl_i``             in    ``tim_mode``, ``tim_kp``, ``tim_ki``, ``freeze[0]``,
                            ``state`` and ``pipe_restart`` (entry to LISTEN)
``cfg_i``             in    ``phase_code``, ``ted_target``, ``lock_threshold``
``timebase_i.rate``   in    rate factor of the steps and the lock band
===================== ===== ====================================================

Verification
------------

``dv/unit/timing/tb_abt_timing.sv`` closes the loop around a sampled
raised-cosine pulse with PAM2 symbols, noise of 0.3 level units and a fixed
frequency offset. The sample of each symbol sees the phase code of 316 cycles
earlier at 5G and 393 at 2.5G, the stages of the loop delay above with 14 and
27 cycles for the equalizer, and the unit adds its own 7 cycles. At 2.5G
``sym_en`` is high in even cycles. The bench unwraps the code as the front-end
model does and takes 1024 codes per symbol at 5G and 2048 at 2.5G. The bench
acquires for 80,000 symbols, tracks for 20,000 with each tracking gear, then
holds with noise only at the input, freezes pair A and loads a frequency. It
checks lock after acquisition, a frequency term within 10 ppm of the offset
64 symbols after the phase-first period (the estimate), a frequency term
within 2 ppm of the offset in the cycle in which lock rises, a mean timing
error within 0.02 UI of the lock point over the 1,024 symbols before that
cycle, a tracking error
within 0.02 UI rms and 0.01 UI mean, and a frequency term within 2 ppm of the
offset after each tracking gear. The lock point is where the detector mean
of the bench's own pulse, with every decision right, equals the target, found
by bisection (0 without a target). Plusargs override the gears and the
acquisition length.

The two ring tests acquire with kp 12 and ki 22, which leaves 18 degrees of
phase margin at 5G and a closed-loop peak of 10 dB, for 120,000 symbols. The
frequency then rings around the offset for tens of thousands of symbols.
Their phase-first period at ``kp`` 11 leaves a 200 ppm offset about 0.4 UI
from the zero, so the phase slips and the estimate is not checked there.

``timing_guard_s1`` (5G, +100 ppm) and ``timing_2g5_guard_s2`` (2.5G,
-100 ppm) acquire, hold for 1,000 symbols while the partner moves by another
50 ppm, and track for 50,000 symbols with the training gear. They check that
the frequency never lies further from the value it resumed from than the
guard and one integrator step (64 LSB), and that it is set back to that value
at least once. Both runs were set back five times and reached at most
10,752 and 21,498 LSB. A copy of the unit without the guard followed the
partner to 53,697 and 106,760 LSB and failed both.

``timing_fallback_s5`` (5G, -100 ppm) and ``timing_2g5_fallback_s6``
(2.5G, +100 ppm) run the mode bench through a fallback. The loop acquires, tracks
for 5,000 symbols with the DATA gear, holds for 500 and then enters LISTEN.
The tests check that lock is low and the frequency zero in the cycle after
the entry, that both stay so through the new phase-first period, that the
estimate lies within 10 ppm of the offset (-1.35 and +1.21 ppm off) and
that lock rises again (after 19,456 and 18,432 symbols). A copy of the unit
without the restart carried lock and a frequency of -107,169 LSB into LISTEN
and failed. Both tests give the same figures under Verilator (``make
coverage``).

``timing_slip_s1`` (5G, +70 ppm) and ``timing_2g5_slip_s2`` (2.5G, -70 ppm)
track from the start with kp 14 and ki 31. The proportional path is then too
weak to hold the offset, and the integrator steps round to zero, so the
frequency stays exactly where it started while the phase slips. The tests
check that the phase moved at least one symbol against the partner (4.05 and
4.07 UI over 60,000 symbols) and that lock never rose. A copy of the unit
whose lock detect tests the frequency alone raised lock in both.

``timing_2g5_band_s1`` (2.5G, +10 ppm) also tracks from the start with ki 31, but with
kp 12, so the proportional path alone holds the offset while the frequency stays at
zero. The loop equations then put the mean detector output at the offset over ``r *
2^(16 - kp)``, 671 LSB, in the upper half of the phase band of 1,024 LSB, and the phase
and frequency hold, so lock must rise. The test checks that lock rises, that the
detector mean of the bench's pulse at the mean phase of the last 1,024 symbols is within
a quarter of the value from the loop equations, and that this value lies between a half
and seven eighths of the band. Lock rose after 17,408 symbols with a detector mean of
666 LSB, in ``make test`` and under Verilator with the build of ``make coverage``.
Mutant m60 of the mutation table, which widens the condition that adds a detector output
to the window sum, never raised lock.

``timing_limit_s1`` runs 600 ppm, past the range, in ``TIM_TRACK`` and checks
that the frequency rests at its limit without lock. ``timing_search_s1`` runs
the same offset in ``TIM_ACQUIRE`` until the third restart, for at most
600,000 symbols. It checks that the search loads its candidates in order,
that the frequency lay beyond 15/16 of its range at each of the four window
ends before a restart, that restarts are at least 12,288 symbols apart (the
phase-first period and four windows), and that lock never rises.

The loop equations set no time for the frequency to run away from a
candidate. With the slipping phase at 600 ppm it is a pull-in of the
integrator, and on test seeds 1 to 6 the three restarts came after 29,696 to
37,888, 96,256 to 147,456 and 116,736 to 167,936 symbols, the slowest from
the candidate furthest from the offset. A copy of the unit that restarts
after three windows fails the test on every restart.

============================= ==== ======== ========== ========= ============ ========== ============ ==============
Test                          Rate Offset   Lock after Estimate  Frequency    Timing     Frequency    Tracking error
                                            (symbols)  error     error at     error at   error, DATA  rms, DATA
                                                                 lock         lock (UI)
============================= ==== ======== ========== ========= ============ ========== ============ ==============
``timing_200ppm_s1``          5G   +200 ppm 26,625     4.05 ppm  0.48 ppm     0.0001     -0.06 ppm    0.0005 UI
``timing_m200ppm_s2``         5G   -200 ppm 33,793     -0.91 ppm 0.24 ppm     0.0014     -0.01 ppm    0.0004 UI
``timing_0ppm_s3``            5G   0        16,385     -0.58 ppm -0.35 ppm    -0.0015    -0.05 ppm    0.0004 UI
``timing_2g5_200ppm_s4``      2.5G +200 ppm 31,744     2.97 ppm  0.29 ppm     0.0012     -0.03 ppm    0.0003 UI
``timing_2g5_m200ppm_s5``     2.5G -200 ppm 29,696     0.41 ppm  0.26 ppm     0.0009     0.01 ppm     0.0006 UI
``timing_2g5_0ppm_s6``        2.5G 0        16,384     0.05 ppm  -0.02 ppm    0.0004     -0.01 ppm    0.0005 UI
``timing_ring_m200ppm_s1``    5G   -200 ppm 110,593    not       -0.08 ppm    0.0001     0.00 ppm     0.0004 UI
``timing_2g5_ring_200ppm_s1`` 2.5G +200 ppm 69,632     not       0.77 ppm     -0.0007    0.00 ppm     0.0003 UI
``timing_target_s1``          5G   +100 ppm 56,321     5.14 ppm  -0.44 ppm    -0.0033    0.00 ppm     0.1252 UI
``timing_2g5_target_s2``      2.5G -100 ppm 47,104     -1.34 ppm 0.13 ppm     -0.0006    -0.04 ppm    0.1292 UI
============================= ==== ======== ========== ========= ============ ========== ============ ==============

The timing error at lock is the mean over the 1,024 symbols before lock rose,
less the lock point (-0.1264 UI for the two target tests). The tracking error
is taken about the code's zero, so for the target tests it is mostly the lock
point itself. Their mean tracking error lies 0.0012 and -0.0028 UI from the
lock point. The figures of the table are those of the simulator on 507cde4.

Every timing test of the test list, 18 on this bench and 7 on the mode bench,
passed in ``make test`` and ``make coverage`` of ad71271 (README, CI time).
Note that these benches feed a symmetric pulse with ideal decisions, so they
cannot show the decision slip described above, and the search only acts at an
offset past the range.

In the link on the 100 m cable the slave reaches these results with the
detector target at its reset value, the LISTEN taps kept into TIMING and the
phase trim of TIMING. The runs are those of ``make regress`` of 822601f,
which ran the five slave tests of the test list with the same seeds. Lock
gives the frequency error when lock was read, NEXT the cancellation at the end
of NEXT per pair, TIMING the offset the loop holds there, and EQ the
short-term and long-term MSE of each pair at the end of EQ.

============================== ==== ======== ===================== ============ ========= =======================
Test                           Rate Offset   Lock in LISTEN        End of NEXT  TIMING    EQ at its end (dB)
============================== ==== ======== ===================== ============ ========= =======================
``top_link_slave_p100_s1``     5G   +100 ppm 1.1 ppm, 57,856 sym.  53.0-53.5 dB 100.5 ppm -15.9/-16.5 -14.7/-14.5
                                                                                          -17.4/-17.0 -14.3/-15.1
``top_link_slave_m100_s2``     5G   -100 ppm -1.2 ppm, 65,408 sym. 52.6-54.0 dB -99.0 ppm -16.4/-16.4 -14.6/-14.7
                                                                                          -16.6/-17.2 -14.9/-16.5
``top_link_slave_0ppm_s1``     5G   0        0.9 ppm, 27,136 sym.  52.9-53.6 dB 0.5 ppm   -17.7/-17.2 -15.5/-15.0
                                                                                          -18.6/-17.9 -14.8/-16.6
``top_link_slave_0ppm_s3``     5G   0        1.2 ppm, 36,416 sym.  52.6-53.4 dB 1.5 ppm   -16.4/-17.1 -15.8/-15.2
                                                                                          -17.5/-17.7 -15.2/-16.9
``top_link_slave_2g5_p100_s4`` 2.5G +100 ppm -0.4 ppm, 19,584 sym. 55.7-56.9 dB 99.9 ppm  -15.3/-16.5 -21.6/-21.4
                                                                                          -22.1/-22.0 -17.1/-21.6
============================== ==== ======== ===================== ============ ========= =======================

The sampling phase against the partner's symbols, as the testbench notes it
(modulo a symbol), and the symbol errors in DATA were:

============================== ========= ======== ====== ====== =============
Test                           End of    Start of End of End of Symbol errors
                               LISTEN    TIMING   TIMING EQ
============================== ========= ======== ====== ====== =============
``top_link_slave_p100_s1``     -0.050 UI -0.100   -0.070 -0.065 none
``top_link_slave_m100_s2``     -0.095 UI -0.198   -0.091 -0.069 none
``top_link_slave_0ppm_s1``     -0.065 UI -0.122   -0.087 -0.073 none
``top_link_slave_0ppm_s3``     -0.075 UI -0.231   -0.076 -0.073 none
``top_link_slave_2g5_p100_s4`` -0.049 UI -0.037   -0.079 -0.068 none
============================== ========= ======== ====== ====== =============

Every run locked in LISTEN, reached 50 dB at the end of NEXT on every pair,
left EQ and made no symbol error in DATA. The cancellation and slicer SNR
of the slaves in DATA are given in the README (Measured results, over the
seeds of ``make regress``), per test in the reference model note (Slicer SNR
against the block), and for pair A in the known issues (slave_pair_a_gain).

At 5G the phase at the start of TIMING lies 0.05 to 0.16 UI earlier than at
the end of LISTEN, because the held frequency is off by up to 1.5 ppm, and
TIMING brings it back to within 0.03 UI of the end of LISTEN. Over seeds 1
to 6 of that ``make regress`` every slave draw reached DATA without a symbol
error. In seven of the 24 one pair had not trained when LISTEN ended and was
restarted on AGC entry, pair 2 of ``top_link_slave_2g5_p100_s4`` among them,
and in two of those the pair was restarted again in EQ (receive equalizer
note, Start-up and Pairs that do not follow the partner).

At the Mueller-Muller zero, 0.37 to 0.40 UI after the master's phase, the
equalizer does not train pair 1 even in a master. ``top_link_master_5g_s1``
with the partner's phase moved by the ``theta`` plusarg (not in the test list)
left EQ only at 0 and -0.12 UI, while at +0.16, +0.28 and +0.38 UI pair 1
stayed at -0.3 dB with 31 to 42 % of its decisions wrong from TIMING on.
TIMING runs the proportional path alone, because a full loop there
(``TIM_TRACK`` under the guard) moves the frequency away from the partner and
drops lock.

Under Verilator (the top-level bench built with the options of ``make coverage``
less the coverage counters, and run with its random start)
``top_link_slave_0ppm_s6`` gave the figures of the simulator on 1a2c895,
lock, phases, MSE, cancellation, slicer SNR and model included. ``make
coverage`` of ad71271 ran the slave tests of the test list under Verilator,
with none failing (README, CI time).
