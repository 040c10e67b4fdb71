Timing recovery
===============

``abt_timing`` is a second-order loop on pair A. A Mueller-Muller detector
compares pair A's samples with their decisions, a proportional path and a
frequency integrator drive a phase accumulator, and the top 10 bits of the
accumulator are ``phase_code_o``. A code step is 1/1024 of a ``clk_i`` period
(interface specification, Formats), so a symbol spans 1024 codes at 5G and
2048 at 2.5G, and the code wraps once per ``clk_i`` period. A larger code
samples later.

In training the detector sample is pair A's FFE input at the main tap, and in
data mode it is the wrapped FFE output with the unwrapped decision (receive
equalizer note). Behind the FFE and DFE the training detector had no slope,
so the loop drifted with the taps.

Loop equations
--------------

With ``y`` the detector sample (``ted_sample_i``, s7.7) and ``d`` the decision
(``ted_decision_i``, an integer level) of consecutive symbols:

* detector: ``t(n) = y(n) d(n-1) - y(n-1) d(n)``, in units of 2^-7 squared
  levels,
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

================= ========================================= ============= ============
``tim_mode``      Phase                                     Frequency     Lock detect
================= ========================================= ============= ============
``TIM_OFF``       held at ``cfg_i.phase_code``              held          cleared
``TIM_ACQUIRE``   frequency and proportional step           integrates    runs
``TIM_HOLD_FREQ`` frequency only                            held          held
``TIM_TRACK``     frequency and proportional step           integrates    runs
================= ========================================= ============= ============

In ``TIM_OFF`` the accumulator is loaded with ``cfg_i.phase_code``, so the loop
starts from the programmed code. In ``TIM_HOLD_FREQ`` the partner is silent,
so the detector is ignored and the phase keeps advancing at the held
frequency. While ``ctl_i.freeze[0]`` is high the loop behaves as in
``TIM_HOLD_FREQ``.

``freq_load_i`` loads ``freq_load_value_i`` into the frequency in any mode and
wins over the integrator. The phase carries on from its live value.

Phase first
-----------

Each time the detector comes on (``TIM_ACQUIRE`` or ``TIM_TRACK`` with
``ctl_i.freeze[0]`` low) the proportional path runs alone for 8,192 symbols,
and only then does the integrator join. The frequency is held meanwhile.

The detector is decision-directed. When the phase moves more than about half
a symbol past the pulse peak the decisions slip by a symbol, and a late sample
then reads as early. On the 100 m cable the plain Mueller-Muller zero lies
about a fifth of a symbol past the peak, so the late side of the S-curve is
narrow. An integrator that winds up on the first phase error, while the
equalizer is still converging, drives the phase across it, and the loop slips
on to its frequency limit (``top_link_slave_0ppm_s1`` before this change).

Lock detect
-----------

The loop checks the frequency term at the end of every window of 1024
symbols while the integrator runs. A quiet run starts with a reference value of the frequency, and each
window end compares the frequency with that reference, not with the value one
window earlier. ``lock_o`` rises at the end of the eighth window in a row in
which the frequency stayed within ``cfg_i.lock_threshold`` LSB of the
reference, so the frequency must stay in that band for 8,192 symbols. A
window that ends with the frequency at either limit, or in which the
integrator clipped, never counts as quiet, because a clipped integrator is
still (``timing_limit_s1``). At 2.5G
the band is twice ``cfg_i.lock_threshold``, so the register means the same
ppm at both rates. A window
that ends outside the band clears the run and lock, and makes the current
frequency the new reference. While locked, the reference follows the frequency
at every window end, so a slow drift of less than the threshold per window
keeps the lock.

We compare with the start of the run because a ringing loop is nearly still
at the peak of an overshoot. A window-to-window test sees two quiet windows
there and declares lock several ppm from the offset, which a slave then keeps
while it trains its cancellers.

Windows count symbols (cycles with ``timebase_i.sym_en``) in ``TIM_ACQUIRE``
and ``TIM_TRACK`` with ``ctl_i.freeze[0]`` low, after the phase-first period.
The detector is cleared in
``TIM_OFF`` and held in ``TIM_HOLD_FREQ`` and while pair A is frozen.

Gains
-----

For PAM2 at +-9 and a raised-cosine pulse with roll-off 0.5 the detector gain
``Kd`` is 15.9 LSB of ``t`` per code of phase error at 5G. On the 100 m cable
the training detector sees a main cursor of about 0.9 level per unit symbol,
whose slope gives ``Kd`` near 10. Per symbol the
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
canceller sum, ``rx`` to ``r``                297       355
AGC                                           2         4
equalizer, main sample to detector outputs    18        35
this unit, ``ted_valid_i`` to the code        7         7
total                                         327       407
total in symbols                              327       203.5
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
Acquisition         10   22   64 kHz       58    13.6  117 kHz      65      48 kHz
Tracking, training  11   24   32 kHz       67    19.8  46 kHz       70      21 kHz
Tracking, DATA      12   26   16 kHz       72    25.9  21 kHz       73      10 kHz
=================== ==== ==== ============ ===== ===== ============ ======= ==============

Phase margins (PM) are in degrees and gain margins (GM) in dB, computed with
``Kd`` of 15.9. The former
acquisition gear (kp 9, ki 21) was chosen for a delay of 220 symbols. At 323
symbols it keeps 47 degrees and 7.7 dB, so we moved every gear down by one
step.

The gears map onto ``GEAR_TKP`` and ``GEAR_TKI`` as ``shift0``, ``shift1`` and
``shift_track``. At 200 ppm the testbench reaches lock within 37,888 symbols,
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
``phase_code_o``      out   sampling phase, 1/1024 of a ``clk_i`` period per step
``freq_o``            out   frequency term, signed, 2^-20 code per symbol
``lock_o``            out   frequency lock
``freq_load_i``       in    load ``freq_load_value_i`` into the frequency
``timebase_i``        in    ``sym_en``
``ctl_i``             in    ``tim_mode``, ``tim_kp``, ``tim_ki``, ``freeze[0]``
``cfg_i``             in    ``phase_code``, ``lock_threshold``
``timebase_i.rate``   in    rate factor of the steps and the lock band
===================== ===== ====================================================

Verification
------------

``dv/unit/timing/tb_abt_timing.sv`` closes the loop around a sampled
raised-cosine pulse with PAM2 symbols, noise of 0.3 level units and a fixed
frequency offset. The sample of each symbol sees the phase code of 316 cycles
earlier at 5G and 392 at 2.5G, which with the 7 cycles of the unit gives the
loop delay above. At 2.5G ``sym_en`` is high in even cycles. The bench
unwraps the code as the front-end model does and takes 1024 codes per symbol
at 5G and 2048 at 2.5G. The bench
acquires for 80,000 symbols, tracks for 20,000 with each tracking gear, then
holds with noise only at the input, freezes pair A and loads a frequency. It
checks lock after acquisition, a frequency term within 2 ppm of the offset in
the cycle in which lock rises, a tracking error within 0.02 UI rms and 0.01 UI
mean, and a frequency term within 2 ppm of the offset after each tracking
gear. Plusargs override the gears and the acquisition length.

The two ring tests acquire with kp 12 and ki 22, which leaves 18 degrees of
phase margin at 5G and a closed-loop peak of 10 dB, for 120,000 symbols. The
frequency then rings around the offset for tens of thousands of symbols. With
the former window-to-window detector, lock rose 3.4 ppm (5G) and 4.1 ppm
(2.5G) from the offset and both tests failed.

============================= ==== ======== ========== ============ ============ ==============
Test                          Rate Offset   Lock after Frequency    Frequency    Tracking error
                                            (symbols)  error at     error, DATA  rms, DATA
                                                       lock
============================= ==== ======== ========== ============ ============ ==============
``timing_200ppm_s1``          5G   +200 ppm 37,888     -0.05 ppm    0.01 ppm     0.0004 UI
``timing_m200ppm_s2``         5G   -200 ppm 35,840     0.10 ppm     -0.05 ppm    0.0004 UI
``timing_0ppm_s3``            5G   0        16,384     0.38 ppm     0.03 ppm     0.0005 UI
``timing_2g5_200ppm_s4``      2.5G +200 ppm 30,720     -0.16 ppm    -0.04 ppm    0.0005 UI
``timing_2g5_m200ppm_s5``     2.5G -200 ppm 36,864     0.04 ppm     0.02 ppm     0.0002 UI
``timing_2g5_0ppm_s6``        2.5G 0        16,384     -0.13 ppm    0.02 ppm     0.0005 UI
``timing_ring_m200ppm_s1``    5G   -200 ppm 102,400    0.18 ppm     -0.04 ppm    0.0005 UI
``timing_2g5_ring_200ppm_s1`` 2.5G +200 ppm 72,704     -0.34 ppm    -0.04 ppm    0.0004 UI
============================= ==== ======== ========== ============ ============ ==============

All eight pass in the simulator (``make test``). Lock now comes later than
with the integrator on from the start, because the phase-first period adds
8,192 symbols. Note that these benches feed a symmetric pulse with ideal
decisions, so they cannot show the decision slip described above.

In the link on the 100 m cable at 5G (``make test``, the simulator) the slave
reaches these results:

============================== ======== ============== ============ =============== ===================
Test                           Offset   Lock in LISTEN End of NEXT  TIMING, ppm     Run ends
============================== ======== ============== ============ =============== ===================
``top_link_slave_0ppm_s1``     0        1.0 ppm off    50.6-53.2 dB -4.5 to 3.7     TIMING times out
``top_link_slave_0ppm_s3``     0        -0.4 ppm off   49.9-53.5 dB -4.3 to 2.8     EQ times out
``top_link_slave_m100_s2``     -100 ppm -0.5 ppm off   51.0-52.9 dB -109.5 to -95.3 EQ times out
``top_link_slave_p100_s1``     +100 ppm none           not reached  not reached     LISTEN times out
``top_link_slave_2g5_p100_s4`` +100 ppm -0.8 ppm off   55.0-56.5 dB 98.1 to 101.2   DATA, pair C errors
============================== ======== ============== ============ =============== ===================

At +100 ppm the proportional path alone cannot hold the phase on the narrow
late side of the S-curve, the decisions slip, and the loop runs to its limit
in LISTEN. Before lock was kept from rising at the limit, the run went on to
51.9 to 53.4 dB at the end of NEXT. In TIMING the frequency wanders by about 4 ppm around the offset,
so lock is held in only some windows. The TIMING column gives the tracked
offset. The 5G runs that reach EQ leave it with pair MSEs of -30 to
-0.3 dB, and we have not separated that from the master's EQ start-up
problem. These faults stay open (see the known issues).
