Reference model
===============

The reference model in ``dv/model`` describes what the block computes, in
Python and NumPy, at the level of symbols and blocks. It is written from the
interface specification and the unit notes, never from the RTL. Where the
model and the RTL disagree, the specification decides which one is fixed.

Parts of the model
------------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
     - Arithmetic
   * - ``abt_thp.py``
     - precoder, receiver modulo, PAM16 slicer, back-to-back channel
     - bit-true
   * - ``abt_xform.py``
     - transform path: core, split, merge, slot order, exponents, and a
       floating-point version of the same structure
     - bit-true
   * - ``abt_bank.py``
     - filter bank sweep, and the estimate path from DAC codes through the TX
       FFT, the sweep and the output IFFT
     - bit-true
   * - ``abt_canceller.py``
     - partitioned overlap-save echo and NEXT canceller with its update
     - floating point
   * - ``abt_rxeq.py``
     - FFE, training DFE, modulo, slicers, MSE
     - double precision, or in the formats of the equalizer note
   * - ``abt_model.py``
     - the receive chain per sequencer state, the model's own link, the dump
       interface and the command line
     - floating point
   * - ``abt_plant.py``
     - cable plant read from the generated channel files
     - floating point

The bit-true parts follow the precoder, transform unit and filter bank notes
exactly. The precoder rounds the feedback half up to the DAC LSB and wraps to
10 bits, and the receiver rounds to s4.7, wraps to 12 bits and takes the top
four bits with the sign inverted as the PAM16 code. The transform keeps two
fraction bits inside the path, halves with rounding in every butterfly, and
sends spectra in the slot order of the transform note (0/64, 32, 30, 34, ...).
The output IFFTs use the fine output, which keeps those two bits. The bank
sweep is an independent implementation of the filter bank note, block-floating
output included. Each TX spectrum is stored rounded half up by one bit and
saturated to 14 bits at both ends, with its exponent raised by 1. Each pair's
output shift is predicted from the width of its previous block's largest sum
and from the slow level of its block peaks, and restarts at 8 after reset or a
block sent as zero. ``dv/model/fbank_exp_study.py`` applies other shift rules
to the same sums over long runs (filter bank note, Sudden peaks). At 2.5G the echo
partitions below ``ceil(echo_parts / 2)`` and the NEXT partitions at delay 0
are active, so both rates cover the same cable span.

The coefficient update (power estimate, reciprocal, scaled error, gradient
rounding, constraint merge) is modeled in floating point only. The update note
gives the index and the Newton step of the reciprocal, but the seed table
itself is written by a generator in the RTL tree and its rule is not in the
note, so a bit-true update cannot be written from the specification yet. The
launch scale of the constraint (``k`` from 0 to 4, taken from the partition's
peak in the sweep before), the exponent bias of the constraint streams and the
merge shift (down to -17) change only the rounding of that path, so the
floating-point model has no counterpart for them.

Cross-checks with the unit benches
----------------------------------

* ``dv/model/gen_xform_vectors.py`` writes 33 transform jobs (13 forward, 20
  plain inverse with and without the ``(-1)^k``) with the model's integer outputs
  into ``dv/tests/cases/xform/bittrue_path.txt``. The transform path bench runs
  them with a tolerance of 0 LSB as ``xform_path_bittrue_s1``. That bench ties
  the fine input low, so the fine inverse is checked only in the model.
* ``model_bank`` replays the filter bank bench's stimulus from
  ``dv/tests/cases/canceller/fbank`` through ``abt_bank.py`` and requires its
  expected outputs and exponents bit for bit. Those values come from the
  canceller bench's own model, so the two implementations check each other.
  The vectors saturate about half of the stored components, at both ends.
* ``model_bank`` also reads the constraint launches of the ``update``,
  ``update_2g5`` and ``reset`` vectors. Every launched partition must be in the
  active set of its block, and every launch exponent (``3 - k``) must lie in
  -1 to 3. At 2.5G with ``echo_parts`` at 3 the vectors launch E1, which only
  the rounded-up count allows.

Canceller algorithm
-------------------

The floating-point canceller is the algorithm of the update note, with these
choices where the note leaves a value open:

* Spectra are unnormalized 128-point DFTs. The estimate of block ``m`` is the
  last 64 samples of the inverse transform of ``sum_j W_j X_(m-j)``, and the
  error spectrum is the DFT of 64 zeros followed by the error block.
* The sweep of block ``n`` reads the coefficients, forms the estimate, then
  adds ``2^-mu * conj(X_(n-D-j)) * E_(n-D) / (sum_q P_q + 2^22)`` to every
  served partition. D is 5 at 5G and 4 at 2.5G. At 5G the model's D is one
  block shorter than the block's 6 (coefficient update note, Update delay
  and latency budget).
* The model works in ADC LSB, while ``r`` reaches the error transform in
  s11.4. A register shift ``s`` is therefore the model's step ``2^-(s-4)``.
* ``P_q`` per bin is smoothed with weight 2^-3, TX pair ``n mod 4`` in block
  ``n``. Its first refresh loads the instantaneous power, and a pair enters
  the sum only after that.
* Lanes alternate on block parity (first partition in even blocks) when both
  partitions adapt.
* One adapting partition per block, in round robin over lane index, is
  launched for the constraint. It takes no gradient from its launch until its
  correction (the spectrum of taps 64 to 127) is subtracted five blocks later
  at 5G and three at 2.5G. In the merge block its lane partner takes no
  gradient either.
* In DATA the error of sample ``i`` is the slicer error of the symbol whose
  main sample is ``r`` sample ``i``. The block feeds the s4.11 slicer error to
  the error transform in place of the s11.4 ``r`` without rescaling, so the
  model counts one level of slicer error as 2^7 ADC LSB.
* A pipeline restart (entry to LISTEN or AGC) clears the coefficients, the
  delay line and the power estimates.

Equalizer and AGC
-----------------

The equalizer follows the receive equalizer note. It computes in double
precision and holds every value that the note gives a format in that format
(see Formats below). The AGC output ``x`` is a quarter of the level, and the FFE output is
``y = 4 sum c_k x(n-k)``, saturated to +-128. The FFE starts as a unit impulse
at the main tap, which the note puts at 10, and ``y(n)`` decides the symbol
whose main sample is ``x(n - main)``. Both LMS loops are decimated. In phase
``n mod 8`` the FFE updates four taps (``c_k -= 2^-mu e x(n-k)`` with ``e``
clipped to [-2, 2)) and the DFE three (``b_k += 2^-mu e sign(a(n-k))``). An
update reaches the FFE output 10 symbols and the DFE output 6 symbols after the
symbol whose error it uses. FFE taps saturate at +-2 and DFE taps at +-8.
Errors are the soft value minus the decision, and the training decision is the
PAM2 decision of ``z``.

The main tap, the number of LMS phases, the two update delays and the error
clip are the fields of ``abt_rxeq.Adaptation``, so that another start-up or
LMS schedule can be run against the specified one. ``abt_rxeq.SPECIFIED``
holds the values above with the least-squares start of the receive equalizer
note (``abt_rxeq.Start``), which runs in EQ, replaces a pair's FFE and DFE
taps at each of its loads and drops the LMS updates in flight. A pinned pair
is solved with its main tap held at its pin, 1.0 or -1.0 where its
``rx_polarity`` bit is set, and keeps its live main tap at the load. Once
its last start has loaded, a pair takes the tracking steps of DATA.
Every model test uses ``SPECIFIED`` unless it says otherwise, and
``abt_rxeq.LMS_ONLY`` trains by LMS alone.

The loops run as the control word of the sequencer note gives them:

.. list-table::
   :header-rows: 1

   * - State
     - DC
     - AGC
     - FFE
     - DFE
   * - LISTEN (slave)
     - yes
     - first ``agc_blocks`` blocks
     - yes
     - yes
   * - AGC
     - yes
     -
     -
     -
   * - ECHO, NEXT
     - trim on ``r``
     -
     -
     -
   * - TIMING
     -
     - first ``agc_blocks`` blocks
     - yes
     - yes
   * - EQ
     -
     -
     - yes
     - yes
   * - EXCHANGE
     -
     -
     - yes
     - stopped by the export
   * - DATA
     - slow
     -
     - tracking
     - no (modulo mode)

The DC estimate has a time constant of 4,096 symbols while it is acquired and
65,536 symbols in DATA, as in the converter note. In ECHO and NEXT it
integrates the cancelled signal of each block with the same time constant, as
the converter's trim does, and the model removes it unrounded. Entry to LISTEN,
and a master's entry to AGC, reset the FFE to the unit impulse and the DFE to
zero. A slave's entry to AGC keeps the taps that LISTEN trained on pair A and
on every pair whose short-term MSE is under 0xC000, and restarts the others.
Every entry to LISTEN or AGC starts the MSE averages from zero.

The MSE averages follow the equalizer note symbol by symbol (``e`` clipped to
magnitudes below 1, 2^-7 and 2^-13), and the long-term one holds while its pair
is frozen. In DATA a pair freezes, as the sequencer note gives it, once its
block MSE (the mean over 64 symbols) exceeds the larger of 2.75 times its
long-term MSE and 0x1000 (0.0625 squared levels), the reset values of
``MSE_THRESH.RATIO`` and ``MSE_THRESH.FLOOR``. Its FFE, DFE and canceller
updates then stop until ``FREEZE.HOLD`` (8) block ends have passed without a
new jump, and a pair frozen by a jump also stays frozen while its short-term
MSE is at or above the EQ exit level. As in the sequencer, a jump disarms the
pair, and until the pair has thawed and its long-term MSE has caught up with
its short-term MSE, only a block MSE that is also at or above the EQ exit
level counts as a jump.
The model takes the freeze in the equalizer's own time, without the few cycles
that the sequencer adds. Entry to EXCHANGE exports the DFE taps, which the
partner then uses as its precoder. In a slave, pair A keeps its main tap at its
pin in every state but IDLE and SILENT, because its timing loop is running. The
model has no timing loop, because it works on samples taken after the phase was
chosen.

The AGC follows the converter note. The equalizer input is ``r`` times the gain
over 64, saturated to +-32 (s5.11). While the AGC adapts, each sample moves
the gain by ``2^-mu_agc (target - |x|)``, and the gain stays in [0, 8). At the
end of the window the gain takes the mean of its values after each sample of
the window's last blocks, as the converter note (Held gain) gives it. The
target is the ``AGC.TARGET`` code in u4.8. For its own link the model takes
the value that the receive equalizer note gives for the cable (0x340 at 100 m
and 5G, 0x2A0 at 100 m and 2.5G, 0x240 at 10 m).

A step is ``2^-shift``. The schedule restarts at each state entry, the echo
loop runs its second gear in NEXT, every loop runs its tracking shift in
DATA, and the FFE and DFE run theirs from EXCHANGE on, as in the sequencer. The model's defaults are the register reset values:

.. list-table::
   :header-rows: 1

   * - Loop
     - First gear
     - Second gear
     - DATA
   * - echo
     - 6 for 384 blocks
     - 7
     - 18
   * - NEXT
     - 6 for 512 blocks
     - 8
     - 18
   * - FFE
     - 11 for 320 blocks
     - 12
     - 14
   * - DFE
     - 11 for 320 blocks
     - 12
     - not used
   * - AGC
     - 6 for 32 blocks
     - 8
     - not used

The model's own link runs as a master, with ECHO 512 blocks, NEXT 1,024,
TIMING 384, EXCHANGE 16 and DATA 256. EQ ends as the sequencer ends it, at the
first block end where the short-term and the long-term MSE of every pair are
below the reset value of ``MSE_THRESH.EQ`` (-14.1 dB) and the least-squares
start has given its last load, and times out after the
reset value of ``LIMIT.BLOCKS`` (4,096 blocks). A link that times out stops there, because the
block would fall back to full training. The partner sends PAM2 in TIMING, EQ
and EXCHANGE and precodes DATA with the model's exported taps.

Formats
~~~~~~~

At slicer SNRs near 50 dB the quantization of the equalizer is no longer small
against the noise, so the model holds each value in the format that the
receive equalizer and converter notes give it. ``abt_rxeq.Formats`` has one
switch per group, all on in the specified equalizer, and ``abt_rxeq.EXACT``
turns them all off. The dump replay runs the chain twice, once with
``EXACT`` (the double-precision model, which is the reference of the
requirement) and once with ``SPECIFIED_FORMATS`` (the formats model, a
consistency check of the implementation).

.. list-table::
   :header-rows: 1

   * - Switch
     - Values and format in the model
   * - ``input``
     - ``r`` rounded to s11.4, the gain truncated to its u3.9 code, ``eq_i`` as
       ``floor((r g + 128) / 256)`` in s5.11, the FFE delay line on the top
       15 bits of ``eq_i`` (s5.9, truncated), and the start's input saturated
       to s4.11
   * - ``taps``
     - FFE accumulators in s1.26, saturated at their range, and the filter on
       the top 14 bits of s1.14 (s1.12, truncated)
   * - ``sums``
     - the products of FFE taps 2i and 2i + 1 summed and truncated to s8.14
       ahead of the adder tree
   * - ``output``
     - ``y`` and ``z`` rounded half up to s7.11 and saturated, the slicer error
       saturated to s4.11
   * - ``dfe``
     - DFE accumulators in s3.20, the filter and ``dfe_taps_o`` on s3.10
       (truncated)
   * - ``lms``
     - FFE error truncated to s1.10 and clipped to [-2, 2), sample truncated to
       s5.7, DFE error in s4.11, each product shifted into its accumulator with
       rounding down
   * - ``soft``
     - soft value rounded half up to s4.7 and wrapped, and the slicer SNR taken
       from it as the testbench takes the block's
   * - ``start``
     - least-squares loads rounded half up to s1.14 and s3.10 and saturated

The replay takes the exported DFE taps (s3.10) and the captured FFE taps,
AGC gains and DC offsets from the block's registers and snapshot, so their
formats hold there without a switch. The partner's precoder is bit-true
(``abt_thp.py``).

The notes leave a few roundings open, and the model takes the choice given
here: the rounding of ``y`` (half up), the error conversion from s4.11 to
s1.10 (truncation), the FFE step (the product is shifted down, then
subtracted), the error of the DFE LMS (the saturated slicer error), the
rounding of ``dfe_taps_o`` from its accumulator (truncation) and that of the
start's loads (half up). With ``output`` or ``lms`` switched on alone the
replays of ``top_precode_skew_s1`` and ``top_precode_phase_5g_c3_s1`` move by
at most 0.01 dB, so none of these choices matters at the figures'
resolution. ``dv/model/test_rxeq.py`` checks the FFE step against an integer
form of its datapath at steps of 2^-11 to 2^-15, and the RTL of the FFE forms
its step in the same way.

The FFE truncates the sum of the products of taps 2i and 2i + 1 to s8.14
ahead of its adder tree (receive equalizer note, Formats), and the switch
``sums`` holds that truncation, which ``dv/model/test_rxeq.py`` checks against
an integer form of the datapath. It lowers ``y`` by 2^-9 on average, which
alone would cost about 0.03 dB of slicer SNR at 52 dB. We replayed the dumps of
``make test`` of b2a2733 with ``dv/model/formats_study.py --without sums``,
which adds a run with every switch on but ``sums``. Against that run the
formats column moves by -0.08 to +0.08 dB per pair on the 10 m channel at 5G
(``top_precode_skew_s1``, ``top_model_short_5g_s1`` and
``top_link_master_short_s2``, 0.00 dB in the mean of the 12 pairs) and by at
most 0.01 dB on the 100 m channel (``top_link_master_5g_s1`` near 38 dB and
``top_link_master_2g5_s1`` near 43 dB). The moves go both ways, because the
changed output also changes the path of the LMS, so the expected loss lies
within the spread of one run.

``dv/model/formats_study.py`` replays the dump of a link test from the
capture on with each switch on alone. For ``top_precode_skew_s1`` (10 m, 5G,
from ``make test`` of 767445c, with the FFE tracking DATA at 2^-13) it gave
these slicer SNRs:

.. list-table::
   :header-rows: 1

   * - Formats
     - Pair 0
     - Pair 1
     - Pair 2
     - Pair 3
   * - none (double precision throughout)
     - 51.71
     - 47.67
     - 51.48
     - 52.53
   * - ``input`` alone
     - 51.69
     - 47.64
     - 51.47
     - 52.48
   * - ``taps`` alone
     - 51.40
     - 47.50
     - 51.28
     - 52.09
   * - ``soft`` alone
     - 51.67
     - 47.65
     - 51.44
     - 52.47
   * - ``output``, ``dfe``, ``lms`` or ``start`` alone
     - 51.71
     - 47.67
     - 51.48
     - 52.53
   * - all
     - 51.31
     - 47.50
     - 51.15
     - 52.02
   * - all, the plant's own echo and NEXT as the estimate
     - 51.56
     - 47.83
     - 51.37
     - 52.36
   * - block (testbench)
     - 51.10
     - 47.45
     - 51.00
     - 51.93

So the 14-bit FFE taps of the filter cost 0.17 to 0.44 dB on this link, and
the formats together 0.17 to 0.51 dB. The ideal estimate shows what the
model's own canceller still costs. Its cancellation in DATA (52.5 to
55.1 dB) is above the block's (51.9 to 53.4 dB), which may account for part
of the 0.05 to 0.21 dB by which the block stays below the model. The
canceller's update is not bit-true (see above), so this was not traced
further. On ``top_precode_phase_5g_c3_s1`` of 19e3e2f, whose pair 3 had the
largest gap there (0.42 dB), the formats took that pair from 52.56 to
52.16 dB, the ideal estimate brought it back to 52.47 dB, and the block read
51.74 dB.

Channels
--------

``dv/tests/cases/gen_channels.py`` designs the cable plant with SciPy and
writes it to ``dv/tests/cases/channels``. Each pair's through response comes
from a minimum-phase fit to the Cat6a loss law ``1.82 sqrt(f) + 0.0091 f`` dB
per 100 m (f in MHz), with the DAC hold, a second-order TX filter at the symbol
rate, a third-order RX filter at 0.75 times the symbol rate and a 100 kHz
transformer high-pass. The echo is a hybrid leakage that rises with frequency
plus connector reflections with their round-trip cable loss. Each NEXT response
is a near-end coupling plus distributed couplings over the first metres, equal
in both directions. White noise 60 dB below the TX reference is added at the
ADC. All pairs are sampled on one receive clock, so skew shows up as a
different sampling phase per pair.

Every response is cut to the canceller span (512 echo and 128 NEXT taps at 5G,
256 and 64 at 2.5G) with a short taper, and the reference channel is the cut
one. The energy left out by the cut is recorded in the metadata. On the 100 m
channel it is -36 to -49 dB of the echo, so the far-end reflections of a real
100 m cable would limit cancellation near 40 dB.

.. list-table::
   :header-rows: 1

   * - Channel
     - IL at Nyquist
     - Echo
     - NEXT per disturber
     - Partner
     - Noise
     - Delays (symbols)
   * - ``ref100m_5g``
     - 27.6 dB
     - -14.4 to -13.9 dB
     - -37 to -29 dB
     - -13.7 dB
     - 1.25 LSB
     - 194, 199, 206, 214
   * - ``ref100m_2g5``
     - 19.1 dB
     - -14.3 to -13.9 dB
     - -37 to -29 dB
     - -11.1 dB
     - 1.04 LSB
     - 96, 98, 102, 106
   * - ``short10m_5g``
     - 2.8 dB
     - -15.1 to -13.9 dB
     - -36 to -28 dB
     - -4.4 dB
     - 0.44 LSB
     - 16, 17, 17, 18
   * - ``short10m_2g5``
     - 1.9 dB
     - -14.9 to -13.7 dB
     - -36 to -28 dB
     - -4.0 dB
     - 0.41 LSB
     - 7, 7, 8, 8

Levels are powers relative to the TX reference (the DAC signal through the
front-end filters alone) for a white DAC signal. The skews are 0, 12, 31 and
50 ns at 100 m and 0, 1.5, 3 and 5 ns at 10 m.

For each channel the generator writes ``<channel>_<rate>_il``, ``_echo`` and
``_next`` twice, as ``.hex`` for ``$readmemh`` and as ``.txt`` with the same
values as decimals, plus ``<channel>_<rate>.json`` with the metadata. The first
line of every tap file names the generator. A tap is an integer in units of
2^-16 ADC LSB per DAC LSB, in 24-bit two's complement in the hex files. The
order is pair-major: the through and echo files hold pair 0 first, and the NEXT
file holds, for each receive pair, its three sources in ascending pair order.
Tap 0 of an echo or NEXT response belongs to the ADC sample taken in the
symbol of the DAC code, so the converters' own latency is inside the response.
A through response starts ``delay_symbols`` after the partner's symbol, and its
main cursor is near tap 4.

The bench forms each ADC sample as the sum of every tap times its DAC code,
plus noise of ``noise_rms_lsb``, rounded to the nearest code and clipped to 12
bits.

Feeding the model from the testbench
------------------------------------

The top-level bench dumps one text line per converter strobe, and the model
replays it:

``python3 dv/model/abt_model.py --dump run.txt --meta run.json``

The first line must be the first symbol of a block, so that line ``64n`` starts
block ``n`` of the dump. Every block has 64 strobes at both rates, so a dump
that starts in the first cycle out of IDLE meets this.

.. list-table::
   :header-rows: 1

   * - Columns
     - Contents
   * - 1
     - ``link_state_o`` code
   * - 2 to 5
     - ADC codes of pairs 0 to 3 (``adc_data_i``)
   * - 6 to 9
     - DAC codes of pairs 0 to 3 (``dac_data_o``), the same strobe
   * - 10 to 13 (optional)
     - soft values of pairs 0 to 3, s4.7 integers
   * - 14 to 17 (optional)
     - hard codes of pairs 0 to 3
   * - 18 to 21 (optional)
     - the partner's training level whose main cursor is in this ADC sample,
       zero where there is none

The model moves the port samples into the canceller's framing. The converter
interface hands an ADC code to the canceller two symbols after it is taken
(``rx_o``), and ``dac_data_o`` carries the precoder output of the previous
symbol, so sample ``i`` of block ``n`` is the ADC code of line ``64n + i - 2``
and the DAC code of line ``64n + i + 1``. With ``"framing": "canceller"`` the
columns are taken as already in that framing, which is how the model's own
runs are written.

.. list-table::
   :header-rows: 1

   * - Key in the JSON file
     - Meaning
   * - ``rate``
     - ``5g`` or ``2g5``
   * - ``precode_sample``
     - per pair, the line whose ADC code holds the main cursor of the partner's
       first precoded symbol
   * - ``framing``
     - ``ports`` (default) or ``canceller``
   * - ``role``
     - ``master`` (default) or ``slave``
   * - ``gears``
     - per loop (``echo``, ``next``, ``ffe``, ``dfe``, ``agc``) the programmed
       ``[shift0, blocks0, shift1, blocks1, shift_track]``, blocks being 16
       times the register durations. Loops left out keep the reset values.
   * - ``agc_target``, ``agc_blocks``, ``echo_parts``
     - the programmed ``AGC.TARGET`` code, ``LIMIT.AGC_BLOCKS`` and echo
       partitions
   * - ``channel``
     - channel name, for the cancellation measurement and for the AGC target
       when ``agc_target`` is not given
   * - ``agc_gain_code``
     - four AGC gain codes (u3.9), held by the model from the start instead of
       its own AGC
   * - ``dfe_export``
     - the block's exported DFE taps (4 x 24, s3.10), which the model takes as
       its own export on entry to EXCHANGE
   * - ``capture``
     - the block's state at a capture boundary: ``block`` (the dump block of
       the boundary), ``done_block`` (the first block after the capture ended),
       ``ffe`` (4 x 32, s1.14), ``agc_gain_code`` and ``dc`` (s11.4)
   * - ``snr_lines``
     - the dump lines ``[first, end)`` of the testbench's own SNR window on the
       RX strobe
   * - ``aided``
     - train on the partner levels of columns 18 to 21 instead of decisions
   * - ``ffe_main``
     - FFE main tap, 10 unless given
   * - ``rx_polarity``
     - per pair, 1 where ``POLARITY.INVERT`` is set, which gives the expected
       sign of the polarity check and the sign of a pinned main tap

The partner precodes with the taps that the block exported. A model trained on
its own from the same samples ends with other DFE taps and another FFE, and in
DATA its FFE must then move to the block's precoder through decisions that are
already wrong, which leaves every pair near 24 dB. Decision-directed training
is also chaotic, so even with the right export two runs of one algorithm end
some dB apart on the 100 m channel. The model therefore takes the block's own
state where the ports and registers show it:

* the exported DFE taps, read from ``DFE_TAP`` at the start of EXCHANGE, which
  are also the partner's precoder,
* the FFE taps, AGC gains and DC offsets of a snapshot. The testbench gives
  ``CMD.CAPTURE`` as DATA is entered, waits for ``IRQ_STATUS.CAPTURE_DONE``
  and reads the four pair records and the header through the snapshot window,
* the dump block of the capture boundary, from the header epoch and one read of
  ``EPOCH`` that starts and ends within one dump block.

Every loop of the block is frozen from the capture boundary until the capture
is done, and the model freezes its own loops over the same blocks. Its
cancellers and DC estimate take the freeze at the boundary block. Its
equalizer takes it, together with the captured FFE taps and AGC gains, five
blocks earlier at 5G and three at 2.5G, because that is where the samples are
that the block's equalizer is working on at the boundary (canceller sum, AGC
and FFE latency of the unit notes). The cancellers are the model's own,
trained on the same samples.

The report gives, per pair, the slicer SNR of the double-precision model
(``model_snr_db``) and of the formats model (``model_formats_snr_db``) and,
with soft values in the dump, the block's own slicer SNR from the dump. Every
other key comes from the double-precision run. With ``snr_lines`` both cover
the testbench's SNR window, the model's moved back by the receive latency of
the unit notes. Without it both cover the second half of DATA. Slicer SNR is 85
(the mean square of the PAM16 levels) over the mean squared slicer error. With
a channel name the report also gives the cancellation (echo and NEXT power over
the power left after cancellation, over the last 16 blocks of NEXT and of
DATA). It also lists the AGC codes in use at the end, the model's own AGC codes
at the capture (``model_agc_gain_code``), the symbols that each pair spent
frozen by MSE jumps (``model_frozen_symbols``), the main tap and the exported
DFE taps.

The link tests pass the programmed gears, AGC target and length, role, the main
tap of the equalizer package, the exported taps, the captured state and the SNR
window. They check that the AGC gains of the snapshot equal the ``PAIR_AGC_GAIN``
registers, and that each pair's slicer SNR, as the testbench measures it, lies
within 0.5 dB of the model's on either side. On the 100 m reference channel
the check is made against the double-precision column, which is the
requirement. On the other channels it is made against the formats column as
a consistency check, because at 10 m the formats alone cost up to 0.5 dB
(see Formats). Every test prints both columns and names the column it
checked in its results. Independently of the model, the
testbench measures each pair's cancellation as the power of the plant's own
echo and NEXT over what the cancelled signal leaves of it, in windows of 1,024
symbols at the end of NEXT, midway through DATA and at its end. A pair fails if
the lower DATA figure is more than 1.0 dB under its end of NEXT, and, in every
link test but the deskew and precode skew tests, if any figure is under 50 dB. ``test_dump_replay.py`` replays a
run of the model in port framing with its state at DATA entry and gets each
pair's SNR within 0.1 dB of the run itself. That run holds the specified
formats, so the formats column is the one compared with it, and the
double-precision column must lie within 0.5 dB of the formats column on that
100 m link at 2.5G.

The comparison runs in every top-level link test that reaches DATA, but for
the exceptions in the known issues (model_comparison_scope). The partition
tests give the programmed echo partitions in the JSON file, and the count
change tests replay the whole run, across the refused restore and the new
training. The chain restarts its canceller on entry to LISTEN and AGC, as the
block restarts its pipeline there, so a slave's replay and a replay across a
fallback train their cancellers on the last training alone.

Results
-------

The model's tests are the ``model_*`` entries of ``dv/tests.list``, and
``dv/model/test_rxeq.py`` checks the equalizer formats, the LMS timing and the
loop controls per state against the notes. The equalizer also runs the checks
of a pair that no longer follows the partner in EQ (receive equalizer note):
the restart to the unit impulse with its start owed again, and the turn of a
pair whose largest FFE tap has the wrong sign, with an expected sign per pair
for ``POLARITY.INVERT``. ``dv/model/test_rxeq_lock.py`` (``model_rxeq_lock``)
fires each one on a constructed pair and keeps a trained pair quiet, and
``dv/unit/rxeq/gen_restart_vectors.py`` takes the model's restart and turn as
the expected outcome of the equalizer bench's ``rxeq_restart_*`` and
``rxeq_turn_open_window_s3`` tests. The figures below were printed by
these tests (seed 3 for the links, seed 7 for the canceller), on the commit
given where a row names one.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - bit-true transform against numpy.fft, 200 random jobs each way
     - forward at most 0.87 LSB (0.31 RMS), inverse at most 1.09 LSB
       (0.39 RMS), on 60e8669
   * - bank sweep against exact sums, steady exponents
     - at most 0.77 output LSB, no saturation, peak between 2^12 and 2^15,
       on 60e8669
   * - bank sweep against the canceller bench's vectors
     - bit exact, outputs and exponents, with the level raising some of the
       output shifts (filter bank note, Tests)
   * - constraint launches of the canceller bench's update vectors
     - 61 launches, every partition active, exponents -1 to 3, on 3ddd49c
   * - bit-true estimate path against direct convolution, with the channels'
       own echo and NEXT as coefficients
     - at most 1.17 ADC LSB at 100 m and 0.34 at 10 m (estimate LSB 1/4 and
       1/8 ADC LSB), on 3ddd49c
   * - cancellation that the estimate's arithmetic alone allows, 100 m
     - 59.4 to 60.7 dB at 5G, 58.9 to 59.9 dB at 2.5G, on 3ddd49c
   * - floating-point cancellation after NEXT, ``ref100m_5g``
     - 53.7, 54.1, 54.3, 54.5 dB, on 6fb5baf
   * - floating-point cancellation after NEXT, ``ref100m_2g5``
     - 58.4, 58.2, 57.9, 57.8 dB, on 6fb5baf
   * - replay of a 2.5G link in port framing, started in the run's own state
     - SNR within 0.1 dB of the run on every pair

We read the 2 LSB of the requirement in ADC LSB, the unit of the samples that
the estimate cancels, because the estimate's own LSB changes from block to
block with the output shift.

Slicer SNR against the block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link tests compare the block's slicer SNR with the model replayed from the
block's captured state, as described above. The testbench passes the FFE main
tap of the equalizer package to the model. Each cell gives the block's SNR,
the double-precision model's, the formats model's and the block's difference
from the column that the test checks (the double-precision one at 100 m, the
formats one at 10 m), in dB, from ``make test`` of 79cb1d5, with the FFE
tracking DATA at its reset value of 2^-14 (``GEAR_FFE``).

.. list-table::
   :header-rows: 1

   * - Test
     - Pair 0
     - Pair 1
     - Pair 2
     - Pair 3
   * - ``top_link_master_5g_s1``, 100 m, 5G
     - 37.99, 38.17, 38.15, -0.18
     - 35.16, 35.25, 35.23, -0.09
     - 38.17, 38.27, 38.27, -0.10
     - 38.00, 38.18, 38.16, -0.18
   * - ``top_link_master_2g5_s1``, 100 m, 2.5G
     - 43.63, 43.67, 43.61, -0.04
     - 42.50, 42.57, 42.52, -0.07
     - 43.73, 43.77, 43.73, -0.04
     - 43.78, 43.83, 43.75, -0.05
   * - ``top_model_short_5g_s1``, 10 m, 5G
     - 52.24, 52.61, 52.19, +0.05
     - 47.71, 48.03, 47.81, -0.10
     - 51.00, 51.65, 51.22, -0.22
     - 51.66, 52.12, 51.75, -0.09
   * - ``top_precode_skew_s1``, 10 m, 5G
     - 51.70, 52.15, 51.80, -0.10
     - 47.19, 47.42, 47.24, -0.05
     - 51.06, 51.49, 50.96, +0.10
     - 52.27, 52.91, 52.45, -0.18
   * - ``top_precode_phase_5g_c0_s1``, 10 m, 5G
     - 51.14, 51.42, 51.05, +0.09
     - 47.23, 47.41, 47.29, -0.06
     - 51.29, 51.25, 51.18, +0.11
     - 52.11, 52.99, 52.42, -0.31
   * - ``top_precode_phase_5g_c1_s1``, 10 m, 5G
     - 51.23, 51.41, 51.20, +0.03
     - 47.43, 47.54, 47.39, +0.04
     - 51.07, 51.30, 50.97, +0.10
     - 52.52, 53.13, 52.58, -0.06
   * - ``top_precode_phase_5g_c2_s1``, 10 m, 5G
     - 51.53, 52.04, 51.81, -0.28
     - 47.28, 47.33, 47.28, 0.00
     - 51.39, 51.52, 51.33, +0.06
     - 52.29, 52.89, 52.34, -0.05
   * - ``top_precode_phase_5g_c3_s1``, 10 m, 5G
     - 51.47, 51.85, 51.14, +0.33
     - 47.27, 47.40, 47.25, +0.02
     - 51.20, 51.44, 51.14, +0.06
     - 52.68, 53.23, 52.92, -0.24
   * - ``top_parts_change_up_5g_s5``, 10 m, 5G, 5 to 7 partitions
     - 51.85, 52.21, 51.79, +0.06
     - 47.31, 47.51, 47.37, -0.06
     - 51.98, 52.54, 52.01, -0.03
     - 51.89, 52.34, 51.86, +0.03
   * - ``top_link_master_short_s2``, 10 m, 5G
     - 50.37, 50.69, 50.46, -0.09
     - 48.07, 48.31, 48.12, -0.05
     - 51.91, 52.45, 51.96, -0.05
     - 52.71, 53.24, 52.75, -0.04
   * - ``top_link_slave_2g5_p100_s4``, 100 m, 2.5G, slave
     - 37.78, 37.78, 37.77, 0.00
     - 42.37, 42.34, 42.30, +0.03
     - 43.72, 43.73, 43.64, -0.01
     - 43.55, 43.61, 43.53, -0.06
   * - ``top_link_master_2g5_s2``, 100 m, 2.5G
     - 43.59, 43.60, 43.54, -0.01
     - 42.54, 42.63, 42.58, -0.09
     - 43.79, 43.85, 43.78, -0.06
     - 43.61, 43.68, 43.61, -0.07
   * - ``top_link_slave_p100_s1``, 100 m, 5G, slave, +100 ppm
     - 37.63, 37.78, 37.75, -0.15
     - 35.20, 35.32, 35.31, -0.12
     - 38.27, 38.44, 38.39, -0.17
     - 37.64, 37.79, 37.76, -0.15
   * - ``top_link_slave_m100_s2``, 100 m, 5G, slave, -100 ppm
     - 37.29, 37.41, 37.39, -0.12
     - 35.13, 35.22, 35.21, -0.09
     - 37.95, 38.07, 38.05, -0.12
     - 37.67, 37.78, 37.76, -0.11
   * - ``top_link_slave_0ppm_s1``, 100 m, 5G, slave, 0 ppm
     - 37.17, 37.33, 37.31, -0.16
     - 35.24, 35.28, 35.27, -0.04
     - 38.07, 38.17, 38.16, -0.10
     - 37.30, 37.49, 37.47, -0.19
   * - ``top_link_slave_0ppm_s3``, 100 m, 5G, slave, 0 ppm
     - 35.29, 35.37, 35.36, -0.08
     - 34.87, 34.96, 34.94, -0.09
     - 37.70, 37.86, 37.83, -0.16
     - 37.54, 37.70, 37.67, -0.16
   * - ``top_parts_10m_5g_s1``, 10 m, 5G, 7 partitions
     - 51.51, 51.91, 51.58, -0.07
     - 47.58, 47.79, 47.62, -0.04
     - 51.20, 51.60, 51.28, -0.08
     - 51.21, 51.57, 51.26, -0.05
   * - ``top_parts_10m_2g5_s2``, 10 m, 2.5G, 4 partitions
     - 51.39, 51.83, 51.35, +0.04
     - 51.22, 51.49, 51.15, +0.07
     - 48.76, 49.01, 48.78, -0.02
     - 51.90, 52.37, 51.94, -0.04
   * - ``top_parts_2g5_below_s4``, 10 m, 2.5G, 2 partitions
     - 51.86, 52.39, 51.92, -0.06
     - 50.37, 50.62, 50.37, 0.00
     - 48.52, 48.73, 48.57, -0.05
     - 50.94, 51.39, 50.94, 0.00
   * - ``top_parts_change_5g_s3``, 10 m, 5G, 7 to 5 partitions
     - 51.71, 52.05, 51.71, 0.00
     - 47.87, 48.16, 47.93, -0.06
     - 51.59, 52.14, 51.72, -0.13
     - 51.47, 51.86, 51.51, -0.04
   * - ``top_parts_change_2g5_s6``, 10 m, 2.5G, 2 to 4 partitions
     - 51.78, 52.11, 51.72, +0.06
     - 50.94, 51.24, 50.76, +0.18
     - 49.30, 49.41, 49.22, +0.08
     - 51.62, 51.90, 51.62, 0.00
   * - ``top_parts_change_cap_5g_s7``, 10 m, 5G, 7 to 8 partitions
     - 51.30, 51.74, 51.36, -0.06
     - 48.19, 48.46, 48.20, -0.01
     - 52.07, 52.42, 52.11, -0.04
     - 50.91, 51.22, 50.94, -0.03
   * - ``top_retrain_trained_10m_5g_s1``, 10 m, 5G, before the request
     - 51.42, 51.99, 51.47, -0.05
     - 47.66, 47.85, 47.71, -0.05
     - 51.92, 52.25, 52.04, -0.12
     - 51.13, 51.36, 51.22, -0.09
   * - ``top_retrain_trained_100m_5g_s1``, 100 m, 5G, before the request
     - 37.92, 38.09, 38.06, -0.17
     - 35.32, 35.45, 35.44, -0.13
     - 38.17, 38.26, 38.27, -0.09
     - 38.04, 38.15, 38.14, -0.11
   * - ``top_retrain_trained_100m_2g5_s1``, 100 m, 2.5G, before the request
     - 43.42, 43.44, 43.34, -0.02
     - 42.49, 42.60, 42.53, -0.11
     - 43.70, 43.72, 43.64, -0.02
     - 43.70, 43.78, 43.68, -0.08

On the 100 m links every pair is within 0.19 dB of the double-precision model,
which is the requirement, and within 0.17 dB of the formats model, the 5G
slaves included. The 10 m pairs of that run are within 0.33 dB of the
formats model, from 0.31 dB below it (pair 3 of
``top_precode_phase_5g_c0_s1``) to 0.33 dB above it (pair 0 of
``top_precode_phase_5g_c3_s1``), and from 0.04 dB above to 0.88 dB below
the double-precision model (pair 3 of ``top_precode_phase_5g_c0_s1``), where
13 of the 60 pairs are more than 0.5 dB below. The formats account for most of that (see Formats and the known
issue model_high_snr), and the 10 m channel is not the requirement's.
``top_parts_10m_5g_s1`` fails on its cancellation, not on the comparison.

``make coverage`` of ad71271 ran every test of this table but
``top_parts_10m_5g_s1`` under Verilator as well (README, CI time). Only
``top_link_master_2g5_s1`` and ``top_link_master_5g_s1`` had their results
lines compared with the simulator's, in ``make coverage COVERAGE_ALL=1`` on
the RTL and benches of 79cb1d5, and they matched to the last digit.

The comparison can fail. Replayed with 2 LSB RMS of extra noise on every ADC
sample, a dump of the 2.5G link taken with the equalizer training by LMS alone
gives model SNRs 0.8 to 1.3 dB below the block, and the test reports all four
pairs as more than 0.5 dB apart. This was not run on this tree.

Model links
~~~~~~~~~~~

The link runs check that EQ is left on the MSE threshold before the block
limit, that the PAM16 error count over the second half of DATA (8,192 symbols
per pair) matches the measured SNR, that no pair is at 24.1 dB (the SNR of
decisions that do not follow the partner), and on the 100 m channel that
cancellation in DATA reaches 50 dB. ``model_link_specified`` and
``model_link_wide_input`` train on the partner's known levels, and
``model_dd_training`` trains on decisions as the block does. The wide input
saturates at +-64 at the equalizer input (256 levels) instead of the
specified +-32 (128 levels).

Trained by LMS alone (``abt_rxeq.LMS_ONLY``), the model does not bring pair 1
of the 100 m channel at 5G, the pair sampled beside the 0.5 precursor, to the
EQ exit threshold within the EQ state, on known levels or on its own
decisions. No start-up by LMS alone that we ran (main taps 12 and 14, other
seeds, and the first gear held through EQ) reaches it reliably. An FFE and
DFE of the specified size, with ideal decisions and the optimum taps for that
channel and noise, would give pair 1 a slicer SNR of 35.5 dB (37.2 dB with the
main tap at 14), so the limit is the LMS and not the filter size. At 2.5G on
the 100 m channel LMS alone leaves EQ less than 100 blocks before its limit.
Decision-directed training by LMS alone can also lock a pair into a state that
passes the EQ exit check (known issue dfe_self_lock).

Not covered
-----------

* The coefficient update is not bit-true, and at 5G its update delay is 5
  blocks where the block's is 6.
* The AGC loop and the MSE averages are modeled in floating point with their
  ranges only. The model has no timing recovery, deskew, snapshot store, clip freeze or
  freeze limit, and no error rotation by the FFE phase in DATA.
* The replay loads the block's FFE and AGC state at the capture boundary, but
  trains its own cancellers. The canceller records of the snapshot are not
  read back.
