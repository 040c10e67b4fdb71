Filter bank
===========

``abt_fbank`` holds the frequency-domain delay line (FDL) of the four TX
spectra, the coefficient RAM of the 56 partitions, and the 56 complex MAC lanes
that sweep both once per block. The sweep follows the TX FFT output: every
cycle in which ``tx_spec_i`` carries a slot, that slot of the FDL word and of
the coefficient word is read, multiplied and summed into the four output
spectra. Nothing in the unit waits on a handshake, and the sweep is driven by
``tx_spec_i`` alone, so any slot order works as long as every spectrum uses the
same one. ``timebase_i`` is not used.

The update (``abt_update``) rides on the same sweep. It taps the FDL word and
the coefficient word as they are read and returns every coefficient word to be
written back. The filter bank never writes a coefficient on its own.

Ports
-----

================== ===== ========================================================
Port               Dir   Function
================== ===== ========================================================
``tx_spec_i``      in    four TX spectra, one slot per cycle, aligned across pairs
``ctl_i``          in    ``rate``, ``echo_parts`` and ``pipe_restart`` are used
``out_spec_o``     out   four output spectra to the output IFFTs
``sweep_o``        out   sweep stages 1 to 4 (valid, ``first``, ``last``, slot,
                         epoch) from registers, stage 1 being the FDL word on
                         ``fdl_rd_o``
``fdl_rd_o``       out   spectra at delays 0 to 11 of all four TX pairs
``fdl_exp_o``      out   their block exponents, constant through a sweep
``coef_rd_o``      out   coefficient word of the slot in stage 1 of ``sweep_o``
                         three cycles earlier
``coef_wr_*_i``    in    coefficient word written back by the update
================== ===== ========================================================

Formats
-------

Every spectrum in the canceller has the value ``data * 2^exp``, where ``data``
is the integer on the stream and ``exp`` its signed block exponent. A TX
spectrum is the unnormalized 128-point DFT of the DAC codes in DAC LSBs, and an
output spectrum is the unnormalized DFT of the echo and NEXT estimate in ADC
LSBs. Slot 0 holds bin 0 in ``re`` and bin 64 in ``im``.

============== ======== ==========================================================
Quantity       Width    Meaning
============== ======== ==========================================================
stored X       14 + 14  TX data rounded half up by 1 bit, saturating at both
                        ends, exponent ``exp + 1``
coefficient W  20 + 20  s2.17, gain in ADC LSB per DAC LSB, so W = 1.0 is 2^17
product        36       ``W * X`` of one lane, exact
aligned term   28       ``floor(floor(product / 2^8) / 2^a)``
sum            32       sum of the aligned terms of a pair, LSB ``2^(e_max - 9)``
output data    16       ``sat16(floor((floor(2 sum / 2^s) + 1) / 2))``
output exp     5        ``e_max - 9 + s``
============== ======== ==========================================================

For output pair ``p``, ``e_max`` is the largest stored exponent among the
partitions of ``p`` that are active and whose delay already holds a spectrum
(0 if there is none). A lane's alignment ``a`` is ``e_max`` minus its own
exponent, limited to 0..27. The newest spectrum is rounded to 14 bits before it
enters the MAC, the FDL and the update, so all three see the same value. The
output rounding is half up for every shift ``s``, including ``s = 0``, where the
output is the saturated sum.

Partition ``j`` of receive pair ``p`` is lane ``14p + j``. Partitions 0 to 7
are E0 to E7 on the pair's own spectrum at delays 0 to 7. Partition
``8 + 2s + d`` is NEXT from source ``s`` (the other pairs in ascending order) at
delay ``d``. In slot 0 a lane forms ``Wr*Xr`` and ``Wi*Xi``, otherwise the
complex product with three multipliers, ``Wr(Xr+Xi)``, ``Xi(Wr+Wi)`` and
``Xr(Wi-Wr)``. In slot 0 the lane zeroes the first product and forms
``-Wr*Xr`` and ``Wi*Xi`` with the other two, so the post-adders are the same in
every slot. The bank has 168 multipliers.

Output exponent
---------------

The output spectra are block floating. Each receive pair gets its own shift
``s`` per block. The shift is fixed when the block's first slot enters the sum,
before any of its sums is known, so it is predicted from the blocks before it
in two ways, and the larger shift is taken:

* From the previous block, so that its largest sum would leave with one spare
  bit. ``w`` is the width of the largest sum of the previous block, the
  smallest ``w`` for which every real and imaginary sum ``v`` of its 64 slots
  satisfies ``-2^(w-1) <= v < 2^(w-1)``. It is taken on the exact 32-bit sums,
  before rounding and saturation. This gives ``s_peak = w + b_prev - b - 15``,
  where ``b = e_max - 9`` is the sum LSB exponent of this block and ``b_prev``
  that of the previous block.
* From the level ``L``, a slow average of log2 of the block peaks, so that a
  peak 1.25 bits (2.4 times) above the level still fits. This gives
  ``s_level = floor(L + 1.25) - b - 14``.

Then ``s = min(max(s_peak, s_level, 0), 16)``, where ``s_level`` is left out
while the level is not set. After reset, and after a block whose output was
forced to zero because the coefficients were not yet written, the shift is 8
and the level is cleared. A shift of 8 gives ``e_max - 1``, the exponent of a
full-scale sum. The sums of a forced block enter neither ``s_peak`` nor the
level. Only the first sweep after reset is forced to zero (Reset and
restart), and blocks are counted in sweep order, so a pipeline restart does
not reset the prediction.

The level is kept in fixed point:

* The peak ``P`` of a block is the largest of ``v`` (for ``v >= 0``) and
  ``-v - 1`` (for ``v < 0``) over its 128 sums, so ``w`` is the bit length of
  ``P`` plus 1.
* Its log ``g``, in eighths of a bit, is ``8 (k + b) + m``, where ``k`` is the
  position of the leading one of ``P`` and ``m`` the three bits below it, with
  zeros below bit 0.
* A block with ``P = 0`` gives no ``g`` and leaves the level as it is. While
  the TX is silent (SILENT in a master) the sums fall to zero once the delay
  line has emptied, so the first block after the silence gets the level of
  the blocks before it, lowered only by the few blocks in which the delay
  line empties.
* ``L`` is held in units of 2^-7 bit. The first ``g`` after the level was
  cleared sets ``L = 16 g``, and every later one adds
  ``floor((16 g - L) / 16)``.
* A block's ``g`` enters the level in the cycle after the next block starts,
  so the shift of block ``n`` takes the peak of block ``n - 1`` into
  ``s_peak`` and those up to block ``n - 2`` into the level.
* ``s_level = floor((L + 160) / 128) - b - 14``.

On the 100 m reference channel the output exponent settles between -1 and 0,
where a fixed ``e_max - 1`` gave 2. The output IFFTs keep two more bits of the
result (see the transform note), so the estimate reaches the canceller sum
with an LSB of 1/4 to 1/2 ADC LSB.

Sudden peaks
------------

A saturated slot is not harmless in DATA. Its error spreads over the whole
estimate block after the output IFFT, and the equalizer sees it as a burst of
residual echo. With ``s_peak`` alone, a block saturates when its peak grows
by more than 2 to 4 times over the previous block, depending on where the
previous peak lay in its width range.

Such a block is no change of level. The output peak of a block is its largest
bin, and the bins of a random TX block scatter in magnitude while the block's
power hardly moves. With ``s_peak`` alone, one slot of pair 1 saturated in
``top_retrain_trained_100m_2g5_s2`` (shift 5) about 670 blocks after the
first entry to DATA. A probe of that run (a copy of the testbench, not kept)
found the rms of pair 1's sums at 270,000 to 340,000 in that block and the
ten before it. The block before had its peak at 1.9 times its rms (514,864),
and the saturated block had one bin at 3.9 times its rms (1,162,349), carried
entirely by partition E0, the newest TX spectrum. The saturated block put 9.0
to 9.9 ADC LSB rms of residual into pair 1's ``r``, against 0.4 to 0.7 LSB
rms before and after, and the MSE jump check froze the pair for 11 blocks.

The level follows the typical peak, so one low block no longer lowers the next
shift, while ``s_peak`` still follows a rising level within one block. A probe
of ``top_link_master_5g_s1``, ``top_link_master_2g5_s1`` and
``top_retrain_trained_100m_2g5_s2`` read the shift and the peak of every
block of the RTL, and the model's rule fed with those peaks gave the RTL's
shift in every block. No slot saturated in DATA in these runs. Over SILENT
the level fell by 1.2 to 1.4 bits at 5G and 0.4 to 0.6 bits at 2.5G while the
delay line emptied, and the first block of TIMING with TX reached 0.26 to 0.59
of full scale, where with the level following zero blocks it saturated 85 to
106 slots on every pair. The
rule is sized for TX of scrambled levels, as the PCS sends in training and
DATA. A TX block whose spectrum stands on a few bins far above those of a
random block, such as a tone of some hundreds of DAC LSB, can still saturate a
block, with or without quiet blocks before it, because the level follows it
only by 1/16 of the step per block. We
weighed these other ways:

* A second spare bit on ``s_peak`` alone (a peak target of 14) also removes
  the saturation, but costs about 5 dB of the estimate's ceiling.
* The largest width of the last two blocks still saturates, and that of the
  last four blocks costs about twice the ceiling of the level.
* A second spare bit where the previous peak lies in the top eighth of its
  width range, or for some blocks after a saturated one, leaves saturated
  blocks.
* The newest TX spectrum, which carries most of a sudden peak, enters the
  sweep slot by slot with the sums, so its peak is known only after the shift
  is fixed.
* A sum that overflows cannot be rescaled later, because the output IFFT takes
  one exponent per block with its first slot, and a wider output word would
  widen the transform unit's inputs (Wider output word, below).

``dv/model/fbank_exp_study.py`` runs the bit-true TX FFT and filter bank sums
of the model with the channel's own responses as coefficients for 16,384
blocks per pair, with TX like DATA (uniform codes over the 10-bit range) or
like training (PAM2 at the training level), and applies each rule to the same
sums. Its output is kept in ``dv/model/fbank_exp_study.txt``. The table gives
the saturated blocks of the four pairs after the first 12 blocks, and the
lowest ceiling of the four pairs.

========= ==== ===== ============== ============== ============== ==============
Channel   Rate TX    ``s_peak``     With the level Peak target 14 Last 4 widths
                     alone
========= ==== ===== ============== ============== ============== ==============
100 m     5G   DATA  0, 59.8 dB     0, 59.8 dB     0, 54.7 dB     0, 58.4 dB
100 m     2.5G DATA  5, 58.9 dB     0, 59.2 dB     0, 53.9 dB     0, 58.3 dB
10 m      5G   DATA  4, 58.9 dB     0, 57.7 dB     0, 53.8 dB     0, 57.8 dB
10 m      2.5G DATA  9, 56.5 dB     0, 57.4 dB     0, 53.2 dB     0, 57.4 dB
100 m     5G   PAM2  0, 59.8 dB     0, 59.8 dB     0, 54.7 dB     0, 58.5 dB
100 m     2.5G PAM2  6, 57.8 dB     0, 59.0 dB     0, 53.8 dB     0, 58.4 dB
10 m      5G   PAM2  7, 58.0 dB     0, 57.5 dB     0, 53.7 dB     0, 57.7 dB
10 m      2.5G PAM2  5, 57.3 dB     0, 57.1 dB     0, 53.1 dB     0, 57.2 dB
========= ==== ===== ============== ============== ============== ==============

In each run the peak grew by more than 2 times over the block before in 24 to
70 of the 65,536 blocks of the four pairs, by at most 2.97 times, and never by
more than 3 times. A saturation costs the whole run up to 2 dB of a pair's
ceiling. The cost of the margin depends on where the level lies within its
octave, so the study repeats the DATA runs for 4,096 blocks with the
coefficients scaled by 2^(i/8), i = 0 to 7. Against ``s_peak`` alone, the
level then lowers the ceiling by 0.35 to 0.47 dB on average over the scales
and by 1.8 dB at worst, and saturates no block where ``s_peak`` alone
saturated 24. The last four widths cost 0.89 to 1.12 dB on average, a margin
of 1.375 bits 0.71 to 0.83 dB (2.7 dB at worst), and one of 1.5 bits 1.16 to
1.29 dB (3.6 dB at worst).

The margin leaves a rate of saturated blocks that the runs above are too short
to show. ``python3 dv/model/fbank_exp_study.py --rates 524288`` runs the DATA
cases alone for 524,288 blocks each, in chunks of 16,384 with the
coefficients scaled by 2^(i/8) in chunk ``i`` and the first 64 blocks of a
chunk left out, 8,355,840 pair blocks in all. For each saturated block it
gives the overshoot (the largest rounded output over 32,768) and the error
that the saturation adds to the block's estimate, from the output IFFT of the
clipped part. Its output is kept in ``dv/model/fbank_exp_rates.txt``. The
rate per second assumes one pair sweeping 6.25 million blocks a second at 5G
and 3.125 million at 2.5G.

=================== ========= =============== ============== ========= =====================
Rule                Saturated Per pair block  Per second and Largest   Added error, ADC LSB
                    blocks                    pair, 5G, 2.5G overshoot rms, largest
=================== ========= =============== ============== ========= =====================
``s_peak`` alone    480       5.7e-5          359, 180       1.494     37.3
margin 1.0 bit      88        1.1e-5          66, 33         1.233     22.2
margin 1.125 bits   28        3.4e-6          21, 10         1.190     22.2
margin 1.25 bits    4         4.8e-7          3.0, 1.5       1.054     9.7
margin 1.375 bits   1         1.2e-7          0.75, 0.37     1.054     9.7
margin 1.5 bits     0         below 3.6e-7    below 2.2, 1.1
=================== ========= =============== ============== ========= =====================

Each eighth of a bit of margin divides the rate by about 4, so 1.5 bits would
leave some 3e-8 per pair block. Of the four blocks at 1.25 bits, three added
0.8 to 1.8 ADC LSB rms to their estimate block, against 0.25 ADC LSB rms of
estimate error in a clean block, and one, on the 100 m channel at 2.5G, added
9.7. The saturated block of ``top_retrain_trained_100m_2g5_s2`` had an
overshoot of 1.108 at shift 5, and from the RTL's sums of that block the
study's computation gives 9.81 ADC LSB rms, against the 9.0 to 9.9 measured in
``r``. It raised the block MSE of that pair to 0x3164, so, scaled by the
square of the error, about 5.4 ADC LSB rms over a block reaches the floor of
the jump level (0x1000) there and freezes the pair for a hold. A saturation
that the margin of 1.25 bits lets through is therefore mostly a small burst,
but about one in four can freeze a pair, some 0.4 to 0.8 freezes a second on
each pair at these rates (from the one such block of these runs). The one
such block seen in the RTL, at 2.5G, made no symbol error, and whether one
makes symbol errors at 5G was not measured. We keep
1.25 bits because 1.5 bits would cost 2.3 dB of the lowest ceiling on the
100 m channel at 5G at the level of the resolution test (57.5 against
59.8 dB). The choice is open (known issues, fbank_output_saturation).

Wider output word
~~~~~~~~~~~~~~~~~

This is a proposal and is not built. A wider output word would let the
margin grow without a coarser output step. With ``x`` more integer bits (a
word of ``16 + x`` bits) both targets of the shift rule rise by ``x``, so
``s_peak = w + b_prev - b - 15 - x`` and
``s_level = floor(L + m) - b - 14 - x`` for a margin of ``m`` bits. Whether
a block saturates then depends on ``m`` alone, and the output step on
``m - x``. An 18-bit word at a margin of 3.25 bits has the output step of
today's word at 1.25 bits and the headroom of a 16-bit word at 3.25 bits.

The output IFFT can take the wider word in three ways:

* A. The core of the four output paths, or of all 14 paths, is ``x`` bits
  wider.
* B. The core keeps its 19 bits, and the merge result is rounded by ``x``
  bits with the exponent ``x`` higher, so the fine output keeps fewer
  fraction bits.
* C. The core of the output paths is ``x - 1`` bits wider, because an inverse
  job uses only half of the core's range today. A merge result is at most 4
  times the largest input component in magnitude (2^17 for a 16-bit word in
  the 19-bit core), and no core stage exceeds the largest magnitude at its
  input by more than its roundings and the gain of the rounded twiddles
  (below 1 + 2^-14). The bank must then saturate the word symmetrically and a
  little inside its range, to +-(2^16 - 16) for 17 bits or +-(2^17 - 32) for
  18 bits, so that no core word can reach 2^18 or 2^19. C1 is an 18-bit word
  in the 19-bit core with the merge result rounded by one bit.

``python3 dv/model/fbank_wide_study.py`` runs these on the bit-true model,
whose bank takes the word width and margin and whose output IFFT rounds the
merge result and reports the largest word of every core stage, all off by
default. Its outputs are ``dv/model/fbank_wide_study.txt`` (resolution case,
level sweep and tone bursts), ``fbank_wide_rates.txt`` (``--rates 524288``,
the long DATA runs of ``fbank_exp_study.py`` with the same draws) and
``fbank_wide_area.txt``. A and C give the same estimate while no core word
overflows, and in C the largest core word of any run reached 0.56 of the
core's range. The resolution case is that of ``canceller_resolution``
(lowest of the four pairs), and the level sweep gives the ceiling on the
100 m channel at 5G against today's word, mean over the level's place in its
octave, with the lowest ceiling.

============== ======= ============== ==================
Word and IFFT  Margin  Resolution,    Level sweep, 100 m
                       5G, 2.5G       5G, mean, lowest
============== ======= ============== ==================
16 (today)     1.25    59.4, 58.9 dB  0, 57.7 dB
16 (today)     2.25    55.9, 54.2 dB  -4.79, 52.3 dB
16 (today)     3.25    50.0, 48.4 dB  -10.55, 46.4 dB
17, A or C     1.25    63.0, 63.0 dB  +3.94, 62.1 dB
17, A or C     2.25    60.6, 59.6 dB  +0.39, 57.7 dB
17, A or C     3.25    55.9, 54.2 dB  -4.79, 52.3 dB
17, B          1.25    59.2, 58.8 dB  -0.12, 57.6 dB
17, B          2.25    55.5, 53.9 dB  -4.93, 52.1 dB
18, A or C     1.25    65.0, 65.1 dB  +6.01, 64.7 dB
18, A or C     2.25    63.6, 63.2 dB  +4.16, 62.1 dB
18, A or C     3.25    60.6, 59.6 dB  +0.39, 57.7 dB
18, B          3.25    49.9, 48.5 dB  -10.61, 46.3 dB
18, C1         3.25    55.5, 53.9 dB  -4.93, 52.1 dB
============== ======= ============== ==================

B gives the ceiling of today's word at the same margin, so its extra bit
buys nothing, and C1 loses 2 to 5 dB against C. The ceiling is set by the
rounding inside the output IFFT's core, whose step is the LSB of the merge
result, more than by the output word, so the extra bit must reach the core.
The other channels and rates of the level sweep give differences within
0.5 dB of these.

Saturation depends on the margin only, and these figures hold for every word
and arrangement. The long runs are the 8,355,840 pair blocks above, and
"largest peak" is the largest rounded block peak over the word's full scale.
The tone bursts are the 64 block phases of ``tx_peak_study.py`` on the
100 m channel.

====== ================= ================ ======== ============ ============
Margin Long runs,        Per pair block,  Largest  Bursts 5G,   Bursts 2.5G,
       saturated blocks  per second at 5G peak     phases       phases
                                                   (slots)      (slots)
====== ================= ================ ======== ============ ============
1.25   4                 4.8e-7, 3.0      1.054    40 (129)     34 (90)
2.25   0                 below 1.2e-7,    0.581    4 (6)        8 (8)
                         0.75
3.25   0                 below 1.2e-7,    0.291    0            0
                         0.75
====== ================= ================ ======== ============ ============

Each eighth of a bit of margin divided the rate by about 4 (table above), so
a margin of 2.25 bits would leave in the order of 1e-11 per pair block, once
in some hours on a pair at 5G. This is an extrapolation, not a count. A
saturated burst block at 2.25 bits still put up to 18.6 (5G) and 41.4
(2.5G) ADC LSB rms of error into its estimate block. At 3.25 bits the
largest error of a burst block was 0.44 and 0.26 ADC LSB rms with 18 bits
(A or C), against 1.70 and 0.95 with today's word at that margin.

The area is counted from ``rtl/xform`` and the bank's output stage. One more
core bit in a path adds 238 register bits, 75 adder bits, one operand bit on
each of the five multipliers and 24 select bits, 111 um^2 with the per-cell
figures of the transform unit synthesized alone by the synthesis step of
``make pnr-xform`` (40,669 um^2). A copy of that unit with every core one bit
wider, synthesized the same way, grew by 1,838 um^2 (131 um^2 a path). One
more word bit adds about 2.2 um^2 per pair (output register, rounding and
saturation in the bank, input register and select of the output path), and
the merge rounding of B and C1 about 8 um^2 per path. The table takes the
synthesized figure for a core bit.

=================================== ========
Option                              Adds
=================================== ========
17, C                               9 um^2
17, B                               40 um^2
17, A on the output paths           534 um^2
17, A on every path                 1,847 um^2
18, B or C1                         49 um^2
18, C                               543 um^2
18, A on the output paths           1,068 um^2
18, A on every path                 3,694 um^2
=================================== ========

We propose the 18-bit word with arrangement C at a margin of 3.25 bits. It
keeps the ceiling of today's rule (60.6, 59.6 dB in the resolution case
against 59.4, 58.9 dB, and 0.39 dB higher on average in the level sweep,
because ``s_peak``, which leaves one spare bit of the wider word, takes a
finer step than today's wherever it sets the shift), saturated none of the
long runs with every peak below 0.3 of full scale, and saturated no tone
burst at either rate. It adds about 543 um^2, 1.3 % of the transform
unit. The output spectra would carry 18-bit data from the bank to paths 4 to
7, whose cores take a width parameter of 20 bits, and the bank's rounding
would saturate to +-(2^17 - 32). The fine output stays 16 bits, and at this
margin its largest value in the level sweep and the bursts was 4,522,
against 4,422 with today's word. The 17-bit word in arrangement C at 2.25
bits costs only 9 um^2 and removes the saturations of the long runs at
today's ceiling, but still saturates 4 and 8 of the 64 burst phases.

Active partitions
-----------------

At 5G echo partitions below ``ctl_i.echo_parts`` and all six NEXT partitions
are active. At 2.5G echo partitions below ``ceil(echo_parts / 2)`` and the NEXT
partitions at delay 0 are active. A 2.5G partition spans two 5G ones, so both
rates cancel the same cable span, and the snapshot store counts its records
by the same rule. The set is taken at the first slot of each sweep. An
inactive lane holds its multiplier operands and adds zero, and the update
writes zero into its coefficients.

Pipeline
--------

Cycle 0 is the cycle in which ``tx_spec_i`` carries a slot.

===== =================================================================
Cycle Work
===== =================================================================
0     FDL read issued, newest spectrum rounded and registered
1     FDL word on ``fdl_rd_o`` and stage 1 of ``sweep_o``, FDL
      write-back shifted by one spectrum
3     coefficient read issued
4     coefficient word on ``coef_rd_o``, pre-adders
5     three multipliers per lane
6     post-adders, alignment
7-9   adder tree: 14 to 7, 7 to 3, 3 to 1 terms
9     shift of the next block, when its first slot enters the sum
10    peak of the block, rounding and saturation, level takes the peak of
      the block before
11    slot on ``out_spec_o``
===== =================================================================

The output slot leaves 11 cycles after its TX slot, with the same ``first``,
``last``, ``idx`` and tag epoch. The output tag is ``XF_OUT_IFFT`` with the
receive pair in ``pair``. The spectra on ``fdl_rd_o`` are held for three cycles
inside the unit so that the MAC meets the coefficient word, because the update
needs its FDL taps three cycles before the coefficient word (see the update
note). Exponents and the active set are held in per-stage copies, so a sweep can
start in the cycle after the previous one ends. In that case the last slot of
the previous block is still in the sum register when the next shift is chosen,
and its sums are taken into the peak directly. The adder trees and the output
rounding of each pair sit in ``abt_fbank_out``.

Operands and products
---------------------

The 56 lanes read only 32 distinct spectra, the eight delays of each TX pair,
because a NEXT lane at delay 0 or 1 multiplies the same spectrum as the echo
lane of its source pair at that delay. The spectrum pre-adder and its three
operand registers are therefore kept once per spectrum and feed every lane that
uses it. Their clock runs in a sweep slot when at least one of those lanes is
active. The coefficient operands of a lane have a clock of their own that runs
only while the lane is active. ASAP7 has no flop with an enable, so one clock
gate replaces a multiplexer on each of the 43 spectrum or 61 coefficient
operand bits.

The delay-line exponents, the block maximum, the alignment shifts and the lane
contexts (about 1,000 bits) load once per sweep, each group at one stage of the
first or last slot. They run on five gated clocks, one per stage, for the same
reason. Both RAMs of the unit are macros, so the gated flop array of
``abt_ram_1r1w`` does not apply here.

The post-adders drop the low 8 bits of the 36-bit sums, so the product
registers keep the upper 27 bits of each product and one carry per sum from the
bytes below: ``floor((P1 - P2) / 2^8)`` is ``H1 - H2`` less one where the low
byte of ``P1`` is below that of ``P2``, and ``floor((P1 + P3) / 2^8)`` is
``H1 + H3`` plus the carry of the two low bytes. The aligned terms are the same
as those of the full products.

The slot control of this pipeline (valid, ``first``, ``last``, slot and epoch
per cycle) is the sweep of the canceller. Stages 1 to 4 leave on ``sweep_o``,
each from a register of the pipeline. Stage 0, the slot as it arrives, stays
inside the unit. The update forms its own stage 0 from ``tx_spec_i``, which it
receives as well, by the same rule (slots count from the first ``first`` after
reset), and takes the later stages from ``sweep_o``. Both units therefore join
a TX stream at the same first slot, and an assertion of the update checks each
cycle that stage 1 of ``sweep_o`` is its own stage 0 of the cycle before.

We keep stage 0 off the port so that no path runs through the unit. Passed on
without a register, it would lie on the path from a register of the transform
unit through the filter bank to the update's constraint launch
(``u_launch.con_o``), which crosses three units, while the layout of each unit
assumes 30 % of the period outside it on either side. Registering stage 0 in
the filter bank instead would delay every step of the update by a cycle
against the slot that it reads. Forming it in the update costs one flop and
leaves the latency as it was, so the update delay ``D``, the sweep timing and
the alignment of each gradient with its error block are unchanged, and the
outputs are bit-exact (canceller benches).

RAM use
-------

Both arrays are 64-word 1R1W RAMs behind ``abt_ram_1r1w``. The FDL word is 4
pairs x 13 spectra x 28 bits (1456 bits, 23 macros) and the coefficient word
56 x 40 bits (2240 bits). The FDL depth is ``FDL_DEPTH``, the 8 echo delays
plus the 5G update delay less one, so the oldest spectrum that a gradient lane
reads at 5G (delay 7 + 6) is still stored. Each word is read once and written once per sweep.

* The FDL word of a slot is read in cycle 0 and written back in cycle 1 with
  the newest spectrum at delay 1 and the oldest dropped. The block exponents
  move in flops at the last slot of the sweep.
* A coefficient word must be written back after its read and before its next
  read. The update writes it in the cycle after the read data.
* A read and a write of the same word never fall in one cycle.

Assertions check all three rules, the sweep shape (``first``, 64 distinct
slots, ``last``), the alignment of the four TX streams, and that a TX exponent
leaves room for the +1 of the stored format.

Reset and restart
-----------------

After reset the unit ignores ``tx_spec_i`` until the next slot with ``first``,
so a reset in mid-block drops the rest of that block. Stored spectra read as
zero until the sweep has written them since the last reset or pipeline
restart. ``ctl_i.pipe_restart`` takes effect at the next
sweep start. Coefficients are unknown after reset, so ``out_spec_o`` carries
zero data during the first sweep. The update clears every coefficient in that
sweep.

Tests
-----

``canceller_fbank_s1`` runs the filter bank alone. The bench writes two random
coefficient sets through ``coef_wr_*_i`` (the first for seven sweeps, then the
second), drives random TX spectra in a bit-reversed slot order with exponents
from -3 to 4, cuts the echo partitions to five for nine sweeps and restarts the
pipeline before sweep 11. Every output slot and exponent, and a hash of every
FDL word and its exponents, match the reference model
(``dv/unit/canceller/canc_model.py``) bit for bit. The output timing (11 cycles)
is checked too. The vectors are written by ``dv/unit/canceller/gen_vectors.py``
into ``dv/tests/cases/canceller/``. Across the four canceller scenarios the
output exponents range from -5 to 9, and the outputs of the update scenarios
include saturated blocks. In the filter bank vectors the level raises 18 of
the 56 output shifts above ``s_peak``, which ``model_bank`` requires to be
more than none, and ``model_bank`` also checks the level arithmetic on a short
sequence worked by hand.

``canceller_resolution`` loads the 100 m reference channel's own echo and NEXT
responses as coefficients and passes 120 blocks of random DAC codes through the
bit-true TX FFT of the reference model, the filter bank model and the fine
output IFFT (merge and output from the transform note, core from the reference
model). It compares the estimate with the linear convolution of the codes with
the taps that the coefficients hold, after 12 blocks of settling. The
figures below are those of ``make test``.

======== ================= ============== ========= ===============================
Rate     Output exponent   Estimate rms   Error rms Ceiling per pair
======== ================= ============== ========= ===============================
5G       -1 to 0           250.9 LSB      0.249 LSB 59.9, 60.5, 59.8, 60.0 dB
2.5G     -1 to 0           209.3 LSB      0.224 LSB 59.6, 59.3, 59.5, 59.2 dB
======== ================= ============== ========= ===============================

No output component saturated in these runs. The fixed exponent ``e_max - 1``
with the plain IFFT output allowed about 38 dB at 5G and 36 dB at 2.5G in the
reference model. The remaining error comes mostly from the 14-bit stored TX
spectra.

The stored spectrum drops one bit of the transform word, not two. The TX FFT has
the fixed exponent 1, so its word has room for a block of equal full-scale
codes, while random codes give components of about 2,400 DAC LSB rms against a
stored limit of 32,764. Dropping two bits lowers the ceiling above to about
57.7 dB. A TX block that saturates the stored word (a long run of one level)
disturbs the estimate and the gradient only while it is in the delay line.

Synthesis
---------

``make synth`` of commit aea4db1 gives the unit 36,193 um^2 with 19,261
registers and 200.1 ps of setup slack, the worst path being a MAC product (to
``high3_q``). The runs with the five sweep clocks gave 36,145 and 36,193 um^2,
and three runs without them gave 36,188 to 36,458 um^2 with the unit's RTL
unchanged, so the saving of about 180 um^2 is of the order of the spread
between runs.

Not built
---------

* Nothing for 2.5G beyond the active set. The unit takes a 2.5G sweep as 64
  consecutive slots in a 128-cycle block, which the update bench runs
  (``canceller_2g5_s1``).
* Capture and restore use the update's merge and tap paths, not the bank's.
