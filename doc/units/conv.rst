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

with ``O = floor(A / 2^18 + 1/2)`` in IDLE, LISTEN and AGC, using ``A``
before the update that takes ``a``. In every later state ``O`` is held
(section Held offset and fine offset). With ``dc_adapt`` low the estimate is
held, except for the trim of ECHO and NEXT below. A pulse on ``ctl_i.pipe_restart`` in AGC (the entry to AGC)
clears ``A``, so training forms the estimate anew in AGC. A sample at either rail (code -2048 or +2047) sets ``clip_o`` for that
pair, aligned with the ``rx_o`` sample it belongs to.

We restart the estimate because a slave forms it in LISTEN on the partner's
signal. On the 100 m cable that signal has strong low frequencies (see the
known issue ``plant_through_tail``), so the 4096-symbol average of LISTEN
wanders by several LSB. The AGC state would remove only part of such an
estimate, and the rest would stay in the canceller error through ECHO and
NEXT. On a master's first training the restart changes nothing, because its
estimate is still zero on AGC entry.

Trim in ECHO and NEXT
~~~~~~~~~~~~~~~~~~~~~

The estimate formed in AGC is still poor. The local echo is on the line, and
its low frequencies make the average of the AGC state wander. The echo of
pairs 0 and 1 of the 100 m channel at 5G has a DC gain of 0.35 and 0.40.
Before the trim was added (a55a4c4, whose AGC state lasted 32 blocks)
``top_link_master_5g_s1`` entered ECHO with estimates of -0.75, -2.75, 0.19
and -0.44 LSB on a plant without offset. Rounded to whole LSBs and held,
such estimates would leave 1 and 3 LSB of offset in the canceller error of
pairs 0 and 1 through ECHO and NEXT.

ECHO and NEXT therefore trim the estimate on the cancelled signal, whose mean
is the offset left over once the echo is cancelled. In every slot of ECHO or
NEXT with ``r_valid_i`` high and the pair's bit of ``ctl_i.freeze`` low,

``A' = sat30(A + r * 2^(18 - 4 - 12))``

with ``r`` in s11.4, which integrates ``r`` with a time constant of 4096
symbols. The trim takes the place of ``dc_adapt`` there. ``O`` is held, and the
fine offset ``F`` below follows the estimate to 1/16 LSB, so the cancelled
signal never steps by a whole LSB during training. The loop closes through
``F`` and the canceller sum within a few cycles, far inside its time constant.
Early in ECHO the uncancelled echo makes the estimate wander by a few LSB, and
it settles as the echo is cancelled. A real ADC offset, of which the AGC
state removes only about 63 % in its 64 blocks (the reset
``LIMIT.AGC_BLOCKS``), is settled here as well.

Held offset and fine offset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Any change of the offset removed after training is not seen by the canceller
and stays in ``r``. From ECHO on we therefore hold the whole-LSB part and
remove the rest as a fine offset:

* ``O`` is held at its value from the last symbol of AGC in every state but
  IDLE, LISTEN and AGC.
* A fine offset ``F`` (``dc_fine_o``, s11.4) is zero in IDLE, LISTEN and AGC.
  In every symbol of the other states, with ``N = floor(A / 2^14 + 1/2)``
  (the estimate in s11.4) and ``d = N - 16 O - F``, ``F`` steps by +1 if
  ``d > b`` and by -1 if ``d < -b``, and it saturates at 16 bits. The band
  ``b`` is 0 in ECHO and NEXT and 16 (one LSB) in every other state. The
  canceller sum subtracts ``F`` from ``r``.
* In DATA ``F`` may step only once per 1,024 symbols. A 10-bit count of DATA
  symbols, shared by the four pairs, is cleared in every symbol of another
  state, and ``F`` may step in DATA only in a symbol where the count is zero
  (the first symbol of DATA and every 1,024th after it). In every other state
  ``F`` may step in every symbol.

So the offset removed at the end of NEXT is kept through the states that
follow, and in DATA ``r`` follows an offset drift in steps of 1/16 LSB and
ignores the wander of the estimate while it stays within one LSB of the
offset removed. In DATA the estimate adapts on ``a`` again, at ``k = 16``.

We limit the rate of ``F`` in DATA because the estimate wanders there by far
more than the band on a long cable. On the 100 m channel the partner's low
frequencies move it by up to 3.8 LSB on a plant without offset (pair 0 of
``top_link_master_2g5_long_s3`` from -3.1 to +0.7 LSB in ``make regress`` of
740518c). At one step a symbol ``F`` would follow each excursion out of the
band and step ``r`` by more than an LSB within a window, and the cancellation
measured over a 1,024-symbol window counts such a step as residual. With the
limit ``F`` moves by at most 1/16 LSB within a window, and it still follows an
offset drift of up to 1 LSB per 16,384 symbols. ``top_link_master_2g5_long``
passes on seeds 2 and 3 in ``make regress`` (README, Regression over seeds).
The part of a faster drift that ``F`` has not yet followed stays in ``r``.

The time constant in DATA is 65,536 symbols because at 4096 symbols the
wander of the estimate on the 10 m channel at 5G costs several dB of the
cancellation measured in DATA. Even at 65,536 symbols the estimate wanders by
about one LSB (seen from -0.9 to +0.9 LSB). A removed offset rounded from it
would step every few blocks, and a fine offset removed without the band would
follow the wander, so ``O`` is held and ``F`` moves only outside the band.

AGC
---

``eq`` is ``r`` (s11.4) times the gain ``g`` (``agc_gain_o``, u3.9) divided by
64, so one symbol unit at the equalizer is ``64 / g`` ADC LSB:

``eq = sat17(floor((r * g + 128) / 256))`` in s5.11.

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

Training starts the gain again at 1.0. A pulse on ``ctl_i.pipe_restart`` in
LISTEN, or in AGC with ``ctl_i.role`` a master, loads ``G`` with 1.0. A
slave's entry to AGC keeps the gain of its LISTEN window, which the next
window in TIMING starts from. A load on ``load_i`` wins over the restart, and
the restart wins over the average below.

We restart the gain because a fallback would otherwise train the new cable
from the gain held on the old one. After a swap from the 10 m to the 100 m
cable (``top_cable_swap_trained_10m_5g_s1``) TIMING would start from gains
well below 1.0, and an FFE that trains in TIMING on the rising input can
settle on a main tap of half its size with large precursor taps and never
leave EQ.

Held gain
~~~~~~~~~

The gain that is held after an AGC window is the mean of the loop's gain over
the last blocks of that window, not its last value. In every cycle with
``sym_en`` and ``agc_average_i`` high, the unit adds the gain code
(``agc_gain_o``) to a per-pair sum ``S`` and counts the cycle in ``n``. Both are
cleared in every cycle with ``agc_average`` low. In the first cycle with
``agc_average`` low after a cycle with it high, if ``n`` is a power of two,
every pair loads

``G = S * 2^12 / n``

whether or not its bit of ``ctl_i.freeze`` is set, and the divide is a shift. A
window cut short to another count (a stop in mid-window) keeps the last
gain. A load on ``load_i`` wins over the average.

A frozen pair loads the mean as well. A clip in the last ``FREEZE.HOLD``
blocks of a window leaves its pair frozen as the mean is taken, and that pair
would otherwise keep its last gain, one sample of a noisy loop (below). Its gain
is held during the freeze and still summed, so the mean covers the adapted and
the held gains alike. A stop freezes every pair in the cycle where the average
falls, and every pair then loads the mean if the count is a power of two and
keeps its last gain otherwise. The next training adapts from either. A
fallback ends the window as it enters LISTEN, where the gain starts again
from 1.0 (see the restart below), so a fallback keeps neither the mean nor
the last gain.

The sequencer sets ``agc_average_i`` in the last ``W`` blocks of each
AGC window (the first ``agc_blocks`` blocks of LISTEN in a slave and of
TIMING), with ``W`` the largest power of two not above ``agc_blocks / 2`` and
at most 32. With the reset value of ``LIMIT.AGC_BLOCKS`` (64) the average spans
the 32 blocks of the second ``GEAR_AGC`` gear. An ``agc_blocks`` below 2 gives
no average and keeps the last gain. The mean is taken as the window ends and
not in the block after it, because TIMING may end with the window when the
``GEAR_TKP`` schedule is no longer than ``agc_blocks``.

We average because the last gear leaves a noisy gain. At 2^-8 and a target of
3.25 the loop has a time constant of about 80 symbols, while the mean
magnitude of the partner's training signal on the 100 m channel wanders by
4 to 5 % rms between windows of 1,024 symbols (3 % for 2,048 and 2 % for
4,096). So the last gain was 10 to 12 % rms away from the gain of a long
average, and 23 to 34 % at worst, in a replay of the AGC rule on the cancelled
signal of ``top_link_slave_p100_s1`` over 40 windows of 4,096 symbols of EQ (a
one-off script on the reference model, not in the suite). The mean over the
second gear was 2.9 to 3.8 % rms away, 8 to 11 % at worst. The average starts
in the second half of the window, because a slave's TIMING window begins while
the partner's training signal is still on its way (about 800 symbols of the
cancelled signal at 5G in the link tests), and the gain climbs towards its
clamp there before it pulls in (from 512 to about 2,100 codes in the first
block of TIMING in the model).

A pulse on ``load_i`` loads ``G`` with ``load_agc_gain_i`` (lower bits zero)
and ``A`` with ``load_dc_i`` (lower bits zero) in any cycle. It also sets the
removed offset to the loaded value ``L`` (s11.4), ``O = floor(L / 16)`` and
``F = L - 16 O``. A load wins over an update in the same cycle.

The snapshot stores the removed offset ``16 O + F`` (``dc_removed_o``), not the
estimate, and RESTORE keeps ``O`` and steps ``F`` outside the band as the
states after NEXT do, in every symbol. The load sets ``A`` to the removed
offset, so ``F`` starts inside the band. The count of DATA symbols is zero on
the return to DATA. The restored
canceller then sees the offset it was trained with. An ``O`` formed afresh
from a stored estimate, with ``F`` started from zero, would move the removed
offset by a fraction of an LSB across a fast retrain, an offset that the
restored canceller never saw.

Note that peaks of PAM16 with ISI run well above the mean magnitude, so the
target must leave room below the s5.11 limit of 32 (section Equalizer input
range).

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

======================= ===== =============================================================
Port                    Dir   Function
======================= ===== =============================================================
``timebase_i``          in    ``sym_en`` is used
``ctl_i``               in    ``state``, ``pipe_restart``, ``dc_adapt``,
                              ``agc_adapt``, ``freeze``, ``mu_agc``,
                              ``tx_silent``
``agc_average_i``       in    the gain joins its held average (sequencer)
``cfg_i``               in    ``agc_target`` is used
``adc_data_i``          in    ADC codes, taken in cycles with ``conv_strobe_o``
``rx_o``                out   DC-removed samples, 12 bits in ADC LSB
``rx_valid_o``          out   equal to ``sym_en``
``clip_o``              out   the sample on ``rx_o`` was at a rail
``r_i``, ``r_valid_i``  in    cancelled signal, s11.4
``eq_o``                out   equalizer input, s5.11
``eq_valid_o``          out   ``eq_o`` carries a sample
``tx_v_i``,             in    precoder output and its valid
``tx_valid_i``
``dac_data_o``          out   DAC codes, s4.5, valid in cycles with ``conv_strobe_o``
``conv_strobe_o``       out   equal to ``sym_en``
``agc_gain_o``          out   gain in use, u3.9
``dc_offset_o``         out   DC estimate, s11.4
``dc_fine_o``           out   fine offset ``F`` that the canceller sum removes from
                              ``r``, s11.4
``dc_removed_o``        out   whole and fine offset removed, ``16 O + F``, s11.4,
                              saturated
``load_i``              in    load of the snapshot state below
``load_agc_gain_i``     in    gains to load
``load_dc_i``           in    removed DC offsets to load, s11.4
======================= ===== =============================================================

Cost
----

The unit has four multipliers (16 x 13, one per pair). The held offset and the
fine offset take about 120 flip-flops and a one-cycle loop of a 19-bit
three-input add, a compare and a 16-bit increment per pair, and the limit of
``F`` in DATA takes a shared 10-bit count. The trim takes no flip-flop but
puts a 31-bit add of ``r_i`` with saturation beside the leaky integrator in
the estimate's one-cycle loop. The held mean takes a 23-bit sum per pair, a shared 12-bit
count and a shift of the sum into ``G``, 105 flip-flops in all. The magnitude
error of the AGC is 17 bits, which holds ``8 * target - |eq|`` down to -32.
The area, flip-flops and slack of ``u_conv`` in ``make synth`` and in its
layout are given in the README (Synthesis by unit, Layout).

Verification
------------

The testbench in ``dv/unit/conv`` checks every output in every cycle against a
slot-level model in the bench, at 5G and 2.5G. It covers DC convergence to a
random per-pair offset (within 8 LSB, about four standard deviations of the
estimate), the slow estimate in DATA (an offset step of 40 LSB must be followed
by 6 to 16 LSB after 20,000 symbols), the restart on AGC entry (zero in the
next cycle, then convergence again), the gain restart (1.0 after the entry to
LISTEN, kept over a slave's entry to AGC), AGC convergence to the target within 5% with one pair frozen (its
gain must not move), rail samples, saturation of ``rx`` and ``eq``, gaps in
``r_valid_i``, fast gain steps that reach the clamps, random loads, silence and
reset in mid-traffic. Seeds 1 and 2 pass, and six one-line faults in the
freeze, rounding, rail, error sign, silence and DC enable logic were each
caught. A DATA time constant of 2^14 symbols was caught as well, and so were
copies of the unit without the gain restart and with it on a slave's entry to
AGC as well (``conv_s1``, which passes under Verilator as well). The model
holds ``O`` and steps ``F`` in DATA as above, and the bench fails unless some
DATA symbols have a nonzero ``F``, some hold ``F`` inside the band, and some
have ``O`` apart from the rounded estimate.

The rate of ``F`` in DATA is also checked from the outputs alone, over the
20,000 symbols of the offset step above, in which the estimate leaves the band
after about 1,700 symbols and stays out of it. Every pair's ``F`` must step by
one at a time, never twice within 1,024 symbols, and at least once per 1,024
symbols that the estimate spent outside the band, less one. A copy of the
unit that lets ``F`` step in every symbol fails ``conv_s1`` on this check
alone, with the bench's model of ``F`` set to that rule as well (run by hand).

The converter bench also runs ECHO and NEXT with ``r`` formed as the offset
left over (the bench's offset less ``dc_removed_o``) plus zero-mean noise of
about 2.3 LSB rms, after the estimate of AGC has settled within 8 LSB and the
offset has moved by up to 3 LSB. The removed offset must then lie within 1/4
LSB of the offset, and it must not move in the SILENT and TIMING states that
follow. One pair is frozen for the first 2,000 cycles of the trim, and the
bench fails unless the trim moved the estimate. A copy of the unit with the
sign of the trim inverted fails ``conv_s1``.

The held gain is checked by the same model in every cycle. The bench runs the
loop for 8 blocks at a step of 2^-6 and then the cases of the sequencer, each
with the loop adapting until the average falls:

* a full window of 2 to 32 blocks with pair 1 frozen from a random symbol of
  its last eight blocks until a block after the window, as a clip does,
* windows cut as a fallback cuts them, after a power of two of 64 to 1,024
  symbols and after another count of 65 to 1,984, without the restart of
  LISTEN that follows in the block,
* stops after such counts, with every pair frozen in the falling cycle, one of
  them with pair 2 frozen from early in the window.

The bench sums the gain codes that the unit takes itself, and every pair must
then hold their mean after a power of two and its last gain after any other
count. The bench fails unless some pair settled while frozen and some windows
were cut to each kind of count. A copy of the unit that keeps the last gain
of a frozen pair fails ``conv_s1`` (run by hand). Copies of
the unit with the average shifted by one more bit or with the test for a power
of two broken failed the bench before these cases were added.

``top_agc_window_5g_s1`` checks the same rule at the top level, on a master at
5G on the 100 m channel. The bench sums the gain codes that the converter takes
while ``agc_average`` is high and checks every pair after each window end
against the mean or the last gain. With the register defaults a pair clipped 57
to 62 blocks into TIMING must be frozen as the mean of the 2,048 symbols is
taken and must hold it. A stop at a random cycle of the averaging blocks
follows, and then a timeout of TIMING at 48 blocks (``LIMIT.BLOCKS``, with
short ECHO and NEXT gears), 16 blocks into the average, after which every pair
must read a gain of 1.0 in LISTEN. On 3fdb87f, before the gain restart, the
clipped pair (pair 2 of seed 1) held its mean of 537, where a copy of the unit
that keeps the last gain of a frozen pair left 630. The sequencer bench
(``seq_s1``) checks ``agc_average`` against the state table in every cycle, and
``model_rxeq`` runs the rule again on the reference model's own cancelled
signal.

The link tests measure the cancellation against the plant's own echo and NEXT
at the end of NEXT and in DATA (reference model note, section Feeding the model
from the testbench), and their figures are given in the README (Measured
results). The plant has no offset, and the master and slave trainings of the
link tests fail unless the estimate lies within 1/2 LSB of zero after NEXT.
The trim brings the mean of ``r`` to zero, so the estimate also takes up the
mean of the canceller's estimate. ``make coverage`` of ad71271 ran ``conv_s1``,
``conv_s2`` and ``top_agc_window_5g_s1`` under Verilator as well, with none
failing (README, CI time).

Equalizer input range
~~~~~~~~~~~~~~~~~~~~~

The equalizer input is s5.11 and saturates at +-32. The precoded DATA signal
and the PAM2 training signal have about the same mean magnitude at the
equalizer input (the ratio of rms to mean magnitude is 1.22 to 1.25 for both on
the 100 m channel), so the target of 3.25 puts the limit at about eight times
the rms of the DATA signal.

We size the range from a bound on the DATA sample at the held gain. The sample
is the through response applied to precoded values of at most 16 levels, plus
the echo and NEXT that the cancellers leave, the offset inside the band of the
fine offset, the rounding and the noise. Its magnitude stays under

``16 sum|h| + E + 1.5 g + 7.13 sigma``

with ``h`` the through response and ``sigma`` the noise rms in equalizer units
at gain ``g`` (equalizer units per ADC LSB), ``E`` the largest sum of
magnitudes of the echo and NEXT left at the 50 dB cancellation target (the
square root of taps times energy), and 1.5 LSB for the DC band and the
rounding. The gain is the one at which the mean magnitude of the partner's
PAM2 training signal meets the reset target of 3.25, raised by 11 % for the
spread of the held mean (section Held gain). The saturation rate comes from
the exact distribution of the through term for independent precoded values,
uniform over the DAC codes, with the noise added. ``dv/model/eq_range_study.py``
gives each pair (``--limit 16`` for the last two columns, ``--margin 0`` for the
gain without the margin), and the table gives the range over the four pairs,
with the rate at which a limit of 16 would be passed for comparison.

============== ========= =============== ============= ====================== ======================
Channel, rate  Gain      Bound, held     10^-12 level  Beyond 16, gain        Beyond 16, held
               (codes)   gain (+-32)     held gain     (per symbol)           gain (per symbol)
============== ========= =============== ============= ====================== ======================
100 m, 5G      511-515   31.10-31.37     21.9-22.1     2.2e-6 to 3.4e-6       6.2e-5 to 8.1e-5
100 m, 2.5G    430-458   21.51-22.89     17.1-18.3     under 1e-10            3.6e-9 to 7.8e-7
10 m, 5G       310-481   8.99-13.95      7.4-11.4      none (bound under 16)  none
10 m, 2.5G     309-480   8.65-13.04      7.4-11.1      none (bound under 16)  none
============== ========= =============== ============= ====================== ======================

The bound stays under 32 on every pair of both reference channels at both
rates, so no DATA sample can saturate at a held gain within 11 % of the long
average. The margin is smallest on pair 1 of the 100 m channel at 5G (31.37).
A pair that keeps its last gain instead of the mean, up to 34 % high (as
with a ``LIMIT.AGC_BLOCKS`` below 2, section Held gain), has a bound of 37.5
to 37.9 there, but its 10^-12 level is 26.4 to 26.7, so saturation stays
rarer than 10^-12 per symbol. With s4.11 the 100 m channel at 5G would
saturate 2.2e-6 to 3.4e-6 of the samples at the gain without the margin.

The training signal has a bound of at most 17.2 (9 levels times ``sum|h|`` at
the held gain), and it passes 16 with a probability under 10^-15 per symbol, so
the equalizer's start takes its input saturated to s4.11 (receive equalizer
note). Only the FFE's delay line carries the wider range.

The link tests count the equalizer input samples at either limit in DATA and
fail on any, and they print the samples at or beyond 16 beside them. Every
test with that check passed in ``make test`` of ad71271 (README, CI time). In
``make test`` of 13782d4, just after the input was widened to s5.11, the
counts were:

================================ ============ =============== ====================
Test                             DATA symbols At +-32, pairs  At or beyond +-16,
                                              0 to 3          pairs 0 to 3
================================ ============ =============== ====================
``top_link_master_5g_long_s1``   201,212      0, 0, 0, 0      0, 0, 0, 0
``top_link_master_5g_s1``        26,196       0, 0, 0, 0      0, 0, 0, 0
``top_link_master_2g5_s1``       23,559       0, 0, 0, 0      0, 0, 0, 0
``top_model_short_5g_s1``        14,135       0, 0, 0, 0      0, 0, 0, 0
``top_link_slave_p100_s1``       26,166       0, 0, 0, 0      0, 0, 0, 1
``top_link_slave_2g5_p100_s4``   23,564       0, 0, 0, 0      0, 0, 0, 0
================================ ============ =============== ====================

A slave's AGC, its timing detector, which takes pair A's main sample ahead of
the FFE, and its FFE work on the partner's signal in LISTEN, TIMING and early
EQ while the gain is still far from its held value, and their samples can pass
16 there without saturating.

The link figures with the held gain are given in the README (Measured
results and Regression over seeds). Note that a slave's pair A, whose main tap
is pinned, takes the scale of its output from the gain, so its slicer SNR
follows the gain (known issue ``slave_pair_a_gain``).
