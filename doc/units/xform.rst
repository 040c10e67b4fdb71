Transform unit
==============

``abt_xform`` computes every 128-point real transform of the canceller on 14
identical paths (``abt_xform_path``). A path takes one complex point per cycle
and turns a 64-point complex block into a 128-point real FFT or IFFT by packing.
It holds a radix-2^3 decimation-in-frequency pipeline with single-path delay
feedback (``abt_xform_core``), one general twiddle multiplier with three real
multipliers, and the split or merge stage with two. Constant rotations are
shift-and-add. The unit therefore has 70 multipliers, which is also the count
that the synthesis multiplier script gives.

Each path works in 64-cycle frames that start with the ``first`` point of its
input. A path keeps its direction while a job is in flight and may start a job
in every frame. Jobs never wait. A path takes a new job only in phase with its
previous frames, and a change of direction needs the path idle, both checked
by assertions.

Slot table
----------

The table is fixed, and ``ctl_i.restore_paths`` selects its second column. The
sequencer raises it on entry to a RESTORE that loads a snapshot and drops it in
the block after the load has passed, so the refill blocks that follow are
cancelled and equalized as in DATA.

====== ======================================= =====================================
Path   Training and data                       Restore
====== ======================================= =====================================
0..3   TX FFT of pair p (``tx_i``)             TX FFT of pair p
4..7   output IFFT of pair p (``out_spec_i``)  restore FFT p (``res_i[p]``)
8..11  error FFT of pair p (``err_i``)         restore FFT 4 + p (``res_i[4+p]``)
12     constraint IFFT (``con_i``), or the     idle
       capture IFFT (``cap_i``) in a block
       where ``cap_i`` is valid
13     constraint FFT, fed by path 12, or an   idle
       FFE tap FFT (``ffe_i``) in a frame
       that no constraint uses, or the
       second capture IFFT (``cap_fft_i``)
====== ======================================= =====================================

While the restore column is selected the output spectra and error blocks, which
keep coming, are dropped at the path inputs, and a restore stream outside it is
an assertion. A job
cut by the change of state leaves a damaged block, which no unit uses because
nothing adapts in RESTORE. The change of direction on paths 4..7 needs those
paths free of jobs in flight. The verify pass of the snapshot store gives that
at the start. At the end the load schedule leaves more than the 179 cycles that
a job stays in a path (115 + 64) between the last restore input and the first
inverse job after the pass, at both rates. ``con_i`` and ``cap_i`` must not
be valid in the same cycle, nor ``cap_fft_i`` with the turnaround or ``ffe_i``.
Path 13 changes direction for a capture, so ``cap_fft_i`` may start only once
its last forward job has left the path (115 + 64 cycles after that job's first
point), and a forward job only once the capture has left (117 + 64 cycles).
The path's assertions check both. When the restore column is left, each output
spectrum and error block joins its path at its next ``first``, so the tail of a
block cut by the change is dropped.

A load stopped before its pass (a stop or a fallback in RESTORE) leaves
restore jobs in paths 4..11 as the column is left. ``ctl_i.restore_abort``,
which the sequencer raises in that cycle, flushes those eight paths and the
zero-half padding, but only once a restore stream has entered them since the
column was selected. A stop early in RESTORE, before the load, thus leaves
the output and error jobs that started before RESTORE to finish.

A ``first`` point that enters a path in the cycle of ``restore_abort`` starts a
job. The path registers its input and starts the job in the next cycle, which
the flush does not reach, and the flush clears only the jobs started before.
The first slot of an output spectrum enters in block cycle 2 at 5G and 66 at
2.5G, and that of an error block in cycles 32 and 81.
``canceller_snap_abort_out_5g_s1``, ``_err_5g_s1``, ``_out_2g5_s2`` and
``_err_2g5_s2`` stop a load so that ``restore_abort`` falls in those cycles,
and each block's estimate or error spectrum leaves its path 117 or 115 cycles
later. A copy of the path that cleared its jobs in the cycle after the flush as
well dropped those blocks and failed ``canceller_snap_abort_out_5g_s1`` and
``canceller_snap_abort_err_2g5_s2``.

Path variants
-------------

Two parameters of ``abt_xform_path`` leave out logic that a path never uses,
and two set its widths.

* The TX paths (``IN_ZERO_BITS`` of 6) take DAC codes placed six bits up in the
  stream word, so every word of the first butterfly's delay line and output
  has seven zero bits at the bottom. Those bits are not stored.
* Path 12 (``INVERSE_ONLY``) runs inverse jobs only, so its direction is fixed
  from reset and the split, the forward buffer addressing and the output select
  are not built.

* The output paths 4..7 take the filter bank's 18-bit output spectra
  (``in_t`` of ``out_stream_t``) into a core of 20 bits (``CORE_WIDTH``). The
  other ten paths take 16-bit streams into a 19-bit core. A restore stream on
  an output path enters sign-extended.

Assertions check the zero input bits of the TX paths and the direction of every
job on both kinds of path.

Ports
-----

================= ===== ==============================================================
Port              Dir   Function
================= ===== ==============================================================
``tx_i``          in    DAC code of each pair, s4.5, one per symbol with ``tx_valid_i``
``err_i``         in    error sample of each pair with ``err_valid_i``
``err_first_i``   in    sample 0 of an error block, with ``err_valid_i``
``err_epoch_i``   in    epoch of the receive block of the errors, with ``err_first_i``
``out_spec_i``    in    output spectra from the filter bank, slot order, 18-bit data
``con_i``         in    coefficient spectrum of the partition to constrain, slot order
``cap_i``         in    coefficient spectrum of a partition to capture, slot order
``cap_fft_i``     in    second partition to capture, on path 13, slot order
``ffe_i``         in    FFE taps of one pair, 64 time points, for the constraint FFT path
``res_i``         in    restore taps, 32 points per stream (below)
``tx_spec_o``     out   TX spectra, slot order
``echo_est_o``    out   echo and NEXT estimate, time points 0..31 in path order, fine
``err_spec_o``    out   error spectra, slot order
``con_o``         out   constraint correction or FFE spectrum, slot order, by tag kind
``cap_o``         out   captured taps of both capture IFFTs, time points 0..31 in
                        path order
``res_o``         out   restored coefficient spectra, slot order
``timebase_i``    in    ``blk_start``, ``cycle``, ``epoch`` and ``rate`` are used
``ctl_i``         in    ``pipe_restart``, ``restore_paths`` and ``restore_abort``
``snap_job_i``    in    not used
================= ===== ==============================================================

``err_first_i`` and ``err_epoch_i`` let the producer frame the error blocks.

Stream values
-------------

A stream carries the value ``data * 2^exp``. All transforms use these
definitions, with ``x`` the 128 real samples and ``X`` the 65 bins.

* Forward transforms give the unnormalized DFT, ``X[k] = sum x[n] W^(nk)`` with
  ``W = exp(-2 pi j / 128)``. The output exponent is the input exponent plus 7,
  except for the restore FFTs, whose fine output has the input exponent plus 5.
* Inverse transforms give the normalized inverse,
  ``x[n] = (1/128) sum X[k] W^(-nk)`` over all 128 bins of the Hermitian
  spectrum. The output exponent is the input exponent plus 1, except for the
  output IFFTs, whose fine output has the input exponent minus 1.

An output exponent outside -16..15 is a producer error and is caught by an
assertion. Forward inputs must therefore have an exponent of at most 8, and
inverse inputs at most 14 (fine output at least -15).

A time-domain block is 64 complex points with ``re`` = sample ``2m`` and ``im``
= sample ``2m + 1``, and ``idx`` = ``m``. A spectrum is 64 slots, ``idx`` being
the slot. Slot 0 holds bin 0 in ``re`` and bin 64 in ``im``.

Slot order
----------

Slots come in periods of two. Period ``j`` holds slots ``2j`` and ``2j + 1``.

============ ========================= =========================
Period       slot ``2j``               slot ``2j + 1``
============ ========================= =========================
0            bins 0 and 64             bin 32
1 to 15      bin ``32 - 2j``           bin ``32 + 2j``
16 to 31     bin ``2(j - 16) + 1``     bin ``63 - 2(j - 16)``
============ ========================= =========================

So the order starts 0/64, 32, 30, 34, 28, 36, ..., 2, 62, 1, 63, 3, 61, ...,
31, 33. Every spectrum in the canceller uses this order: the TX, error,
constraint and restore FFTs produce it, and the output, constraint and capture
IFFTs expect it on their inputs. The generator
``rtl/xform/gen_xform_tables.py`` chose it as the order with the smallest sum
of the two pairing-buffer delays (31 + 38 cycles) and writes it into
``abt_xform_tables_pkg.sv``.

The inverse output leaves in the pipeline's bit-reversed order: position ``q``
of the 64 output cycles carries time point ``m = bitrev6(q)``, and ``idx`` is
``m``. ``echo_est_o`` and ``cap_o`` pass on only the points 0..31, which are the
even positions, so they are valid in every second cycle of the frame, with
``first`` on point 0 and ``last`` on point 31.

Arithmetic
----------

All rounding is half up, ``round(v / 2^s) = floor((v + 2^(s-1)) / 2^s)``, and
all saturation is to the 16-bit range -32768..32767. Inside a path a component
is 19 bits with 2 bits below the stream LSB, so a stream value ``d`` enters as
``4d``. The output paths take 18-bit input and their core words are 20 bits,
with the same 2 fraction bits.

An inverse job uses half of a core's range, because its input enters the merge
without the factor 4. A merge result ``Z[k] = a (1 + u) + conj(b) (1 - u)``
has a magnitude of at most ``|a| |1 + u| + |b| |1 - u|``, which is at most 4
times the input limit per component, because ``|1 + u|^2 + |1 - u|^2 = 4``
and ``|a|`` and ``|b|`` are at most the square root of 2 times that limit. A
butterfly halves its sum, and a rotation keeps the magnitude, so no core word
exceeds the merge bound by more than the roundings and the gain of the rounded
twiddles (below 1 + 2^-14). A 16-bit input therefore stays below 2^17 in the
19-bit core. An 18-bit input needs only one more core bit, provided that it
stays inside +-(2^17 - 32), so the filter bank saturates its output to that
range, and no core word can reach 2^19. The path wraps a core word without
saturation. Worked per word from the magnitudes of its coefficients over the
128 input components (roundings left out), the largest merge result inside
+-(2^17 - 32) is 523,840 and the largest word inside the core 447,179, at the
first butterfly (``model_xform``, which fails if either reaches 2^19 - 64).

**Forward input.** Point ``m`` of the input stream is ``z[m] = x[2m] + j
x[2m+1]``. The core input is ``4 z[m]``.

**Inverse input (merge).** For the slot pair of period ``j >= 1`` with bins
``k`` (first slot) and ``64 - k`` (second), the inputs are ``a`` = ``X[k]`` and
``b`` = ``X[64-k]`` as integers. With ``S = a + conj(b)``, ``D = a - conj(b)``
and ``u = conj(t_k)`` (``t_k`` below),

* ``R = round(u * D / 2^14)``, real and imaginary part each rounded,
* ``Z[k] = S + R`` and ``Z[64-k] = conj(S - R)``.

In period 0, with slot 0 = ``(X0, X64)`` and slot 1 = ``X32``,
``Z[0] = (X0 + X64) + j (X0 - X64)`` and ``Z[32] = 2 conj(X32)``. These values
are half the packed spectrum, in internal units. For the output IFFTs (paths
4..7 fed by ``out_spec_i``) both ``Z[k]`` and ``Z[64-k]`` are negated when
``k`` is odd, which is the
multiplication of ``X[k]`` by ``(-1)^k`` that moves the kept overlap-save half
to time points 0..31. The core input for bin ``n`` is ``swap(Z[n])``, where
``swap(p + jq) = q + jp``, because the core computes a forward DFT.

**Core.** The core is a 64-point DFT in the 8 x 8 form, ``n = 8 n1 + n2`` and
``k = k1 + 8 k2``. Each 8-point DFT is three radix-2 butterflies in
decimation-in-frequency order. A butterfly on ``p`` and ``q`` gives
``floor((p + q + 1) / 2)`` and ``floor((p - q + 1) / 2)`` per component.

* After the first butterfly of each group, the difference outputs with index
  ``m = 2b + c`` (``b``, ``c`` the two remaining input bits) are rotated by
  ``W8^m``. ``W8^2 = -j`` is exact. ``W8`` is ``(p, q) -> (round((p + q) *
  46341 / 2^16), round((q - p) * 46341 / 2^16))`` and ``W8^3`` is ``-j``
  followed by ``W8``.
* After the second butterfly, the difference outputs whose remaining input bit
  is 1 are multiplied by ``-j`` (exact).
* Between the groups, the point ``(n2, k1)`` is multiplied by ``W64^(n2 k1)``,
  ``(p, q) -> (round((c p - s q) / 2^14), round((c q + s p) / 2^14))``, with
  ``c = floor(cos(2 pi e / 64) 2^14 + 0.5)`` and
  ``s = floor(-sin(2 pi e / 64) 2^14 + 0.5)`` for ``e = n2 k1``.

The core output is ``DFT(input) / 64`` with these roundings. The pipeline
emits it in bit-reversed order, and the pairing buffer is the only reordering.
The buffer has 33 words of 38 bits (40 in the output paths). Every bin has a fixed address in each
direction, chosen by the generator so that bins sharing an address are never
live at the same time, even with a new job in every frame.
The buffer is written in every cycle, so each of its words has a gated clock
instead of a write enable on every bit. The TX window, the error store and the
constraint tap store are built the same way (``GATED`` of ``abt_ram_1r1w``).
The split and merge registers that load in one phase of a slot period only (the
first element, the sums and differences, the twiddle, the rotated difference and
the second result) run on two half-rate clocks from ``abt_clk_gate``, one per
phase, instead of carrying an enable.

**Forward output (split).** With ``Zc`` the core output, the period of bins
``k`` and ``64 - k`` reads ``a = Zc[k]`` and ``b = Zc[64-k]``. With
``A = a + conj(b)``, ``B = a - conj(b)`` and
``T = round(t_k * B / 2^14)`` (each part rounded),

* slot ``2j`` = ``sat(round((A + T) / 16))``,
* slot ``2j + 1`` = ``sat(round(conj(A - T) / 16))``.

In period 0, slot 0 = ``sat(round(2 (Zc0.re + Zc0.im) / 16))`` +
``j sat(round(2 (Zc0.re - Zc0.im) / 16))`` and slot 1 =
``sat(round(2 conj(Zc32) / 16))``.

The split twiddle is ``t_k = -j W^k``, stored as
``(floor(-sin(2 pi k / 128) 2^14 + 0.5), floor(-cos(2 pi k / 128) 2^14 + 0.5))``.
The merge uses its conjugate. All twiddles are s1.14, 16 bits.

**Inverse output.** The core output ``v`` at position ``q`` gives time point
``bitrev6(q)`` as ``sat(round(v.im / 4)) + j sat(round(v.re / 4))``.

**Fine output.** The output IFFTs (paths 4..7 fed by ``out_spec_i``) give
``sat(v.im) + j sat(v.re)`` instead, keeping the two fraction bits, with the
exponent two lower. The fine output stays a 16-bit stream on the wide paths. The echo estimate is far below the full scale of its
spectrum, because the filter bank normalizes the spectrum's peak bin. The
restore FFTs (paths 4..11 while
``ctl_i.restore_paths`` is high) keep the two fraction bits of the split in the
same way. A stored record with a leading impulse has a flat spectrum 7 bits
below its input, and with a plain output the restore step would be the larger
loss of the snapshot round trip in the canceller bench (coefficient update
note, Whole canceller). The path takes the choice with its
first input point (``fine_i``) and keeps it with the job, so a fine job and a
plain one can follow each other on a path.

We measured the fine output of the output IFFTs with the bit-true model over
the long runs of the filter bank study (``python3 dv/model/fbank_wide_study.py
--fine-rates 524288``, output in ``dv/model/fbank_wide_fine_rates.txt``). It
runs the 100 m and 10 m channels at 5G and 2.5G, 524,288 blocks per case, with
the 18-bit word at 3.25 bits and the coefficients scaled over the level's
octave. Every chunk of 16,384 blocks starts from an empty delay line and the
shift of reset, and its first 64 blocks are counted apart. The DATA codes are
those of ``--rates``. PAM2 codes at the training level, drawn from the same
seeds, stand for ECHO and NEXT with the coefficients already trained, because
the growth of the coefficients during training was not modelled. The figures
count the 64 samples of each block that reach the canceller sum, and the
largest value over all 128 points is given in parentheses.

==================== ============ ============== ================ ========== ==========================
Codes and blocks     Pair blocks  Samples        Largest fine     Saturated  95 % bound, per sample
                                                 output                      and a second at 5G
==================== ============ ============== ================ ========== ==========================
DATA, settled        8,355,840    534,773,760    5,154 (5,155)    0          5.6e-9, 2.2
DATA, first 64       32,768       2,097,152      28,143 (28,143)  0          1.4e-6
PAM2, settled        8,355,840    534,773,760    3,896 (3,943)    0          5.6e-9, 2.2
PAM2, first 64       32,768       2,097,152      21,331 (23,060)  0          1.4e-6
==================== ============ ============== ================ ========== ==========================

The bound is 3 over the samples, and a second at 5G takes 400 M samples on each
pair. A start is a single event, so its rows give no rate a second. Once the
level has settled the fine output stays 16.1 dB under saturation with DATA and
18.4 dB with PAM2, and no settled sample came above half of full scale. It
comes close only in the first blocks after a start, where ``s_peak`` sets the
shift from a block whose window was half empty. The largest of those was
28,143, 1.3 dB under saturation, and 3 samples of DATA starts came above three
quarters of full scale. The largest of the 400-block resolution case with the
level (filter bank note, Sudden peaks) is of this kind. A probe of that case
(not kept) put it at block 1 on the 100 m channel at 5G (21,062) and the 10 m
channel at 2.5G (18,180), with at most 4,517 after block 64. Its 21,450 came
from the 10 m channel at 2.5G with the level left out, so that ``s_peak`` set
every shift, at block 166, where the built shift, never below that of
``s_peak``, keeps it lower. The rate of saturated fine points in the RTL was
not measured, and neither was the fine output while the cancellers train.

A forward transform of real input never saturates except at +32768, and a plain
inverse never saturates. A fine inverse saturates when a time point exceeds a
quarter of the 16-bit range in plain units, and a fine forward when a bin does.
The snapshot store limits the magnitude sum of every record so that a restore
FFT output stays below half of the 16-bit range (snapshot store note, Capture).

Staging
-------

**TX window.** Sample ``i`` of block ``n`` is the ``i``-th ``tx_valid_i`` after
the ``blk_start`` of block ``n``. Each pair keeps two blocks of samples. The TX
FFT of block ``n`` starts at block cycle 2 (5G) or 66 (2.5G) of block ``n``
and transforms samples 0..63 of block ``n - 1`` followed by samples 0..63 of
block ``n``. Its input is the DAC code times 64 with exponent -6, so the TX
spectrum has exponent 1 and is the DFT of the codes in DAC LSBs. The tag is TX
FFT, the pair, partition 0 and the low four bits of ``n``. A half of the window
that has not been written since reset reads as zeros, so the first spectrum
after reset is defined.

**Error block.** ``err_first_i`` marks sample 0 of a block of 64 samples, and
further samples before the next ``err_first_i`` are ignored. Each pair stores
one block, because every word is read before the next block writes it. The
read starts ``ERR_READ_5G`` (32) or ``ERR_READ_2G5`` (66) cycles after
``err_first_i`` and the stream reaches the path two cycles later. With one
stored block the 5G wait may be 1 to 32 cycles and the 2.5G wait 64 to 97. The
5G wait places the error spectrum in the middle of the update's window (see
the coefficient update note, Update delay and latency budget). The error FFT
transforms 64 zero samples followed by the 64 error samples, so its output is
the spectrum of the overlap-save error window. Each block is
normalized by the previous one:

* ``spare`` is the number of sign bits (0..15) that every sample of the
  previous block had beyond the first, which is 15 when that block was all
  zeros and 0 after reset or a pipeline restart,
* ``shift = max(spare - 1, 0)``,
* each sample enters as ``sat(e * 2^shift)`` with exponent ``-shift``.

The spare bit of headroom lets a block grow by 2 against the previous one
before it saturates. The first block after reset or a restart is taken
unshifted. The tag is error FFT, the pair, partition 0 and ``err_epoch_i``.

**Constraint.** ``con_i`` carries the coefficient spectrum ``W`` of one
partition with its tag. Path 12 forms ``w = IFFT(W)``, the buffer keeps time
points 32..63 (taps 64..127) and feeds ``[taps 0..63 = 0, taps 64..127]`` to
path 13, so ``con_o`` is the correction ``C = FFT(w with taps 0..63 zeroed)``.
The update applies the constraint as ``W - C``.

The kept taps 64..127 are small against the coefficients, and the forward
transform would round most of them away at the scale of the inverse output. The
buffer therefore scales them up before the FFT:

* ``spare`` is the number of sign bits beyond the first that every real and
  imaginary part of the 32 kept points has (15 when they are all zero),
* ``shift = min(spare, e + 16)``, with ``e`` the exponent of the inverse output,
  so that the scaled exponent stays at -16 or above,
* each kept point enters the FFT as ``d * 2^shift``, which cannot overflow, with
  exponent ``e - shift``.

``con_o`` carries the tag of ``con_i`` with the kind changed to constraint FFT
and the exponent of ``con_i`` plus 8 minus ``shift``. The buffer starts the FFT
65 cycles after the first inverse output point, once the last kept point has
been written, because the FFT takes its exponent with its first point.

**FFE taps.** ``ffe_i`` feeds path 13 directly in any frame in which the
turnaround does not, which the update gives by launching no constraint in a
borrowed sweep. It carries a plain time-domain block tagged ``XF_FFE_FFT``,
and ``con_o`` carries its forward transform with that tag. An ``ffe_i`` point
in the same cycle as a turnaround point is an assertion. The turnaround feeds
path 13 ``CON_FFT_START`` (184) cycles after the first point of ``con_i``.

**Capture.** ``cap_i`` is transformed by path 12 without the ``(-1)^k`` and
``cap_o`` carries taps 0..63 as points 0..31 with exponent plus 1 and the
tag of ``cap_i``. The capture IFFT takes path 12 for its frame, so the update
does not send ``con_i`` in that frame. ``cap_fft_i`` is transformed by path 13
in the same way, and its points join ``cap_o``. The update sends it 7 cycles
after ``cap_i``, so the kept points of the two paths fall in alternate cycles,
and the store tells the records apart by tag. ``con_o`` never carries a
capture result.

**Restore.** ``res_i[s]`` carries 32 points (taps 0..63) on consecutive cycles,
``idx`` 0..31, ``first`` on 0 and ``last`` on 31. The unit appends 32 zero
points and ``res_o[s]`` is the fine forward transform with exponent plus 5 and
the tag of ``res_i[s]``.

Pipeline restart
----------------

``ctl_i.pipe_restart`` drops every job in flight on all paths, the TX and error
reads in progress, the constraint turnaround and the restore padding. An output
block that is leaving stops at once without ``last``, which the consumers
ignore because they restart in the same cycle. The error normalization starts
again as after reset. Jobs that start after the restart may take any phase.

Timing
------

Latency is counted from the cycle of the first input point at the path to the
cycle of the first output point. Path timing does not depend on the rate.

=============================== ========= ==========================================
Transform                       Latency   Made of
=============================== ========= ==========================================
forward                         115       input register 1, core 76, pairing 31,
                                          split 7
inverse                         117       input register 1, merge and pairing 38,
                                          core 76, output register 2
constraint (``con_i`` to        299       inverse 117, turnaround 67, forward 115
``con_o``)
=============================== ========= ==========================================

The core latency is the 63 cycles of its delay lines and 13 pipeline
registers. The latency is above the 90 cycles budgeted in the Abutment-EC
architecture (section Transform unit), because a real
transform must pair bins ``k`` and ``64 - k``, which leave the core far apart.
Across the forward and inverse directions the two pairing delays cannot sum to
less than about 62 cycles, and this order reaches 69.

Stream phases are counted from the ``blk_start`` cycle of block ``n`` (cycle
0), or from the first point of the input stream.

=========================== ======================= =======================
Event                       5G                      2.5G
=========================== ======================= =======================
TX FFT input, point 0       4                       68
``tx_spec_o`` slot 0        119                     183
``err_spec_o`` slot 0       ``err_first_i`` + 149   ``err_first_i`` + 183
``echo_est_o`` point 0      ``out_spec_i`` + 117    ``out_spec_i`` + 117
``con_o`` slot 0            ``con_i`` + 299         ``con_i`` + 299
``con_o`` slot 0 (FFE)      ``ffe_i`` + 115         ``ffe_i`` + 115
``cap_o`` point 0           ``cap_i`` + 117         ``cap_i`` + 117
``cap_o`` point 0 (path 13) ``cap_fft_i`` + 117     ``cap_fft_i`` + 117
``res_o`` slot 0            ``res_i`` + 115         ``res_i`` + 115
=========================== ======================= =======================

The update delay that these phases allow is worked out in the coefficient
update note (Update delay and latency budget).

Precision
---------

With 2 fraction bits inside the path, each rounding in the core adds at most
1/8 LSB of the output, and the twiddle quantization (2^-15 per component)
adds at most about 1 LSB at full scale. The worst case over the pipeline is
below 5 LSB per component, and the bench checks every point against
``numpy.fft`` with a limit of 5 LSB and an RMS limit of 1 LSB per job. The bench
measured 1.07 LSB worst case and 0.32 LSB RMS over 65 directed and random jobs.

Verification
------------

``dv/unit/xform/tb_abt_xform_path.sv`` runs one path through forward and
inverse jobs back to back and with idle frames: impulses, full-scale DC of both
signs, Nyquist, tones, alternating extremes, zeros, small values and random
blocks, and every inverse job with and without ``(-1)^k``. Expected values and
exponents come from ``dv/unit/xform/xform_vectors.py``, which uses ``numpy.fft``
and the slot order and exponent rules above. The bench also reads any file in
the same format (``+VECTORS=``, with ``+TOL_MAX=`` and ``+TOL_RMS=``), so a
bit-true model can be checked with a limit of 0. ``+MID_RESET`` resets the path
in the middle of traffic, and ``+MID_FLUSH`` restarts it, and both expect the
jobs in flight to be lost and the next job to be right.

``dv/unit/xform/tb_abt_xform.sv`` runs the whole unit with all 14 paths: the
TX window (with a full-scale DC block and a Nyquist block), error blocks whose
size jumps up and down so that the normalization shifts and saturates, output
IFFTs, constraints and captures on path 12, and then RESTORE with restore FFTs
on paths 4..11 while output spectra and error blocks keep arriving and must be
dropped. Its stimulus and
expected blocks come from ``dv/unit/xform/xform_unit_vectors.py``. The output
spectra carry the 18-bit word at four scales up to +-(2^17 - 32), and one
block has every component at +-(2^17 - 32), so the output paths' input
register, merge, 20-bit core and pairing buffer are checked at both ends of
the filter bank's range. ``+RATE_2G5``
runs the same blocks on the 2.5G time base. The estimate is checked in its fine
format, with the error divided by 4 so that every port is measured in the LSB
of a plain inverse output. Every fourth constraint job carries the spectrum of
64 taps, whose tail is only rounding residue, with input exponents of -8 and
4, so the turnaround scales it up as far as the exponent allows. A correction
may leave with an exponent up to 15 below ``exp + 8`` and is compared in the
LSB of ``exp + 8``. The bench fails if no correction was scaled. The path bench
runs plain jobs only. In the block after the restore the unit bench also sends a
capture to each path, the one on ``cap_fft_i`` 7 cycles after the one on
``cap_i``, once path 13 has drained its last constraint. It tells the two
interleaved results on ``cap_o`` apart by tag and checks both against
``numpy.fft``. Their data come from a random generator of their own, so the
other blocks are unchanged. With the direction of path 13 held at forward in a
copy of the RTL, ``xform_unit_s1`` failed.

============================= ==================== ============ ==============
Test                          Blocks checked       Worst error  RMS error
============================= ==================== ============ ==============
``xform_path_s1``             65 jobs              1.07 LSB     0.32 LSB
``xform_path_reset_s2``       63 jobs, 2 lost      1.09 LSB     0.31 LSB
``xform_path_flush_s4``       63 jobs, 2 lost      1.07 LSB     0.31 LSB
``xform_unit_s1``             232 output blocks    1.88 LSB     0.29 LSB
``xform_unit_s2``             232 output blocks    1.84 LSB     0.29 LSB
``xform_unit_2g5_s3``         232 output blocks    2.13 LSB     0.30 LSB
============================= ==================== ============ ==============

The restore outputs are compared in the LSB of their fine format, four to a
plain LSB, which gives the unit bench its larger worst errors. The three unit
bench tests also pass under Verilator 5.052 (``make coverage``). The path
bench runs its jobs with ``fine_i`` low, so the fine forward output is checked
in the unit bench only. The figures of the table are those of a4641f7, where
the output spectra of the unit bench were still 16 bits wide, and there all six
tests and ``xform_path_bittrue_s1`` gave them in the simulator and under
Verilator.
``xform_path_wide_bittrue_s1`` runs the path bench on an output path
(``tb_abt_xform_path_wide``, 18-bit input, 20-bit core) with a limit of 0 LSB
against the reference model (``python3 dv/model/gen_xform_vectors.py
--wide``). Its 18 jobs are six forward jobs of 16-bit streams, as a restore
FFT sends them, and twelve inverse jobs with ``(-1)^k`` whose inputs reach
+-(2^17 - 32): the sign patterns that drive the largest merge word and the
four largest core words, every component at either end, random corners,
random values and small values. All 18 match bit for bit in the simulator
and under Verilator, and a copy of the bench whose output path has a 19-bit
core failed on the first pattern. A copy of the RTL with the restore
output plain failed ``xform_unit_s1``.
``xform_path_bittrue_s1`` runs the path bench on the vectors of the reference
model in ``dv/model`` with a limit of 0 LSB, and its 33 jobs match bit for bit.
``make synth`` builds the unit at 2.5 ns on the ASAP7 slow corner with the rest
of the design, and its figures are given in the README (Synthesis by unit).
The 20-bit cores of the output paths were measured when they were built, on
df3142f, with the synthesis step of ``make pnr-xform`` alone (the unit
synthesized on its own, ``THREADS=2``, without the layout).

================== =========== ============== ================
Output path cores  Registers   Area (um^2)    Setup slack (ps)
================== =========== ============== ================
20 bits            79,670      41,277.6       161.8
================== =========== ============== ================

The worst path of that run is the general twiddle of an output path.

Most of the registers hold data that the algorithm needs at this word width.
The delay lines of the 14 cores hold the 63 words of a 64-point single-path
delay feedback pipeline, less the seven zero bits of the TX paths' first line
(31,724 bits with 19-bit cores, 32,228 with the four 20-bit ones), the
pairing buffers 33 words each (17,252 bits, 17,516 with the 20-bit ones), and
the TX
window, error store and constraint taps 11,264 bits. The rest are pipeline
registers of the cores, the split and merge stages and the per-path control.
