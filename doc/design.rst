Design
======

The DSP runs every symbol of every pair through one clock domain, the
loop-timed 400 MHz ``clk_i``, and works on blocks of 64 symbols. The echo and
NEXT cancellers are partitioned overlap-save filters in the frequency domain,
so the design is built around one block pipeline. A shared transform unit turns
TX symbols into spectra, the filter bank sweeps the spectra against the
coefficients once per block, and the coefficient update rides on the same
sweep. The equalizer, slicer, timing loop and deskew are symbol-rate logic
around that pipeline. The APB registers are the only logic on ``pclk_i``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Registers
     - ``abt_regs``
     - APB4 slave, request/acknowledge crossing into ``clk_i``, register file,
       interrupts, snapshot window
   * - Converter interface
     - ``abt_conv``
     - DC removal, clip detection, AGC gain after the canceller, DAC path
   * - Precoder
     - ``abt_thp``
     - four 24-tap THPs with two's-complement modulo and shadow swap
   * - Transform unit
     - ``abt_xform``
     - 14 paths of 128-point real FFT or IFFT, block floating, static slot table
   * - Filter bank
     - ``abt_fbank``
     - frequency-domain delay line, coefficient RAM, 56 complex MAC lanes
   * - Coefficient update
     - ``abt_update``
     - per-bin power, reciprocal, scaled error, 28 gradient lanes, constraint
       and restore merge
   * - Canceller sum
     - ``abt_ecsum``
     - receive alignment, subtraction of the estimate, error block assembly
   * - Receive equalizer
     - ``abt_rxeq``
     - FFE with LMS, training DFE, least-squares start of both in EQ, receiver modulo,
       PAM16 slicer, MSE
   * - Timing recovery
     - ``abt_timing``
     - Mueller-Muller detector, second-order loop, phase code
   * - Deskew
     - ``abt_deskew``
     - per-pair 32-symbol FIFOs and the common RX strobe
   * - Snapshot store
     - ``abt_snap``
     - snapshot RAM, capture, verify and load, APB window
   * - Sequencer
     - ``abt_seq``
     - time base, training states, gears, freeze, fast retrain, fallback

Shared widths, enums and the structs that pass between units are in
``abt_pkg``. Every module uses the assertion macros of ``abt_assert.svh``.
RAMs, synchronizers, reset synchronizers and the clock gate are only used
through the wrappers in ``rtl/common``. The RAM wrappers map every array over
4,096 bits onto the ASAP7 ``fakeregfile`` and ``fakeram7`` macros and keep
smaller arrays in flops.

Dataflow
--------

The sequencer's time base drives every unit with a registered ``timebase_t``
(symbol enable, block start, cycle within the block, block epoch, rate) and a
``ctl_t`` that carries the state, the adaptation enables, the step shifts of
the gear schedule and the per-pair freeze.

* TX. The precoder turns PCS codes into s4.5 values. The converter interface
  sends them to the DACs, and the transform unit keeps the last 128 of each
  pair for the overlap-save window.
* Spectra. Once per block the transform unit produces the four TX spectra. The
  filter bank stores them in its delay line and sweeps the 64 slots against the
  56 partitions, giving four output spectra. The output IFFTs turn them into
  the echo and NEXT estimate of the block.
* RX. The converter interface removes DC and flags clipping. The canceller sum
  delays the samples to meet their estimate and subtracts it, giving the
  cancelled signal ``r``. The AGC gain is applied to ``r``, and the equalizer
  runs the FFE, DFE or modulo slicer on the result. In EQ one shared start
  unit identifies each pair's channel from its PAM2 decisions, solves for the
  least-squares FFE and DFE by conjugate gradients, and loads both, twice per
  pair, and LMS goes on from there. Deskew lines the four pairs up for the PCS.
* Update. The error block (``r`` in training, the slicer error in data) goes
  through the error FFTs. In data each bin is first turned back by the FFE's
  phase in that bin, rounded to a quadrant, which the update takes from FFE
  tap transforms run on the constraint FFT path in borrowed constraint slots.
  The update scales the error by the reciprocal of the total TX power per bin
  and applies the gradient in a later sweep (see Budgets for the update delay).

Spectral streams pass between units as ``xf_stream_t``, one point per cycle
with valid, first, last, index, data, block exponent and job tag. The output
spectra from the filter bank to the output IFFTs are ``out_stream_t``, the
same fields with 18-bit data. Nothing in
the block pipeline waits on a handshake. Every consumer aligns on ``first``.

Budgets
-------

Multipliers count products of two run-time operands that are each 8 bits or
wider.

.. list-table::
   :header-rows: 1

   * - Unit
     - Multipliers
   * - filter bank, 56 lanes x 3
     - 168
   * - update, 28 gradient lanes x 3
     - 84
   * - normalization (power 2, Newton 2, error scaling 8)
     - 12
   * - transform, 14 paths x (3 twiddle + 2 split/merge)
     - 70
   * - THP, 4 x 24
     - 96
   * - FFE 4 x 32, FFE LMS 4 x 4
     - 144
   * - AGC 4, MSE 4
     - 8
   * - equalizer start (channel identification 1, solver 8)
     - 9
   * - total (requirement 600, filter bank and update 280)
     - 591

.. list-table::
   :header-rows: 1

   * - Array
     - Organization
     - Macros
     - kbit
   * - coefficients
     - 64 x 2,240
     - 35 fakeregfile_64x64
     - 143.4
   * - delay line
     - 64 x 1,456 (4 pairs x 13 spectra x 28 bits)
     - 23 fakeregfile_64x64
     - 94.2
   * - scaled error
     - 64 x 128
     - 2 fakeregfile_64x64
     - 8.2
   * - receive alignment
     - 320 x 58 (4 pairs x 12 bits, epoch and index)
     - 2 fakeregfile_128x64, 1 fakeregfile_64x64
     - 20.5
   * - snapshot
     - 256 x 204
     - 6 fakeram7_256x34
     - 52.2
   * - total (requirement 320)
     -
     -
     - 318.5

The transform paths take 115 cycles (forward) and 117 cycles (inverse) from
first input to first output, because bins ``k`` and ``64 - k`` leave the FFT
pipeline far apart and must be paired. With the FFE main cursor at tap 10 the
slicer error leaves the equalizer 20 symbols after its sample reaches the
canceller sum. The update delay is therefore 6 blocks at 5G and 4 blocks at
2.5G, the delay line holds 13 stored spectra, and the receive alignment buffer
holds 5 blocks. The unit notes give the stage-by-stage budget, and the
coefficient update note gives the margins.

The same latency sets the length of a snapshot capture. Capture taps two
partitions per sweep, one into the constraint IFFT path and one into the
constraint FFT path, which runs it as an inverse transform. The second path
must first drain the last constraint launched before the capture boundary,
so the sequencer stops the constraint launches for five blocks at 5G and two
at 2.5G before the boundary, and both paths take a partition from the
boundary block's sweep on. The last records leave the transform unit about
three blocks after their sweep. A full capture at 5G therefore freezes the
loops for 28 blocks and ends about 31 blocks after the boundary (interface
specification, Snapshot and fast retrain).

These are the design's figures. The measured ones are in the README, with the
make target that measured them.

Units in detail
---------------

.. toctree::
   :maxdepth: 1

   units/regs
   units/conv
   units/thp
   units/xform
   units/fbank
   units/update
   units/ecsum
   units/rxeq
   units/timing
   units/deskew
   units/snap
   units/seq
