Converter interface
===================

``abt_conv`` sits between the converters and the DSP. On the receive side it
removes the DC offset of each ADC stream, flags clipped samples and saturates
the result into the canceller's input format. The digital AGC gain is applied
later, to the cancelled signal ``r`` from the canceller sum, and gives the
equalizer input. On the transmit side it registers the precoder output as the
DAC code. All registers advance in cycles with ``timebase_i.sym_en``, and
``conv_strobe_o`` is that enable.

We put the AGC after the canceller because a gain set on the local echo alone
saturates the receive alignment buffer on short cables. The canceller therefore
works in ADC units, and only the far-end signal is scaled.

DC removal
----------

Each pair has a leaky integrator ``A`` in s11.18 (30 bits, ADC LSB units). In
every symbol slot with ``ctl_i.dc_adapt`` high it takes the ADC sample ``a`` of
the previous slot:

``A' = A - floor(A / 2^k) + a * 2^(18 - k)``

with ``k = 12`` in every state but DATA and ``k = 16`` in DATA
(``ctl_i.state``). This is a one-pole average with a time constant of 4096
symbols (10 us at 5G) while the offset is acquired and 65,536 symbols in DATA.
It settles within 1/4 LSB above the true mean. ``dc_offset_o`` is the top 16
bits of ``A`` (s11.4, rounded down). The receive sample is

``rx = sat12(a - O)``

with ``O = floor(A / 2^18 + 1/2)`` in every state but DATA, using ``A``
before the update that takes ``a``. With ``dc_adapt`` low the estimate is
held. A pulse on ``ctl_i.pipe_restart`` in AGC (the entry to AGC)
clears ``A``, so training forms the estimate anew in AGC. A sample at either rail (code -2048 or +2047) sets ``clip_o`` for that
pair, aligned with the ``rx_o`` sample it belongs to.

We restart the estimate because a slave forms it in LISTEN on the partner's
signal. On the 100 m cable that signal has strong low frequencies (see the
known issue ``plant_through_tail``), and the 4096-symbol average wandered by
-10.3 to -4.4 LSB in ``top_link_slave_p100_s1``. The AGC state removed only
part of it, the rest stayed in the canceller error through ECHO and NEXT, and
cancellation at the end of NEXT was 38.2 to 47.2 dB. With the restart the
estimates at ECHO entry are -1.0 to -0.06 LSB and cancellation is 51.9 to
53.4 dB (``make test``). A master sees no change, because its estimate is
still zero on AGC entry.

We also tried trimming the estimate on the mean of the cancelled signal in
ECHO and NEXT, which would settle a real offset there. It fixed the slaves as
well but cost a master 1.7 and 2.8 dB on two pairs (50.7 and 50.1 dB against
52.4 and 52.9 dB), so we did not keep it.

Any change of the offset removed in DATA is not seen by the canceller and
stays in ``r``. We therefore slow the estimate down in DATA, and remove it in
two parts there:

* ``O`` is held at its value from the last symbol before DATA, in DATA and
  RESTORE.
* A fine offset ``F`` (``dc_fine_o``, s11.4) is zero outside DATA and RESTORE.
  In every DATA or RESTORE symbol, with ``N = floor(A / 2^14 + 1/2)`` (the estimate in s11.4) and
  ``d = N - 16 O - F``, ``F`` steps by +1 if ``d > 16`` and by -1 if
  ``d < -16``, and it saturates at 16 bits. The canceller sum subtracts ``F``
  from ``r``.

So ``r`` follows an offset drift in steps of 1/16 LSB, and ignores the wander
of the estimate while it stays within one LSB of the offset removed.

With a time constant of 4096 symbols in DATA on the 10 m channel at 5G, the
combined cancellation measured in DATA fell from 47 dB at the end of NEXT to
39 dB. With 65,536 symbols the estimate still wanders by about one LSB
(seen from -0.9 to +0.9 LSB), and rounding it to whole LSBs for ``rx`` stepped
the removed offset every few blocks. That took ``top_deskew_50ns_s1`` to 45.1
dB on pair 1 against 51.9 dB at the end of NEXT, and pair 1 of
``top_link_master_2g5_s1`` from 56.1 to 52.1 dB. Moving ``O`` only when the
estimate left a one-LSB band still let pair 3 at 2.5G step, to 52.0 dB
midway through DATA. Removing the estimate in s11.4 without the band left pair
0 of ``top_model_short_5g_s1`` at 50.9 dB, where the band gives 52.1 dB. The
scheme above gives the figures of the estimate held in DATA (section
Verification).

AGC
---

``eq`` is ``r`` (s11.4) times the gain ``g`` (``agc_gain_o``, u3.9) divided by
64, so one symbol unit at the equalizer is ``64 / g`` ADC LSB:

``eq = sat16(floor((r * g + 128) / 256))`` in s4.11.

The gain adapts on the mean magnitude of ``eq``. ``cfg_i.agc_target`` is that
target in u4.8 symbol units. In units of 2^-11, the error of each ``eq`` sample
is ``e = 8 * target - |eq|``, and the gain accumulator ``G`` (u3.21, 24 bits)
takes

``G' = clamp(G + floor(e * 1024 / 2^mu), 0, 2^24 - 1)``

with ``mu = ctl_i.mu_agc``. The update happens in the slot after ``e`` is
formed, only for samples that came with ``r_valid_i``, and only while
``ctl_i.agc_adapt`` is high and the pair's bit of ``ctl_i.freeze`` is low.
Otherwise the gain is held. ``agc_gain_o`` is the top 12 bits of ``G``, and
the multiplier uses that value. The gain is 1.0 after reset.

A pulse on ``load_i`` loads ``G`` with ``load_agc_gain_i`` (lower bits zero)
and ``A`` with ``load_dc_i`` (lower bits zero) in any cycle. It also sets the
removed offset to the loaded value ``L`` (s11.4), ``O = floor(L / 16)`` and
``F = L - 16 O``. A load wins over an update in the same cycle.

The snapshot stores the removed offset ``16 O + F`` (``dc_removed_o``), not the
estimate, and RESTORE keeps ``O`` and ``F`` as DATA does. The restored
canceller then sees the offset it was trained with. When the restore formed
``O`` afresh from the stored estimate and started ``F`` from zero, the removed
offset moved by 0.25 to 0.75 LSB on three of four pairs across a fast retrain
of ``top_retrain_trained_100m_2g5_s1``, an offset that the restored canceller
never saw.

Note that peaks of PAM16 with ISI run well above the mean magnitude, so the
target must leave room below the s4.11 limit of 16.

DAC path
--------

In each slot the DAC register takes ``tx_v_i`` if ``tx_valid_i`` is high and
``ctl_i.tx_silent`` is low, and zero otherwise.

Timing
------

The enable is ``sym_en`` throughout, so a value taken in the ``sym_en`` cycle
of slot ``s`` is seen by the next unit in the ``sym_en`` cycle of a later slot.

====================================== ======== ========= ===========
Path                                   Slots    5G cycles 2.5G cycles
====================================== ======== ========= ===========
``adc_data_i`` to ``rx_o``, ``clip_o`` 2        2         4
``r_i`` to ``eq_o``                    2        2         4
``tx_v_i`` to ``dac_data_o``           1        1         2
====================================== ======== ========= ===========

``rx_valid_o`` equals ``sym_en``. ``eq_valid_o`` is ``sym_en`` for samples
that entered with ``r_valid_i``. ``r_valid_i`` and ``tx_valid_i`` may only be
high in cycles with ``sym_en`` (asserted).

Ports
-----

===================== ===== =============================================================
Port                  Dir   Function
===================== ===== =============================================================
``timebase_i``        in    ``sym_en`` is used
``ctl_i``             in    ``state``, ``pipe_restart``, ``dc_adapt``,
                            ``agc_adapt``, ``freeze``, ``mu_agc``, ``tx_silent``
``cfg_i``             in    ``agc_target`` is used
``adc_data_i``        in    ADC codes, taken in cycles with ``conv_strobe_o``
``rx_o``              out   DC-removed samples, 12 bits in ADC LSB
``rx_valid_o``        out   equal to ``sym_en``
``clip_o``            out   the sample on ``rx_o`` was at a rail
``r_i``, ``r_valid_i`` in   cancelled signal, s11.4
``eq_o``              out   equalizer input, s4.11
``eq_valid_o``        out   ``eq_o`` carries a sample
``tx_v_i``,           in    precoder output and its valid
``tx_valid_i``
``dac_data_o``        out   DAC codes, s4.5, valid in cycles with ``conv_strobe_o``
``conv_strobe_o``     out   equal to ``sym_en``
``agc_gain_o``        out   gain in use, u3.9
``dc_offset_o``       out   DC estimate, s11.4
``dc_fine_o``         out   fine offset ``F`` that the canceller sum removes from
                            ``r``, s11.4
``dc_removed_o``      out   whole and fine offset removed, ``16 O + F``, s11.4,
                            saturated
``load_i``            in    load of the snapshot state below
``load_agc_gain_i``   in    gains to load
``load_dc_i``         in    removed DC offsets to load, s11.4
===================== ===== =============================================================

Cost
----

The unit has four multipliers (16 x 13, one per pair) and about 560
flip-flops. Synthesis of the unit alone at the slow corner meets 2.5 ns, with
the gain product from ``r_i`` as the longest path. The held offset and the
fine offset of DATA add about 120 flip-flops and a one-cycle loop of a
19-bit three-input add, a compare and a 16-bit increment per pair. The unit
has not been synthesized again since.

Verification
------------

The testbench in ``dv/unit/conv`` checks every output in every cycle against a
slot-level model in the bench, at 5G and 2.5G. It covers DC convergence to a
random per-pair offset (within 8 LSB, about four standard deviations of the
estimate), the slow estimate in DATA (an offset step of 40 LSB must be followed
by 6 to 16 LSB after 20,000 symbols), the restart on AGC entry (zero in the
next cycle, then convergence again), AGC convergence to the target within 5% with one pair frozen (its
gain must not move), rail samples, saturation of ``rx`` and ``eq``, gaps in
``r_valid_i``, fast gain steps that reach the clamps, random loads, silence and
reset in mid-traffic. Seeds 1 and 2 pass, and six one-line faults in the
freeze, rounding, rail, error sign, silence and DC enable logic were each
caught. A DATA time constant of 2^14 symbols was caught as well. The model
holds ``O`` and steps ``F`` in DATA as above, and the bench fails unless some
DATA symbols have a nonzero ``F``, some hold ``F`` inside the band, and some
have ``O`` apart from the rounded estimate.

The link tests measure the cancellation against the plant's own echo and NEXT
at the end of NEXT and in DATA (reference model note, section Feeding the model
from the testbench). With the DC removal above, the lower of the two DATA figures per pair
was, in the simulator:

============================== ========================= =========================
Test                           End of NEXT (dB)          DATA, lower figure (dB)
============================== ========================= =========================
``top_deskew_50ns_s1``         51.6, 51.9, 51.3, 52.5    52.2, 52.7, 52.1, 52.9
``top_model_short_5g_s1``      51.6, 51.9, 51.3, 52.5    52.1, 52.9, 51.7, 52.7
``top_link_master_short_s2``   50.5, 52.0, 52.0, 51.9    51.5, 53.4, 52.1, 52.8
``top_link_master_2g5_s1``     55.9, 56.1, 55.9, 55.3    56.2, 55.5, 56.1, 55.0
============================== ========================= =========================

Under Verilator (built by ``make coverage``), which draws other noise,
``top_deskew_50ns_s1`` gave 52.4, 52.7, 52.1 and 52.7 dB against 50.9, 51.5,
51.7 and 52.7 dB at the end of NEXT, ``top_model_short_5g_s1`` 51.9, 52.4, 52.1
and 52.4 dB, and ``top_link_master_2g5_s1`` 56.4, 53.4, 56.3 and 55.0 dB against
56.1, 53.1, 55.9 and 55.4 dB. ``conv_s1`` and ``conv_s2`` pass there too.

On copies of the earlier RTL with the DC estimate held in DATA,
``top_deskew_50ns_s1`` gave 52.2, 52.7, 52.1 and 52.9 dB at the end of DATA
and ``top_link_master_2g5_s1`` 56.2, 55.8, 56.0 and 54.9 dB as its lower
figure. Pair 3 at 2.5G therefore stays 0.3 to 0.4 dB under its end of NEXT
with or without the DC path.
