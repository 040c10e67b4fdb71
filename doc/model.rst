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
output included: each pair's output shift is predicted from the width of its
previous block's largest sum, and restarts at 8 after reset or a block sent as
zero.

The coefficient update (power estimate, reciprocal, scaled error, gradient
rounding, constraint merge) is modeled in floating point only. The note leaves
out the contents of the reciprocal seed table, so a bit-true update cannot be
written from the specification yet.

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

Canceller algorithm
-------------------

The floating-point canceller is the algorithm of the update note, with these
choices where the note leaves a value open:

* Spectra are unnormalized 128-point DFTs. The estimate of block ``m`` is the
  last 64 samples of the inverse transform of ``sum_j W_j X_(m-j)``, and the
  error spectrum is the DFT of 64 zeros followed by the error block.
* The sweep of block ``n`` reads the coefficients, forms the estimate, then
  adds ``2^-mu * conj(X_(n-D-j)) * E_(n-D) / (sum_q P_q + 2^22)`` to every
  served partition. D is 4 at both rates, as in the RTL.
* ``P_q`` per bin is smoothed with weight 2^-3, TX pair ``n mod 4`` in block
  ``n``. Its first refresh loads the instantaneous power, and a pair enters
  the sum only after that.
* Lanes alternate on block parity (first partition in even blocks) when both
  partitions adapt.
* One adapting partition per block, in round robin over lane index, is
  launched for the constraint. It takes no gradient from its launch until its
  correction (the spectrum of taps 64 to 127) is subtracted four blocks later
  at 5G and two at 2.5G. In the merge block its lane partner takes no
  gradient either.
* In DATA the error is the slicer error (soft value minus decision) of the
  symbol whose main sample lies in the block, divided by the AGC gain times the
  FFE main tap. The rotation by the FFE phase that the update note proposes is
  not modeled.

The equalizer follows the receive equalizer note in floating point. The FFE
starts as a unit impulse at tap 6, its output decides the symbol whose main
sample is six symbols older, and both LMS loops are decimated: in phase
``n mod 8`` the FFE updates four taps (``c_k -= 2^-mu e x(n-k)`` with ``e``
clipped to [-2, 2)) and the DFE three (``b_k += 2^-mu e sign(a(n-k))``), at
both rates. Errors are the soft value minus the decision. The FFE adapts from
TIMING on, as the state table of the interface specification gives. The DFE
adapts in EQ only, because the export on entry to EXCHANGE stops it, and its
taps are the partner's precoder set. The training decision is the PAM2 decision, or the
partner's known level where the dump gives one. A step is ``2^-shift``, and
the gears follow the sequencer note: the schedule restarts at each state entry,
the echo loop runs its second gear in NEXT, and every loop runs its tracking
shift in DATA. The model's default schedule is ECHO 256 blocks, NEXT 1,024,
TIMING 48, EQ 960, EXCHANGE 16 and DATA 256, with these gears:

.. list-table::
   :header-rows: 1

   * - Loop
     - First gear
     - Second gear
     - DATA
   * - echo
     - 2^-2 for 192 blocks
     - 2^-3
     - 2^-14
   * - NEXT
     - 2^-2 for 512 blocks
     - 2^-5
     - 2^-14
   * - FFE
     - 2^-11 for 800 blocks
     - 2^-13
     - 2^-15
   * - DFE
     - 2^-10 for 800 blocks
     - 2^-12
     - not used

The AGC follows the converter note: the equalizer input is ``r`` times the
gain over 64, saturated to +-16 (s4.11), and in the first 16 blocks of TIMING
the gain takes ``2^-8 * (target - |eq|)`` per sample from 1.0, with a target
mean magnitude of 6. The FFE taps saturate at +-2 (s1.14) and the DFE taps at
+-8. A dump can give the block's own final gain codes, which the model then
holds. DC removal is the one-pole estimate of the converter note. The model
has no timing loop, because it works on samples taken after the phase was
chosen.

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

The top-level bench dumps one text line per symbol, and the model replays it:

``python3 dv/model/abt_model.py --dump run.txt --meta run.json``

.. list-table::
   :header-rows: 1

   * - Columns
     - Contents
   * - 1
     - ``link_state_o`` code
   * - 2 to 5
     - ADC codes of pairs 0 to 3
   * - 6 to 9
     - DAC codes of pairs 0 to 3, the same symbol
   * - 10 to 13 (optional)
     - soft values of pairs 0 to 3, s4.7 integers
   * - 14 to 17 (optional)
     - hard codes of pairs 0 to 3
   * - 18 to 21 (optional)
     - the partner's training level whose main cursor is in this ADC sample,
       zero where there is none

.. list-table::
   :header-rows: 1

   * - Key in the JSON file
     - Meaning
   * - ``rate``
     - ``5g`` or ``2g5``
   * - ``precode_sample``
     - per pair, the ADC sample holding the main cursor of the partner's first
       precoded symbol
   * - ``channel`` (optional)
     - channel name, for the cancellation measurement
   * - ``agc_gain_code`` (optional)
     - the four AGC gain codes (u3.9) reached by the block, held by the model
   * - ``echo_parts``, ``ffe_main``, ``gears`` (optional)
     - active echo partitions, FFE main tap, and per loop
       ``[shift0, blocks0, shift1, blocks1, shift_track]``

The report gives, per pair, the model's slicer SNR and, with soft values in the
dump, the block's own slicer SNR over the second half of DATA. The requirement
is that the block's SNR lies within 0.5 dB of the model's. With a channel name
it also gives the cancellation (echo and NEXT power over the power left after
cancellation, over the last 16 blocks of NEXT and of DATA). Slicer SNR is 85
(the mean square of the PAM16 levels) over the mean squared slicer error.

Results
-------

The model's tests are the ``model_*`` entries of ``dv/tests.list``, and
``xform_path_bittrue_s1`` runs the transform path bench on the model's
vectors. All pass except the two known issues below. The figures were printed
by these tests (seed 3 for the links, seed 7 for the canceller).

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - RTL transform path against the bit-true model, 33 jobs
     - 0 LSB difference
   * - bit-true transform against numpy.fft, 200 random jobs each way
     - forward at most 0.87 LSB (0.31 RMS), inverse at most 1.09 LSB
       (0.39 RMS)
   * - bank sweep against exact sums, steady exponents
     - at most 0.98 output LSB, no saturation, peak between 2^12 and 2^15
   * - bit-true estimate path against direct convolution, with the channels'
       own echo and NEXT as coefficients
     - at most 1.39 ADC LSB at 100 m and 0.48 at 10 m (estimate LSB 1/4 and
       1/8 ADC LSB)
   * - cancellation that the estimate's arithmetic alone allows, 100 m
     - 57.0 to 57.9 dB at 5G, 56.8 to 57.9 dB at 2.5G
   * - floating-point cancellation after NEXT, ``ref100m_5g``
     - 52.3, 53.7, 53.8, 53.5 dB
   * - floating-point cancellation after NEXT, ``ref100m_2g5``
     - 57.4, 58.3, 57.8, 58.1 dB

We read the 2 LSB of the requirement in ADC LSB, the unit of the samples that
the estimate cancels, because the estimate's own LSB changes from block to
block with the output shift.

The link runs train the equalizer on the partner's known levels. Each checks
that the PAM16 error count matches the measured SNR, that no pair is at
24.1 dB (the SNR of decisions that do not follow the partner), and on the
100 m channel that cancellation in DATA reaches 50 dB. Slicer SNR in DATA, per
pair:

.. list-table::
   :header-rows: 1

   * - Link
     - Specified formats
     - Input range +-64, target 7
   * - ``ref100m_5g``, FFE main tap 6
     - fails on every pair
     - 34.6, 24.0 (fails), 29.2, 34.5 dB
   * - ``ref100m_5g``, FFE main tap 10
     - not run
     - 35.1, 29.8, 29.6, 34.4 dB
   * - ``ref100m_2g5``
     - 34.6, 30.5, 33.4, 34.6 dB, with 149 to 519 errors in 8,192
     - 37.1, 35.7, 36.5, 36.9 dB
   * - ``short10m_5g``
     - 37.9, 31.5, 37.1, 38.3 dB, with 5 errors on pair 1
     - 38.5, 31.5, 37.7, 39.0 dB

Cancellation in DATA on ``ref100m_5g`` with the wider input is 53.6, 54.5,
54.3 and 52.9 dB.

Known issues found by the model:

* ``model_link_specified``. The AGC output range (+-16) and the FFE tap range
  (+-2) together leave too little gain. A target low enough to avoid clipping
  drives the FFE taps into saturation, and a higher one clips the precoded
  signal in DATA, which gives symbol errors that the SNR does not show. With
  the input range widened to +-64 the same runs pass, except pair 1 at 100 m
  and 5G, which also needs the FFE main tap beyond 6 (its precursor is strong
  at its sampling phase).
* ``model_dd_training``. Trained on their own PAM2 decisions, as the block
  trains, and otherwise with the passing settings of the wider input, the
  model's FFE and DFE fail in DATA on every pair of the 100 m channel at 5G and
  on pair 1 at 2.5G. The 10 m channel at 5G trains.

Not covered
-----------

* The coefficient update is not bit-true.
* The equalizer and AGC are modeled in floating point with their ranges only,
  and the model has no timing recovery, deskew or snapshot.
