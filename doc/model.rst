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
     - floating point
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
output shift is predicted from the width of its previous block's largest sum,
and restarts at 8 after reset or a block sent as zero. At 2.5G the echo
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
  served partition. D is 5 at 5G and 4 at 2.5G.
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
  model counts one level of slicer error as 2^7 ADC LSB. The rotation by the
  FFE phase that the update note proposes is not built, and it is not modeled.
* A pipeline restart (entry to LISTEN or AGC) clears the coefficients, the
  delay line and the power estimates.

Equalizer and AGC
-----------------

The equalizer follows the receive equalizer note in floating point. The AGC
output ``x`` is a quarter of the level, and the FFE output is
``y = 4 sum c_k x(n-k)``, saturated to +-128. The FFE starts as a unit impulse
at tap 6, and ``y(n)`` decides the symbol whose main sample is ``x(n-6)``.
Both LMS loops are decimated. In phase ``n mod 8`` the FFE updates four taps
(``c_k -= 2^-mu e x(n-k)`` with ``e`` clipped to [-2, 2)) and the DFE three
(``b_k += 2^-mu e sign(a(n-k))``). An update reaches the FFE output 10 symbols
and the DFE output 6 symbols after the symbol whose error it uses. FFE taps
saturate at +-2 and DFE taps at +-8. Errors are the soft value minus the
decision, and the training decision is the PAM2 decision of ``z``.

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
     -
     -
     - tracking
     - no (modulo mode)

Entry to LISTEN or AGC resets the FFE to the unit impulse and the DFE and MSE
to zero. Entry to EXCHANGE exports the DFE taps, which the partner then uses
as its precoder. In a slave, pair A keeps its main tap at 1.0 in every state
but IDLE and SILENT, because its timing loop is running. The model has no
timing loop, because it works on samples taken after the phase was chosen.

The AGC follows the converter note. The equalizer input is ``r`` times the gain
over 64, saturated to +-16 (s4.11). While the AGC adapts, each sample moves
the gain by ``2^-mu_agc (target - |x|)``, and the gain stays in [0, 8). The
target is the ``AGC.TARGET`` code in u4.8. For its own link the model takes
the value that the receive equalizer note gives for the cable (0x340 at 100 m
and 5G, 0x2A0 at 100 m and 2.5G, 0x240 at 10 m).

A step is ``2^-shift``. The schedule restarts at each state entry, the echo
loop runs its second gear in NEXT, and every loop runs its tracking shift in
DATA. The model's defaults are the register reset values:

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
     - 13
   * - DFE
     - 11 for 320 blocks
     - 12
     - not used
   * - AGC
     - 6 for 32 blocks
     - 8
     - not used

The model's own link runs as a master, with ECHO 512 blocks, NEXT 1,024,
TIMING 384, EQ 960, EXCHANGE 16 and DATA 256. The partner sends PAM2 in TIMING,
EQ and EXCHANGE and precodes DATA with the model's exported taps.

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
     - the four AGC gain codes (u3.9) that the block reached, held by the model
       from the start
   * - ``dfe_export``
     - the block's exported DFE taps (4 x 24, s3.10), which the model takes as
       its own export on entry to EXCHANGE
   * - ``ffe_data``
     - the block's FFE taps (4 x 32, s1.14) in the first cycle of DATA, loaded
       into the model's FFE on entry to DATA
   * - ``aided``
     - train on the partner levels of columns 18 to 21 instead of decisions
   * - ``ffe_main``
     - FFE main tap, 6 unless given

The report gives, per pair, the model's slicer SNR and, with soft values in the
dump, the block's own slicer SNR, both over the second half of DATA. The
requirement is that the block's SNR lies within 0.5 dB of the model's. With a
channel name it also gives the cancellation (echo and NEXT power over the power
left after cancellation, over the last 16 blocks of NEXT and of DATA). Slicer
SNR is 85 (the mean square of the PAM16 levels) over the mean squared slicer
error. The report also lists the model's final AGC codes and exported DFE
taps.

Note that the partner precodes with the taps that the block exported. A model
trained on its own from the same samples ends with other DFE taps and another
FFE, and in DATA its FFE must then move to the block's precoder through
decisions that are already wrong. Decision-directed training is also chaotic:
the receive equalizer note finds 3 dB per pair between runs of one algorithm
on the 100 m channel at 5G. For the 0.5 dB comparison the model should
therefore start DATA in the block's own state, given by ``agc_gain_code``,
``dfe_export`` and ``ffe_data``. Without these keys the report gives the model
trained on its own. ``test_dump_replay.py`` replays a run in port framing with
that state and gets each pair's SNR within 0.1 dB of the run itself.

Results
-------

The model's tests are the ``model_*`` entries of ``dv/tests.list``, and
``dv/model/test_rxeq.py`` checks the equalizer formats, the LMS timing and the
loop controls per state against the notes. The figures below were printed by
these tests (seed 3 for the links, seed 7 for the canceller).

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - bit-true transform against numpy.fft, 200 random jobs each way
     - forward at most 0.87 LSB (0.31 RMS), inverse at most 1.09 LSB
       (0.39 RMS)
   * - bank sweep against exact sums, steady exponents
     - at most 0.77 output LSB, no saturation, peak between 2^12 and 2^15
   * - bank sweep against the canceller bench's vectors
     - bit exact, outputs and exponents
   * - constraint launches of the canceller bench's update vectors
     - 61 launches, every partition active, exponents -1 to 3
   * - bit-true estimate path against direct convolution, with the channels'
       own echo and NEXT as coefficients
     - at most 1.17 ADC LSB at 100 m and 0.34 at 10 m (estimate LSB 1/4 and
       1/8 ADC LSB)
   * - cancellation that the estimate's arithmetic alone allows, 100 m
     - 59.4 to 60.7 dB at 5G, 58.9 to 60.1 dB at 2.5G
   * - floating-point cancellation after NEXT, ``ref100m_5g``
     - 53.7, 54.1, 54.3, 54.5 dB
   * - floating-point cancellation after NEXT, ``ref100m_2g5``
     - 58.4, 58.2, 57.9, 57.8 dB
   * - replay of a 2.5G link in port framing, started in the run's own state
     - SNR within 0.1 dB of the run on every pair

We read the 2 LSB of the requirement in ADC LSB, the unit of the samples that
the estimate cancels, because the estimate's own LSB changes from block to
block with the output shift.

The link runs check that the PAM16 error count over the second half of DATA
(8,192 symbols per pair) matches the measured SNR, that no pair is at 24.1 dB
(the SNR of decisions that do not follow the partner), and on the 100 m channel
that cancellation in DATA reaches 50 dB. ``model_link_specified`` and
``model_link_wide_input`` train on the partner's known levels, and
``model_dd_training`` trains on decisions as the block does. The wide input
saturates at +-64 at the equalizer input (256 levels) instead of +-16. Slicer
SNR in DATA, per pair:

.. list-table::
   :header-rows: 1

   * - Link
     - Specified, known levels
     - Specified, own decisions
     - Wide input, known levels
   * - ``ref100m_5g``, FFE main tap 6
     - 32.1, 24.8 (968 errors), 33.5, 31.9 dB
     - 30.7, 24.3 (1,639 errors), 32.8, 31.6 dB
     - 31.0, 24.2 (2,838 errors), 33.1, 32.2 dB
   * - ``ref100m_5g``, FFE main tap 10
     - not run
     - not run
     - 32.1, 25.7 (456 errors), 32.2, 31.0 dB
   * - ``ref100m_2g5``
     - 33.9, 32.4, 34.5, 33.2 dB
     - 34.3, 32.5, 34.6, 31.8 dB
     - 33.9, 33.0, 34.7, 33.5 dB
   * - ``short10m_5g``
     - 35.6, 30.8, 36.4, 35.2 dB
     - 35.6, 30.9, 36.4, 35.2 dB
     - 35.6, 30.8, 36.4, 35.2 dB

Cancellation in DATA on ``ref100m_5g`` is 54.6 to 55.5 dB, and on
``ref100m_2g5`` 58.7 to 59.5 dB. The runs that pass make at most 6 symbol
errors per pair.

Pair 1 of the 100 m channel at 5G is the one with the precursor of 0.5, and its
FFE does not converge within the model's EQ state. The other pairs and the
2.5G and 10 m links pass. An FFE and DFE of the specified size, with ideal
decisions and the optimum taps for that channel and noise, would give pair 1
a slicer SNR of 35.5 dB (37.2 dB with the main tap at 14), so the limit is the
LMS start-up and not the filter size. Run alone on the through response with
known levels and no canceller, pair 1 reaches an MSE of -4.6 dB after 200,000
symbols with a step of 2^-13 and about 0 dB with 2^-11, while the other pairs
reach -14 dB with 2^-13 and about -5 dB with 2^-11. The receive equalizer note
reports the same slow pair in its own study (-5.1 dB after 40,000 symbols).
Trained on decisions, the model ends its EQ state (61,440 symbols) with an MSE
over the last 2,048 symbols of -12.2, -4.6, -13.7 and -10.9 dB, so no pair has
reached the EQ exit threshold of the register map (-14.1 dB) by then, and pair
1 is far from it.

Known issues found by the model:

* ``model_link_specified`` and ``model_dd_training``. Pair 1 of
  ``ref100m_5g`` is still at 24 dB at the end of the model's EQ state (960
  blocks) with the specified equalizer start-up and gears, and makes up to
  1,639 errors in 8,192 symbols in DATA. In further runs on decisions, with
  ECHO 256 blocks and TIMING 48, neither the main tap at 10, nor a second FFE
  and DFE gear of 2^-13 with EQ 2,000 blocks, nor EQ 3,000 blocks brought pair 1
  above 25.4 dB. The 2.5G and 10 m links pass.

Not covered
-----------

* The coefficient update is not bit-true.
* The equalizer and AGC are modeled in floating point with their ranges only.
  The model has no timing recovery, deskew, freeze or snapshot, and no error
  rotation by the FFE phase in DATA.
