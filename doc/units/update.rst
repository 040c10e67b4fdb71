Coefficient update
==================

``abt_update`` adapts the 56 canceller partitions by power-normalized
frequency-domain LMS with a delayed gradient, and runs the gradient constraint.
It has no coefficient store of its own. It rides on the filter bank's sweep,
takes each coefficient word as it is read, and returns the word to be written
back in the next cycle with every change merged in. The normalizer
(``abt_update_norm``) holds the TX power per bin, the reciprocal table and the
scaled error buffer. The 28 gradient lanes sit in ``abt_update_grad``, and the
constraint launch (peak measure, launch scale and the IFFT tap) in
``abt_update_launch``.

For the sweep of block ``n`` and partition ``j`` (source pair ``q``, delay
``d``) of receive pair ``p``, the update is

``W_j[k] += 2^-mu * conj(X_q,d+D[k]) * E_p,n-D[k] * R[k]``

where ``X_q,d+D`` is the FDL spectrum ``d + D`` blocks old, ``E_p,n-D`` the
error spectrum of block ``n - D`` and ``R[k] = 1 / (sum_q P_q[k] + floor)``.

Ports
-----

================== ===== ========================================================
Port               Dir   Function
================== ===== ========================================================
``tx_spec_i``      in    TX spectra, for the power estimate and stage 0 of the
                         sweep
``err_spec_i``     in    error spectra of the four receive pairs
``sweep_i``        in    sweep stages 1 to 4 of the filter bank, registered
                         there, which with stage 0 time every step of the
                         update
``fdl_rd_i``       in    FDL word, one cycle after the TX slot
``fdl_exp_i``      in    FDL exponents
``coef_rd_i``      in    coefficient word, four cycles after the TX slot
``coef_wr_*_o``    out   coefficient word to write, five cycles after the TX slot
``con_o``          out   coefficients of the partition being constrained
``con_i``          in    constraint and FFE tap results from the transform unit
``ctl_i``          in    ``state``, ``echo_parts``, ``rate``, ``echo_adapt``,
                         ``next_adapt``, ``mu_echo``, ``mu_next``, ``freeze``,
                         ``err_src``, ``pipe_restart``, ``con_hold``, ``restore_abort``
``snap_job_i``     in    capture jobs (suppress the constraint launch and the borrow),
                         restore jobs (their epoch)
``cap_o``          out   first partition being captured, slot order
``cap_fft_o``      out   second partition being captured, 7 cycles after ``cap_o``
``res_i``          in    restored spectra from the restore FFTs, slot order
``ffe_taps_i``     in    FFE taps of the four pairs, s1.14, for the quadrants
``ffe_o``          out   FFE tap stream to the constraint FFT path
================== ===== ========================================================

Power and reciprocal
--------------------

In every sweep one TX pair, ``q = epoch mod 4`` of the TX tag, refreshes its
power. Slot 0 gives bins 0 and 64 separately.

* The instantaneous power is ``|X|^2 * 2^(2e - 10)``, floored, with ``X`` the
  stored 14-bit spectrum and ``e`` its exponent, saturated to 18 bits. The unit
  is 2^10 DAC LSB^2.
* ``P <- P + floor((inst - P) / 8)``. The first refresh of a pair after reset
  or restart loads ``inst`` directly. A pair enters the sum from the sweep
  after its first refresh.
* In the same sweep, before this refresh lands, each slot computes
  ``S = sum P + 4096`` (21 bits). Slot 0 serves bin 0 in even blocks and bin 64
  in odd blocks.
* ``L`` is the position of the leading one of ``S`` (12 to 20) and
  ``m = floor(S * 2^(15 - L))`` (u1.15). The seed ``y0`` comes from a 64-entry
  table on ``m[14:9]`` (u0.10, written by ``rtl/update/gen_recip_seed.py``).
* One Newton step: ``c = floor((2^26 - m * y0) / 2^10)``,
  ``y = min(floor((y0 * c + 2^8) / 2^9), 65535)`` (u0.16).
* The table holds ``(y, L)`` for 65 bins, so ``R = y * 2^-(16 + L + 10)``.

The table entry is written in cycle 9 after the TX slot. Scaled errors are
forced to zero until two reciprocal passes have completed after reset.

Scaled error
------------

The error spectrum of block ``m`` (tag epoch ``m``) is scaled on arrival,
after the rotation of a slicer error (section Slicer error through the FFE):

``Et = sat16(floor((E * y + 2^(L+2)) / 2^(L+3)))``

with bin 64's ``(y, L)`` for the imaginary half of slot 0. ``Et`` is written
into a one-block 1R1W buffer three cycles after the error slot. The error
exponent and epoch are kept from the first slot. The value is
``Et * 2^(e_E - 23)``.

The sweep reads the buffer with the TX slot. The error block used by sweep
``n`` is the newest one whose first scaled slot was written before the sweep
started, and the sweep adapts only if its tag epoch is ``n - D`` (mod 16).
A late or missing error block therefore stops adaptation for that block
instead of applying a gradient from the wrong block.

Gradient lanes
--------------

Each receive pair has seven lanes with the partition pairs (E0, Na0),
(E1, Na1), (E2, Nb0), (E3, Nb1), (E4, Nc0), (E5, Nc1), (E6, E7), where Na, Nb
and Nc are the NEXT sources in ascending pair order. A partition adapts when it
is active, its class is enabled (``echo_adapt`` or ``next_adapt``) and its
receive pair is not frozen. In each sweep a lane serves

* the first partition in even blocks and the second in odd blocks, if both
  adapt,
* the one that adapts, if only one does.

The served partition is updated if the error block matches and the partition
has no constraint in flight or launched in this sweep. All conditions are taken
at the first slot of the sweep.

A lane forms ``conj(X) * Et`` with three multipliers (``Er(Xr-Xi)``,
``Xi(Er+Ei)``, ``Xr(Ei-Er)``), or ``Er*Xr`` and ``Xi*Ei`` in slot 0, where the
first product is zero and the other two carry them. Each
component is scaled and rounded as

``delta = sat21(floor((v + 2^(s-1)) / 2^s))``, ``s = mu + 6 - e_X - e_E``

with ``s`` limited to 0..31 (no rounding term for ``s = 0``), ``mu`` from
``mu_echo`` or ``mu_next`` by the class of the served partition and ``e_X``
the exponent of the FDL spectrum used. The new coefficient is
``sat20(W + delta)`` per component. The lanes hold 84 multipliers and the
normalizer 12 (two squares, two Newton products, eight error products).

Gradient constraint
-------------------

One partition per block is constrained, in round robin over lane index
``14p + j`` among the partitions that adapt. The candidate for a block is
searched during the previous one. It is launched at the first slot if it still
adapts and is not in flight, no restart is pending, ``snap_job_i.capture``
and ``ctl_i.con_hold`` are low and the sweep is not borrowed for the FFE
quadrants (below). Otherwise no partition is launched and the search resumes from the
same candidate.

* Launch scale: while the candidate is read in the sweep before its launch,
  the update ORs the magnitude bits (``W`` for ``W >= 0``, ``~W`` otherwise,
  19 bits) of both components of its 64 words. ``k`` is the largest value in
  0..4 for which bits ``18 - k`` and up of that OR are zero, which keeps every
  launched component below 2^14. A clearing sweep measures the zero words it
  writes, so it gives ``k`` = 4. ``k`` is 0 if the measuring sweep had no valid
  candidate, or if the launched partition is not the one measured.
* Launch: the partition's coefficients are tapped from ``coef_rd_i`` and sent
  on ``con_o`` in slot order, ``data = sat16(floor((W + 2^(3-k)) / 2^(4-k)))``
  (``data = W`` for ``k = 4``) with value exponent ``-13 - k``. The tag is
  ``XF_CON_IFFT``, pair, partition and the sweep's epoch. ``con_o`` leaves five
  cycles after the TX slot.
* Both constraint streams carry their exponent plus 16 (``CON_EXP_BIAS``), so
  ``con_o.exp`` is ``3 - k`` and a result with ``exp`` has the value exponent
  ``e_C = exp - 16``. The corrections of a converged partition lie far below
  2^-16, where the 5-bit field cannot reach.
* The transform unit must return the correction, not the constrained spectrum:
  the spectrum of taps 64 to 127 of the IFFT of the launched data, with taps 0
  to 63 zeroed, tagged ``XF_CON_FFT`` with the launch's pair, partition and
  epoch. The merge subtracts it, so updates made to the kept half are never
  rounded to the 16-bit stream format.
* A result is taken only if its tag matches an in-flight record (kept per
  launch epoch modulo 8). Others are dropped. A record not answered within
  eight blocks is dropped when its slot is reused.
* The result is stored by slot and merged into the first sweep whose cycle 2
  comes after the result's first slot, which is the sweep five blocks after the
  launch at 5G and three blocks after it at 2.5G with the transform unit's
  299-cycle constraint latency:
  ``W <- sat20(W - round(C * 2^(e_C + 17)))``, rounded half up for negative
  shifts. The shift ``e_C + 17`` is limited to -17..24, and every correction
  shifted by -17 rounds to zero. The lane of that partition serves it in that
  sweep, and the lane's other partition is not updated in that block.

The constraint IFFT rounds at twice the launch LSB, and the merge leaves that
rounding behind as the new tail of taps 64 to 127. The tails of all 14
partitions add to the estimate error, so the launch scale matters most where
the echo is weak against its own coefficient range (the 10 m channel).

Capture and restore
-------------------

Both paths sit in ``abt_update_snap`` and use the sweep, so the coefficient RAM
keeps one read and one write per slot.

**Capture.** ``snap_job_i`` is taken at the first slot of each sweep. With
``capture`` set, the partition it names is tapped from ``coef_rd_i`` and leaves
on ``cap_o`` in the same cycle as ``con_o`` would (cycle 5), tagged
``XF_CAP_IFFT`` with the job's pair, partition and epoch. With ``capture_fft``
also set, the partition named by ``pair_fft`` and ``part_fft`` is tapped from
the same words and leaves on ``cap_fft_o`` 7 cycles later (cycle 12), for the
constraint FFT path. The odd offset puts the kept points of the two inverse
transforms into alternate cycles, and 7 cycles let the store write the first
record before the second is complete. No constraint is launched and no sweep is
borrowed for the FFE quadrants while a capture job is seen or while the
sequencer holds the launches ahead of a capture (``ctl_i.con_hold``), so ``cap_o`` and
``con_o`` never overlap, and the constraint FFT path runs no forward job from
the sweep after the first capture sweep on. The job is held for the whole
block, so the lanes that follow it are found in two registered steps before
the next sweep. The second stream adds about 585 flops by count (its output
register, the 7-stage delay, a second peak measurement and the job registers)
and no multiplier.

The capture is block floating. Every sweep measures the peak width ``w`` of two
partitions, the smallest width that holds every real and imaginary part of
their 64 words. It measures the two active partitions after the last one
captured in this sweep, or the first two active partitions when nothing is
captured, which is the order in which the snapshot store issues its jobs. The
captured data is

``data = sat16(floor(W * 2^(16 - w) + 1/2))``, ``exp = w - 17``

with ``w`` from the previous sweep if that sweep measured this partition, and
``w = 20`` otherwise. Note that a capture sweep with one job measures two
partitions too, so both streams of the first two-job sweep are measured. Capture streams carry their exponent plus 16, like the
constraint streams. The transform unit adds 1 and the store adds 4 less its
normalizing shift ``s`` (snapshot note), so a record holds ``w - 12 - s``. A
tap ``t`` in row ``r`` has the value ``t * 2^(w - 28 - s - shift_r)`` ADC LSB
per DAC LSB, with ``shift_r`` the further shift of its row (snapshot store
note, Capture).

**Restore.** A restore job carries the epoch of its load block, and the two
newest jobs are kept. Restore stream ``s`` may write only a lane ``8g + s``,
of any group ``g``, and must carry the epoch of a kept job and ``XF_RES_FFT``.
The streams of one sweep may name lanes of different groups, which the 2.5G
load schedule uses (snapshot note, Load), and each stream's group is kept for
the sweep. A stream's first slot must arrive in cycle 3 of the sweep (block
cycle 58 at both rates, which the store's load phase gives), and each slot must
match the sweep slot of that cycle. Otherwise the stream is dropped. The word of a taken slot is

``W = sat20(floor(d * 2^(e + 1) + 1/2))``

with ``d`` the stream data and ``e`` its exponent, and it replaces the
coefficient in the cycle 5 write of the same sweep. The gradient and any
constraint merge of that lane are overwritten.

A load block whose streams leave the store in block cycle 7 of block ``b`` at
5G (71 at 2.5G) is therefore written by the sweep that starts in block cycle 55 of
block ``b + 1``, slot ``k`` in block cycle ``60 + k``.

``ctl_i.restore_abort`` (a load stopped before its pass) drops both kept jobs
and the streams in progress, so no restored word is written from that cycle
on. Words merged before it stay.

Note that a restored word has an LSB of ``2^(w - 10 - s)`` coefficient LSB,
with ``s`` the record's normalizing shift, because the restore FFT scales its
output by 1/128 and keeps two fraction bits, and the taps fill only half its
input.

Coefficient write
-----------------

For each partition the written value is, in order of precedence: zero in the
first sweep after reset or restart and while the partition is inactive, the
restored word, the merge, the gradient update, or the word as read. The zero
sweep writes every word once, so nothing read from the RAM before it is used
after it. The filter bank forces its output to zero only in the zero sweep
after reset, where the RAM holds unknown words. In the zero sweep after a
restart its output still comes from the words read there, which were written
before the restart (filter bank note, Reset and restart).

A restart comes in the first cycle of a block, where a 5G sweep is at slot 9
and a 2.5G sweep has ended. Stage 0 takes the slot of that cycle like any
other, and the transform unit's flush ends the TX stream after it, so the cut
sweep writes its slots up to 9 and no later one. A restart in the cycle of a
first slot makes that sweep the zero sweep, and otherwise the next first slot
starts it. ``canceller_snap_*`` check at both rates that the last word written
before the zero sweep is that of the restart cycle's slot (slot 9, 5 cycles
after the restart at 5G, none at 2.5G).

Sweep timing
------------

Cycle 0 is the cycle in which ``tx_spec_i`` carries a slot.

===== ==================================================================
Cycle Work
===== ==================================================================
0     scaled error read issued, power operand selected
1     FDL taps and scaled error, lane pre-adders
2     lane multipliers, constraint result read
3     post-adder with rounding term, shift, saturation, correction scaled,
      restored slot on ``res_i`` scaled
4     coefficient word from the bank, add, saturate, merge or restore,
      capture word scaled, peak measured
5     ``coef_wr_*_o``, ``con_o`` and ``cap_o``, written word of the next
      launch candidate measured
12    ``cap_fft_o``
===== ==================================================================

Update delay and latency budget
-------------------------------

The update delay ``D`` is ``UPDATE_DELAY_5G`` (6) at 5G and
``UPDATE_DELAY_2G5`` (4) at 2.5G, both in the package. The rate is taken at the
first slot of each sweep with the rest of the block context, and it selects the
expected error epoch ``n - D`` and the FDL delay ``d + D`` of every gradient
lane (a 2:1 choice per lane). The FDL holds 13 stored spectra for the 5G delay.

Cycles below count from the ``blk_start`` of block ``m``, with the stream
phases of the transform note and the canceller sum note. ``t_e`` is the first
error slot of block ``m`` at the update, and ``s`` is the first TX slot of the
sweep that uses it. The slicer lag is ``SLICER_LAG`` (20) samples of ``r``
plus the one-cycle error register. The error read wait and the two cycles to
the error FFT are those of the transform note (Staging).

=================================================== ====== ====== ====== ======
Step                                                5G     5G     2.5G   2.5G
                                                    cycles cycle  cycles cycle
=================================================== ====== ====== ====== ======
TX FFT input, point 0                               4      4      68     68
TX FFT, first slot of sweep ``m`` (forward path)    115    119    115    183
filter bank, first output slot                      11     130    11     194
output IFFT, first estimate point                   117    247    117    311
canceller sum, first ``r``                          50     297    45     356
slicer lag, first error sample                      21     318    41     397
error read wait and FFT input                       34     352    68     465
error FFT forward path (``t_e``)                    115    467    115    580
scaled error written                                3      470    3      583
=================================================== ====== ====== ====== ======

The rows of the sweep start, output spectrum, estimate, first ``r`` and ``t_e``
were measured on the link by ``top_refill_5g_s1`` and ``top_refill_2g5_s2``,
and the 2.5G rows from the canceller sum on follow the measured ``r``.

The sweep that uses error block ``m`` starts at ``s = 64(m + D) + 119`` at 5G
and ``s = 128(m + D) + 183`` at 2.5G. It must find block ``m`` written and not
yet overwritten by block ``m + 1``:

* ``t_e + 4 <= s``, so that the first scaled slot is written before the sweep
  starts,
* ``s <= t_e + 66`` at 5G and ``s <= t_e + 130`` at 2.5G, so that every slot is
  read before block ``m + 1`` writes it.

================ ======= ====== ============ ============ ==========================
Rate             D       ``s``  lower bound  upper bound  margin
================ ======= ====== ============ ============ ==========================
5G               6       503    471          533          32 cycles early, 30 late
2.5G             4       695    584          710          111 cycles early, 15 late
================ ======= ====== ============ ============ ==========================

D is 6 at 5G, not 5, because with the FFE main cursor at tap 10 the 5G error
block would miss a sweep at D = 5 by two cycles with a read wait of 2, and by
one cycle with the shortest wait of 1. A shorter error path would remove a
pipeline stage of the equalizer or the transform unit. The sixth block costs
one more stored spectrum per TX pair (two 64 x 64 macros, 8.2 kbit). At D = 6
a read wait of 2 leaves no late margin. A copy of the RTL with the 5G read wait
at 1, one cycle past the late bound, failed ``canceller_chain_conv_5g_s1`` on a
read of the scaled error buffer in the cycle of its write.

No single delay serves both rates. A change of more than 30 cycles in the
latency of the transform unit, the filter bank, the canceller sum or the
equalizer at 5G, or of more than 15 cycles at 2.5G, needs a new delay or read
wait.

Slicer error through the FFE
----------------------------

In DATA (``ctl_i.err_src`` is ``ERR_SLICER``) the error is the slicer error,
which reaches the canceller through the FFE. The true gradient of a bin is
``conj(X) * conj(C) * E``, with ``C`` the FFE response about its main tap. The
update leaves out ``conj(C)``, so where the FFE's phase in a bin passes 90
degrees the update points away from the solution and that bin diverges at any
step size (taps -0.6, 1, -0.6 about the main tap give -0.2 at DC). We
therefore turn each error bin back by the FFE phase rounded to a quadrant,
which keeps the remaining phase within 45 degrees and needs no multiplier.

Rotation
~~~~~~~~

``abt_update_rot`` holds a quadrant ``q`` (2 bits) per bin and receive pair,
65 x 4 entries in flops, and a valid flag per pair. In stage 0 of the error
scaling, where the reciprocal is read, each error word of pair ``p`` becomes
``E * (-j)^q``:

===== ==============================
``q`` rotated word
===== ==============================
0     ``(re, im)``
1     ``(im, -re)``
2     ``(-re, -im)``
3     ``(-im, re)``
===== ==============================

In slot 0 the real part takes the sign of bin 0's quadrant and the imaginary
part that of bin 64, whose quadrants are only 0 or 2. A negation saturates, so
-32768 becomes 32767. The rotation is a multiplexer in front of the stage 0
register and adds no cycle to the error path.

In training (``ERR_CANCELLED``) nothing is rotated. In DATA the error of a
pair whose valid flag is low is forced to zero for the whole block, so
nothing adapts on an unrotated slicer error. The source and the valid flags
are taken at the first slot of each error block as it reaches the update and
held for the block. That is about two blocks after the canceller sum chose the
source, so the blocks in flight at a change of source are rotated by the new
rule.

Quadrants
~~~~~~~~~

A quadrant comes from a forward transform of the pair's FFE taps on the
constraint FFT path of the transform unit. Tap ``i`` (s1.14, exponent -14) is
placed at sample ``i - FFE_MAIN + 64`` of the 128-sample window, so every tap
lies in the window and the result is ``(-1)^k C[k]``. For each slot of the
result (bin ``k``)

* ``s = re + im`` and ``d = re - im``,
* ``q = 2 * (s < 0) + ((s < 0) xor (d < 0))``, plus 2 for an odd bin,
* in slot 0, ``q = 2`` for a negative real part (bin 0) and for a negative
  imaginary part (bin 64), else 0.

A phase exactly on a boundary goes where these signs put it (45 and -45
degrees to quadrant 0, 135 degrees to 1, -135 degrees to 3), and a zero
response gives 0. The job is tagged ``XF_FFE_FFT`` with the pair, partition 0 and the epoch of the
borrowed sweep. A result is taken only if its tag matches a job on record
(kept per sweep epoch modulo 8), so a constraint result is never read as FFE
quadrants and the constraint merge, which takes only ``XF_CON_FFT``, never
sees an FFE result (R6). Quadrants are written slot by slot as the result
arrives, and the pair's valid flag is set with its last slot.

Refresh schedule
~~~~~~~~~~~~~~~~

A sweep is borrowed only in EQ, EXCHANGE and DATA, where the FFE is trained
and the cancellers are frozen or tracking, so training keeps every constraint
slot.

* Reset, a pipeline restart and RESTORE clear every valid flag and make every
  pair pending. RESTORE loads the FFE taps, so the pending pairs wait until it
  ends.
* A pending pair borrows the next sweep, lowest pair first, so all four are
  refreshed in four consecutive sweeps.
* Otherwise every sweep whose epoch is a multiple of 16 is borrowed for the
  next pair in round robin. Each pair is refreshed every 64 blocks, which is
  10.2 us at 5G and 20.5 us at 2.5G.

A sweep with a capture job or with ``ctl_i.con_hold`` high is never borrowed,
because the second capture stream needs the constraint FFT path free of
forward jobs. A pending pair waits
for the end of the capture, and a periodic refresh that falls in a capture is
skipped until the next period. A borrowed sweep launches no constraint,
exactly as a capture sweep, and the round robin resumes from the same
candidate. The constraints therefore lose
one slot in 16 in DATA. The constraint FFT path is then free for the frame
that starts ``CON_FFT_START`` (184) cycles after the launch would have left
in sweep cycle 5. That is sweep cycle 61 of the sweep two (5G) or one (2.5G)
after the borrowed one, where ``ffe_o`` starts its 64 points. With the
forward latency of 115 cycles the quadrants of a pair are written from 304
cycles after the borrowed sweep starts, so after a restore all four pairs
are valid about nine blocks later at 5G.

Between refreshes the remaining phase of a bin stays below 90 degrees as long
as the FFE's phase in that bin moves by less than 45 degrees.

In the link the slicer error is far larger than the training error was, so the
tracking step sets the gradient noise in DATA. The known issues give what
the reset value of ``SHIFT_TRACK`` and larger steps did to the cancellation
of a link in DATA (data_tracking_step).

Reset and restart
-----------------

After reset the TX and error streams are ignored until their next slot with
``first``. Reset or ``ctl_i.pipe_restart`` makes the next sweep a clearing
sweep. Every coefficient is written as zero, no constraint is launched or
merged, the in-flight records are cleared and the power estimates restart. The
reciprocal table keeps its values across a restart.

Tests
-----

``canceller_update_s1`` runs the filter bank and the update together for 32
blocks against ``dv/unit/canceller/canc_model.py``. The bench drives random TX
and error spectra in a bit-reversed slot order, delivers error block ``m`` in
block ``m + D - 1`` and each constraint result two blocks after its launch, with
corrections computed by ``numpy.fft`` from the launched data.

========================================= =====================================
Case                                      Check
========================================= =====================================
output spectra, FDL taps                  every slot and exponent, bit exact
coefficients after every sweep            hash per partition, full words at
                                          the end
reciprocal of every bin with 0, 64 (R10)  per bin after each sweep
error block of every partition (R1)       error block 12 missing, block 18
                                          tagged 19: no update in sweeps 18, 24
lane pairing and parity                   NEXT enabled from block 9, E6 and E7
                                          from block 12
saturation                                step shift 0 in blocks 6 and 7
freeze                                    pair 2 frozen in blocks 14 to 16
constraint round robin and launch data    tag and hash of every ``con_o`` stream
merge by tag (R6)                         result of launch 9 with epoch 1,
                                          of launch 15 with another partition
capture                                   both streams of blocks 20 and 21 against
                                          the model, lanes 10 and 11 unmeasured,
                                          12 and 13 measured, no launch in either
restart                                   clearing sweep 26
========================================= =====================================

``canceller_2g5_s1`` runs the same checks for 16 blocks of 128 cycles at 2.5G,
with ``echo_parts`` at 6 and then 3 (three and then two active echo partitions),
NEXT adapting from block 4,
and the error and constraint streams at the same offsets as at 5G.

``canceller_reset_s1`` runs 20 blocks with every partition adapting and resets
the unit for six cycles in the middle of block 9, while its TX stream is
running and just before its error stream starts. Blocks 0 to 8 and 10 to 19
must match the model, which starts afresh at block 10. Block 9 is not checked.

``canceller_restore_s1`` runs 24 blocks with only the echo partitions of pair 0
adapting, so every constraint candidate lies in lane group 0. The bench drives
restore jobs and eight restore streams into sweep cycle 3 of blocks 6, 7, 11,
14, 18 and 19 (groups 0, 0, 2, 0, 6 and 0), and the model replaces the written
words by ``sat20(floor(d * 2^(e + 1) + 1/2))``. The restores of group 0 in
blocks 6, 7 and 14 carry ``|d|`` from 24,577 to 32,767 with ``e = 3``, so every
word of the measured candidate is at least ``3 * 2^17`` in magnitude. The
launch in the next block must then have ``k = 0`` and ``con_o.exp = 3``, which
fails if the magnitude bits are taken from bit 18 instead of the sign. The
restores of groups 2 and 6 carry random data with ``e`` from -4 to 0. In block
22 a job for group 0 comes with streams that carry the epoch of block 14, whose
job is no longer kept, so the unit must drop them. Every coefficient write,
every launch and the output spectra are checked as in ``canceller_update_s1``.

``canceller_train_model`` checks that these formats converge. It trains the
bit-true model on the 100 m reference channel at 5G for 700 blocks with every
partition adapting at step shift 2, with ``numpy.fft`` rounded to 16 bits and a
block exponent in place of the transform unit and no partner signal or noise.
The cancellation of echo and NEXT together must reach 50 dB. It reached 55.2 dB
with the TX exponent of the transform unit (1) and the stored format above.

Faults put into a copy of the RTL (parity select, freeze, the error epoch check,
the tag check on epoch and partition, the capture gate, coefficient saturation)
each made ``canceller_update_s1`` fail. Removing the reset resynchronization of
the filter bank or the clearing sweep made ``canceller_reset_s1`` fail.

Whole canceller
---------------

``dv/unit/canceller/tb_canc_chain.sv`` connects the transform unit, the filter
bank, the update and the canceller sum as the top level does, and drives the
DAC codes and ADC samples of the 100 m reference channel (or, with
``+channel=short10m``, the 10 m channel) on its own time base.
``chain_vectors.py`` writes the stimulus and the expected values into
``build/canceller`` when the bench starts.

* ``conv`` loads the channel's echo and NEXT responses, 64 taps per partition,
  as coefficients in sweep 3 with adaptation off. From block 7 every ``r`` must
  lie within 2 ADC LSB (32 in s11.4) of ``16 (rx - y)``, where ``y`` is the
  linear convolution of the DAC codes with the taps that the coefficients hold.
  The coefficient RAM is addressed by stream slot, so word ``s`` holds the bin
  that the transform note gives for slot ``s``.
* ``train`` trains echo and NEXT from zero and compares the cancellation over
  the last 16 blocks with the bench's model of the same algorithm
  (``test_canc_convergence.train_on``: the bit-true filter bank and update,
  ``numpy.fft`` for the transforms, the same update delay and constraint
  return). Cancellation is measured twice, against the ADC samples and against
  the noiseless echo and NEXT (``expect.hex``, s11.4), whose estimate error
  is ``16 rx - r`` subtracted from it. The ADC rounding alone limits the first
  figure to about 49 dB on the 10 m channel, so only the second can show
  50 dB there. The bench passes if both come within 3 dB of the model and, with
  ``+target_db``, if the second reaches the target. ``+gears=b:s/b:s`` changes
  the step shift (in ADC LSB, as in the model) from the sweep of block ``b``.
* In both, every sweep from ``D + 1`` on must find the error block of its own
  block minus ``D`` (R1), at 5G and at 2.5G.

The model trains with step shift 2 in ADC LSB. ``r`` reaches the error FFT in
s11.4, so the error spectrum is 16 times larger and the RTL runs step shift 6
for the same step. The gear schedule must allow for this in ECHO and NEXT.

The train results give the cancellation against the ADC samples and then
against the echo and NEXT alone, each with the model's figure.

=================================== ======= ===================================================
Test                                Blocks  Result
=================================== ======= ===================================================
``canceller_chain_conv_5g_s1``      40      8,448 samples, worst 1.19 ADC LSB, rms 0.25 ADC LSB
``canceller_chain_conv_2g5_s2``     40      8,448 samples, worst 0.94 ADC LSB, rms 0.22 ADC LSB
``canceller_chain_train_5g_s3``     600     45.3 (45.2) dB, 45.5 (45.5) dB
``canceller_chain_train_2g5_s4``    600     52.3 (52.9) dB, 53.9 (54.9) dB
``canceller_chain_train_10m_5g_s8`` 1200    48.1 (48.6) dB, 54.2 (56.5) dB, target 50 dB
=================================== ======= ===================================================

``canceller_chain_train_10m_5g_s8`` runs the 10 m channel at 5G with step
shift 2 and then 3 from block 700. The same schedule was run once on the other
three channel and rate pairs (seeds 9 to 11, not in the test list):

========= ====== ============================ ==============================
Channel   Rate   Against ADC samples (model)  Against echo and NEXT (model)
========= ====== ============================ ==============================
100 m     5G     55.4 (57.2) dB               58.0 (62.5) dB
100 m     2.5G   54.8 (56.4) dB               58.6 (64.1) dB
10 m      5G     48.1 (48.5) dB               54.3 (56.4) dB
10 m      2.5G   48.0 (48.3) dB               55.9 (59.2) dB
========= ====== ============================ ==============================

Above about 55 dB the RTL falls behind the model by more than the bench's
3 dB margin (4.5 and 5.5 dB on the 100 m channel, 3.3 dB on the 10 m channel
at 2.5G), because the model's transforms are ``numpy.fft`` and the estimate
path of the transform unit allows about 60 dB (``canceller_resolution`` and
the filter bank note). These three runs would fail the margin check and are
not in the test list.

Every sweep found its error block in every run. Training tracks the model
within 2 dB at every eighth of the run. A copy of the update with the 5G delay
at both rates made ``canceller_2g5_s1`` fail, and the constraint turnaround
without its scaling left the 5G training run at 34 dB after 600 blocks.

``data`` runs the slicer-error path of DATA. The coefficients are loaded
with 0.9 times the channel's echo and NEXT responses in sweep 3 with
``ERR_SLICER`` and ``ST_DATA`` from reset, and they track from the next sweep.
The partner is silent, so the bench forms the slicer error as the FFE output
of ``r`` about ``FFE_MAIN``, ``sum_k c_k r(n + FFE_MAIN - k)`` rounded to the
units of ``r``, and presents the error of sample ``n`` with
``r(n + SLICER_LAG)`` as the equalizer does. The same taps go to
``ffe_taps_i``. With the error in the units of ``r`` the step shift compares
with the training runs (model step shift 3, RTL 7), not with the register
default of ``SHIFT_TRACK``. Step shift 2 left the model at 14 dB, because the
step times the FFE's peak gain of 2.2 is then past the stable step of the
delayed update.

``+ffe=dc`` uses taps -0.6, 1, -0.6 about the main tap (gain -0.2 below bin
12). ``+ffe=edge`` uses a 0.6-symbol fractional delay (a windowed sinc over
the 32 taps, sampling a little over half a symbol late), whose phase passes
-90 degrees at bin 53 and -135 degrees at bin 63. The bench measures the
residual against the echo and NEXT alone in the bins of each block's 64-point
DFT where the phase is past 90 degrees (0 and 1 for ``dc``, 27 to 32 for
``edge``), summed over 16 blocks. It passes if

* that band cancellation over the last 16 blocks is within 3 dB of the model
  and at least 6 dB above its value over blocks 7 to 22,
* the echo and NEXT cancellation is within 3 dB of the model, as in ``train``,
* every pair's quadrants are valid at the end and each entry equals the
  quadrant of ``numpy.angle`` of the FFE response, except where the gain is
  below 0.05 or the phase within 2 degrees of a boundary (248 and 252 of the
  260 entries are checked).

The model (``test_canc_convergence.train_on`` with ``ffe``) rotates each error
bin by the quadrant of ``numpy.angle`` of the FFE response and leaves out the
constraint launch in the borrowed sweeps. ``chain_vectors.py`` runs it with
and without the rotation and refuses a case that does not converge with the
rotation by 6 dB or does not diverge without it.

=================================== ====== ========================== =====================
Test                                Blocks Band, start to end (model) Echo and NEXT (model)
=================================== ====== ========================== =====================
``canceller_chain_data_dc_5g_s5``   1000   see known issues           33.7 (33.8) dB
``canceller_chain_data_edge_5g_s6`` 1000   19.0 to 46.7 (47.4) dB     52.4 (53.8) dB
``canceller_chain_data_dc_2g5_s7``  1000   19.9 to 29.7 (30.4) dB     33.5 (33.4) dB
=================================== ====== ========================== =====================

The figures are those of 49b4999 for the 5G tests and of 390f193 for the 2.5G
test, the same in the simulator and under Verilator, from before the 18-bit
output word of the filter bank. With that word the band of
``canceller_chain_data_dc_5g_s5`` is given in the known issues
(data_tracking_gain). On the same trees the
model without the rotation goes from 18.4 to 9.9 dB in the ``dc`` band (19.3
to 3.1 dB at 2.5G) and from 17.2 to 0.7 dB in the ``edge`` band. Two faults were put into copies of
the RTL under ``build/`` and both tests were run against each in the
simulator. With the rotation removed (the stage 0 register always takes the
unrotated word) the band fell from 18.5 to 10.0 dB (``dc``) and from 16.5 to
0.1 dB (``edge``), and the echo and NEXT ended at 25.4 and 9.8 dB. At 2.5G
the ``dc`` band fell from 17.9 to 2.1 dB. With the
180 degree correction of odd bins left out of the quadrant, both ended below
-11 dB. All four runs failed.

Tracking in DATA is slow wherever the FFE's gain is small, because the step
of a bin scales with that gain. The bins near 12 in the ``dc`` case, where
the gain passes through zero, hardly adapt at all.

``canceller_snap_*`` run the same bench with the snapshot store added.

* Random 64-tap responses, scaled from 2^-9 to 2^-1.5, are loaded as
  coefficients with silent TX, and adaptation starts once the load sweep has
  been written. The gradient is then zero and only the constraints move the
  coefficients. The load bypasses the update, and a launch in the sweep after
  it would be scaled by the words that the update wrote, not the loaded ones.
* At a block boundary with constraints in flight (checked) a capture starts and
  every pair is frozen until it ends. Every record's exponent must equal
  ``w - 12 - s`` of the model and its row shifts those of the model, and every
  tap must lie within ``2^shift_r`` LSB of
  ``floor(h * 2^(28 - w + s + shift_r) + 1/2)``, with ``h`` the taps that the
  loaded coefficients hold. The bench
  counts the job blocks and the blocks with two jobs against the schedule of
  the snapshot store note, and the capture must end within 262 cycles of the
  start of its last job block (55 cycles to the sweep, 12 to the second
  stream, 117 + 62 to its last point and 16 for the store).
* After the capture every coefficient must be within 4,096 LSB of the loaded
  value (R6).
* A pipeline restart must give a sweep of zero words.
* A restore of the captured set must write, within 6 LSB of ``2^(w - 8 - s)``
  coefficient LSB (four output LSB of the restore FFT) and 1.5 LSB rms per
  partition, the coefficients that ``numpy.fft`` gives for the stored taps,
  and within 12 LSB and 2 LSB rms of the loaded coefficients (round trip).
* Agreement is the power of the reference over that of the difference, over
  the 64 words of a partition. Where the lowest agreement of the restored set
  with the exact transform of the stored taps falls below the lowest agreement
  of that transform with the coefficients held through the capture, every
  partition in which the restore loses more than the stored taps must have
  every restored word within 1 LSB of that exact transform. So the restore
  FFT's output step may limit the round trip only in a partition held to the
  rounding of the coefficient grid.

Every constraint launched before the capture boundary must also have been
merged when the capture ends. A capture exponent one too high, restored words
written into the neighbouring lane, and a load phase one cycle early each made
``canceller_snap_5g_s1`` fail when put into a copy of the RTL.

The capture lengths of these tests are given in the snapshot store note
(Capture). The agreement of the lowest partition was measured in
``canceller_snap_5g_s1``, ``_2g5_s2``, ``_full_5g_s3`` and ``_one_5g_s4`` by
``make test`` of d1b34a5, which added the row shifts of the records. The rows
of b0eaebe, before the row shifts, give ``canceller_snap_5g_s1`` with the
restore output of this tree and on the same stimulus with a plain restore
output, without the two fraction bits. The round trip is the restored set
against the held coefficients, the stored taps column is the exact transform
of the stored taps against them, and the restore FFT column is the restored
set against that exact transform.

===================================== ============ ============ ============
Run                                   Round trip   Stored taps  Restore FFT
                                      (dB)         (dB)         (dB)
===================================== ============ ============ ============
d1b34a5, the four tests               55.2 to 56.3 56.4 to 58.0 57.1 to 62.5
b0eaebe                               53.3         54.1         61.2
b0eaebe, plain restore output         50.9         54.1         53.1
===================================== ============ ============ ============

With a plain restore output the restore step was therefore the larger loss in
the lowest partition.

``canceller_snap_one_5g_s4`` has one echo partition per pair. Its second
stream joins with the sixth of its 17 job blocks, as in the full runs. The
six snapshot tests of this bench and ``canceller_restore_s1`` also pass under
Verilator 5.052 (``make coverage``).

``canceller_snap_abort_*`` add a restore that is stopped as the sequencer
stops it, after the clearing sweep: the store's abort, then IDLE with
``restore_paths`` low and ``restore_abort`` high in the next cycle. The test
list sets the stop (``+abort_at``, cycles after the request) and the store
phase it must meet, which each test checks:

* in the load at 400 and 700 cycles at 5G (``canceller_snap_abort_5g_s1``,
  ``_late_full_5g_s3``) and at 850 and 600 cycles at 2.5G (``_2g5_s2``,
  ``_lead_2g5_s6``),
* in the load in the cycle where the first slot of an output spectrum
  (``_out_5g_s1`` at 449, ``_out_2g5_s2`` at 577) or of an error block
  (``_err_5g_s1`` at 543, ``_err_2g5_s2`` at 720) enters, and that block must
  still be transformed,
* in the verify pass at 100 cycles (``_verify_5g_s4``),
* in the cycle of the pass (``_pass_full_5g_s3`` at 831, ``_pass_2g5_s2`` at
  895), where the whole set must stand in the coefficients, within 12 LSB and
  2 LSB rms of the loaded ones.

Eight blocks in IDLE follow, in which no assertion may fire and no
restored word may be written, then a pipeline restart whose sweep must write
zeros, and the full restore of the other tests. The eleven tests passed in
``make test`` of ad71271, and ``make coverage`` of the same commit ran them
under Verilator with none failing (README, CI time).

Six faults were put into copies of the RTL under ``build/`` and each was run
once against one test in the simulator, and every one failed it:

* both capture streams scaled by the widest word (``canceller_update_s1``,
  data and exponent of the measured lanes),
* the second stream joining one job block early at 5G
  (``canceller_snap_full_5g_s3``) or at 2.5G (``canceller_snap_2g5_s2``), both
  caught by the transform path's direction and frame assertions,
* a borrow allowed in a capture sweep (``top_snap_window_busy_s1``, the FFE
  tap stream met the second capture stream at the constraint FFT path),
* the second stream 1 cycle behind the first instead of 7
  (``canceller_snap_full_5g_s3``, the store's drain assertion),
* every record collected in the first buffer (``snap_5g_full_s3``).

Cancellation floor
------------------

``dv/unit/canceller/floor_study.py`` trains a vectorized model of the same
algorithm (lane pairing, update delay, round-robin constraint with its
turnaround) in which every rounding point of the hardware is a quantizer that
can be switched off, and reports the cancellation against the ADC samples and
against the echo and NEXT alone. It does not model the internal rounding of the
transform unit. The runs below train for 2,048 blocks with step shift 2, 3, 4
and 5 for 512 blocks each and add the channel's noise (1.25 ADC LSB rms at
100 m, 0.44 at 10 m), at 5G. Each row makes one stage ideal and leaves the
others as built.

===================================================== ========== ==========
Stage made ideal                                      100 m (dB) 10 m (dB)
===================================================== ========== ==========
none                                                  58.7       56.8
stored TX spectrum (14 bits)                          59.4       57.2
constraint launch and IFFT output                     59.0       57.4
gradient rounding and 20-bit coefficients             58.8       56.9
TX FFT word, output, estimate, error FFT word,        58.7       56.7 to
normalizer, scaled error (each alone)                            56.8
all                                                   60.2       58.4
===================================================== ========== ==========

With the stored spectrum dropping two bits and the launch at the fixed
exponent -13, the same runs give 55.4 dB and 53.2 dB. With only the constraint
path so built and everything else ideal they give 57.2 dB and 54.3 dB, and with
only the stored spectrum so built 57.1 dB and 56.2 dB. A constraint path with
a fixed launch exponent is therefore the largest cost at 10 m, where the echo
is weak against the coefficient range that the fixed exponent allows, and about
equal to the stored spectrum at 100 m.
