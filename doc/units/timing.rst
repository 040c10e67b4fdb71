Timing recovery
===============

``abt_timing`` is a second-order loop on pair A. A Mueller-Muller detector
compares the equalizer output with its decisions, a proportional path and a
frequency integrator drive a phase accumulator, and the top 10 bits of the
accumulator are ``phase_code_o``. The phase code spans one symbol period in
1024 steps and wraps. A larger code samples later.

Loop equations
--------------

With ``y`` the detector sample (``ted_sample_i``, s7.7) and ``d`` the decision
(``ted_decision_i``, an integer level) of consecutive symbols:

* detector: ``t(n) = y(n) d(n-1) - y(n-1) d(n)``, in units of 2^-7 squared
  levels,
* proportional step: ``p(n) = round(t(n) * 2^(16 - kp))``,
* integrator step: ``i(n) = round(t(n) * 2^(16 - ki))``,
* frequency: ``f += i(n)``, saturating at +-(2^19 - 1),
* phase: ``phase += f`` in every cycle with ``timebase_i.sym_en``, plus
  ``p(n)`` once per detector output.

``kp`` and ``ki`` are ``ctl_i.tim_kp`` and ``ctl_i.tim_ki``. Both steps round
half up and are clipped to +-(2^19 - 1) before use. The shifts are sampled with the
detector difference, one cycle before the steps are formed, and the half LSB of a shift past
16 is added there. The phase accumulator has
30 bits and the frequency 20 bits (``FREQ_W``), both with an LSB of 2^-20 of a
code, so the frequency is in codes per symbol. 1 ppm is 1073.7 LSB, and the
range is about +-488 ppm.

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

Lock detect
-----------

The loop checks the frequency term at the end of every window of 1024
symbols. A quiet run starts with a reference value of the frequency, and each
window end compares the frequency with that reference, not with the value one
window earlier. ``lock_o`` rises at the end of the eighth window in a row in
which the frequency stayed within ``cfg_i.lock_threshold`` LSB of the
reference, so the frequency must stay in that band for 8,192 symbols. A window
that ends outside the band clears the run and lock, and makes the current
frequency the new reference. While locked, the reference follows the frequency
at every window end, so a slow drift of less than the threshold per window
keeps the lock.

We compare with the start of the run because a ringing loop is nearly still
at the peak of an overshoot. A window-to-window test sees two quiet windows
there and declares lock several ppm from the offset, which a slave then keeps
while it trains its cancellers.

Windows count symbols (cycles with ``timebase_i.sym_en``) in ``TIM_ACQUIRE``
and ``TIM_TRACK`` with ``ctl_i.freeze[0]`` low. The detector is cleared in
``TIM_OFF`` and held in ``TIM_HOLD_FREQ`` and while pair A is frozen.

Gains
-----

For PAM2 at +-9 and a raised-cosine pulse with roll-off 0.5 the detector gain
``Kd`` is 15.9 LSB of ``t`` per code of phase error. Per symbol the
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

Phase margins (PM) are in degrees and gain margins (GM) in dB. The former
acquisition gear (kp 9, ki 21) was chosen for a delay of 220 symbols. At 323
symbols it keeps 47 degrees and 7.7 dB, so we moved every gear down by one
step.

The gears map onto ``GEAR_TKP`` and ``GEAR_TKI`` as ``shift0``, ``shift1`` and
``shift_track``. At 200 ppm the testbench reaches lock within 28,672 symbols,
because the frequency must also hold for eight windows. The acquisition gear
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
``phase_code_o``      out   sampling phase, 1/1024 of a symbol per step
``freq_o``            out   frequency term, signed, 2^-20 code per symbol
``lock_o``            out   frequency lock
``freq_load_i``       in    load ``freq_load_value_i`` into the frequency
``timebase_i``        in    ``sym_en``
``ctl_i``             in    ``tim_mode``, ``tim_kp``, ``tim_ki``, ``freeze[0]``
``cfg_i``             in    ``phase_code``, ``lock_threshold``
===================== ===== ====================================================

Verification
------------

``dv/unit/timing/tb_abt_timing.sv`` closes the loop around a sampled
raised-cosine pulse with PAM2 symbols, noise of 0.3 level units and a fixed
frequency offset. The sample of each symbol sees the phase code of 316 cycles
earlier at 5G and 392 at 2.5G, which with the 7 cycles of the unit gives the
loop delay above. At 2.5G ``sym_en`` is high in even cycles. The bench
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
``timing_200ppm_s1``          5G   +200 ppm 24,576     -0.17 ppm    0.01 ppm     0.0004 UI
``timing_m200ppm_s2``         5G   -200 ppm 25,600     0.22 ppm     -0.05 ppm    0.0004 UI
``timing_0ppm_s3``            5G   0        19,456     -0.03 ppm    0.02 ppm     0.0005 UI
``timing_2g5_200ppm_s4``      2.5G +200 ppm 23,552     -0.09 ppm    -0.04 ppm    0.0006 UI
``timing_2g5_m200ppm_s5``     2.5G -200 ppm 28,672     -0.14 ppm    0.01 ppm     0.0003 UI
``timing_2g5_0ppm_s6``        2.5G 0        24,576     0.20 ppm     0.02 ppm     0.0006 UI
``timing_ring_m200ppm_s1``    5G   -200 ppm 75,776     0.20 ppm     -0.04 ppm    0.0005 UI
``timing_2g5_ring_200ppm_s1`` 2.5G +200 ppm 72,704     -0.29 ppm    -0.04 ppm    0.0005 UI
============================= ==== ======== ========== ============ ============ ==============

All eight pass. With the former detector the six plain tests locked 9,216 to
15,360 symbols after the start, and ``timing_200ppm_s1`` locked 1.7 ppm from
the offset. In ``top_link_slave_p100_s1`` (100 m cable, partner
at +100 ppm) lock rose 79,168 symbols into LISTEN with the frequency term at
-110,147 LSB against -107,370 expected, 2.6 ppm from the offset. The loop in
that link settles more slowly than in the testbench, so a frequency that
stays within 1 ppm for 8,192 symbols can still be a few ppm from its final
value there.
