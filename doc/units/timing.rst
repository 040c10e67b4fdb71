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
half up and are clipped to +-(2^19 - 1) before use. The phase accumulator has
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

The loop measures how far the frequency moves in windows of 1024 symbols.
``lock_o`` rises after two windows in a row in which it moved by no more than
``cfg_i.lock_threshold`` LSB, and falls after a window in which it moved more.
It is cleared in ``TIM_OFF`` and held in ``TIM_HOLD_FREQ``.

Gains
-----

For PAM2 at +-9 and a raised-cosine pulse with roll-off 0.5 the detector gain
is about 16 LSB per code of phase error. The loop gain per symbol is then
about ``16 * 2^(-4 - kp)``. A loop delay of ``L`` symbols costs that gain
times ``L`` radians of phase margin at the crossover, and we keep it near 0.25
for tracking and below 0.5 for acquisition. The canceller and equalizer put
``L`` at about 220 symbols, which gives the following settings.

============ ==== ==== ================ ================ ============
Use          kp   ki   Gain per symbol  Gain x 220       Bandwidth
============ ==== ==== ================ ================ ============
Acquisition  9    21   1.9e-3           0.43             120 kHz
Tracking     10   23   9.7e-4           0.21             60 kHz
============ ==== ==== ================ ================ ============

``ki`` about ``2 kp + 3`` gives a damping factor near 1.4 for this detector
gain. Larger pulse slopes raise the detector gain in proportion.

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
raised-cosine pulse with PAM2 symbols, noise of 0.3 level units, a loop delay
of 220 symbols and a fixed frequency offset. It acquires for 80,000 symbols
with the acquisition gains, tracks for 20,000 with the tracking gains, then
holds with noise only at the input, freezes pair A and loads a frequency.

===================== ======== =============================== ==================
Test                  Offset   Frequency error after tracking  Tracking error rms
===================== ======== =============================== ==================
``timing_200ppm_s1``  +200 ppm within 0.2 ppm                  0.0009 UI
``timing_m200ppm_s2`` -200 ppm within 0.2 ppm                  0.0009 UI
``timing_0ppm_s3``    0        within 0.2 ppm                  0.0009 UI
===================== ======== =============================== ==================

The loop has not yet run against the top-level equalizer and cable model.
