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
``out_spec_o``     out   four output spectra to the output IFFTs, 18-bit data
                         (``out_stream_t``)
``sweep_o``        out   sweep stages 1 to 4 (valid, ``first``, ``last``, slot,
                         epoch) from registers, stage 1 being the FDL word on
                         ``fdl_rd_o``
``fdl_rd_o``       out   spectra at delays 0 to 13 of all four TX pairs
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
output data    18       ``floor((floor(2 sum / 2^s) + 1) / 2)``, saturating to
                        +-(2^17 - 32)
output exp     5        ``e_max - 9 + s``
============== ======== ==========================================================

For output pair ``p``, ``e_max`` is the largest stored exponent among the
partitions of ``p`` that are active and whose delay already holds a spectrum
(0 if there is none). A lane's alignment ``a`` is ``e_max`` minus its own
exponent, limited to 0..27. The newest spectrum is rounded to 14 bits before it
enters the MAC, the FDL and the update, so all three see the same value. The
output rounding is half up for every shift ``s``, including ``s = 0``, where the
output is the saturated sum. The output saturates symmetrically and 32 below
the end of its range, because the output IFFT's merge forms up to four times
an input component in a core only two bits wider than the word (transform unit
note, Arithmetic).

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
  bit of the 18-bit word. ``w`` is the width of the largest sum of the previous block, the
  smallest ``w`` for which every real and imaginary sum ``v`` of its 64 slots
  satisfies ``-2^(w-1) <= v < 2^(w-1)``. It is taken on the exact 32-bit sums,
  before rounding and saturation. This gives ``s_peak = w + b_prev - b - 17``,
  where ``b = e_max - 9`` is the sum LSB exponent of this block and ``b_prev``
  that of the previous block.
* From the level ``L``, a slow average of log2 of the block peaks, so that a
  peak 3.25 bits (9.5 times) above the level still fits. This gives
  ``s_level = floor(L + 3.25) - b - 16``.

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
* ``s_level = floor((L + 416) / 128) - b - 16``.

On the 100 m reference channel the output exponent settles at -1 in
``canceller_resolution``. The output IFFTs keep two more bits of the result
(see the transform note), so the estimate reaches the canceller sum with an
LSB of 1/4 ADC LSB.

Sudden peaks
------------

A saturated slot is not harmless in DATA. Its error spreads over the whole
estimate block after the output IFFT, and the equalizer sees it as a burst of
residual echo, which can raise the pair's block MSE far enough for the MSE
jump check to freeze the pair.

The output peak of a block is its largest bin, and the bins of a random TX
block scatter in magnitude while the block's power hardly moves. With
``s_peak`` alone a block saturates when its peak grows by more than 2 to 4
times over the previous block. The level follows the typical peak, so one low
block does not lower the next shift, while ``s_peak`` still follows a rising
level within one block. A block whose sums are all zero leaves the level as it
is, so the first block of TIMING after SILENT is sized by the level from
before the silence. No rule covers the first blocks of ECHO whose sums carry
coefficients. The blocks before them have zero sums and the level is not yet
set, so their shift is 0, and on the 100 m channel they can saturate a few
slots (known issues, ``fbank_output_saturation``). The rule is sized for TX of scrambled levels, as the PCS
sends in training and DATA. A TX block whose spectrum stands on a few bins far
above those of a random block, such as a tone of some hundreds of DAC LSB, can
still saturate a block, with or without quiet blocks before it, because the
level follows it only by 1/16 of the step per block.

The TX spectrum that carries most of a sudden peak enters the sweep slot by
slot with the sums, so the peak is known only after the shift is fixed, and a
sum that overflows cannot be rescaled later because the output IFFT takes one
exponent per block with its first slot. The headroom must therefore be there
in advance, and the margin over the level sets how often a block saturates.
``python3 dv/model/fbank_exp_study.py --rates 524288`` runs random DATA-like
TX through the bit-true TX FFT and filter bank sums with the channels' own
responses as coefficients, on the 100 m and 10 m channels at both rates, in
chunks of 16,384 blocks with the coefficients scaled by 2^(i/8) in chunk
``i``, 8,355,840 pair blocks in all (``dv/model/fbank_exp_rates.txt``). The
rate per second assumes 6.25 million blocks a second per pair at 5G.

=================== ========= =============== ============== ========= =====================
Rule                Saturated Per pair block  Per second and Largest   Added error, ADC LSB
                    blocks                    pair at 5G     overshoot rms, largest
=================== ========= =============== ============== ========= =====================
``s_peak`` alone    480       5.7e-5          359            1.494     37.3
margin 1.0 bit      88        1.1e-5          66             1.233     22.2
margin 1.125 bits   28        3.4e-6          21             1.190     22.2
margin 1.25 bits    4         4.8e-7          3.0            1.054     9.7
margin 1.375 bits   1         1.2e-7          0.75           1.054     9.7
margin 1.5 bits     0         below 3.6e-7    below 2.2
=================== ========= =============== ============== ========= =====================

The bound for no saturated block is the 95 % bound of none in 8,355,840. With
a 16-bit word a margin of 1.5 bits costs 2.3 dB of the lowest ceiling on the
100 m channel at 5G, and a margin of 1.25 bits leaves about 3 saturated blocks
a second per pair at 5G and lets a tone burst in DATA saturate most block
phases.

The output word is therefore 18 bits and the margin 3.25 bits, each two bits
more than the 16-bit word at 1.25 bits. The output step, and with it the
estimate's ceiling, is that of the 16-bit word at 1.25 bits, while a block
saturates only when its peak lies 3.25 bits (9.5 times) above the level. The
level rule leaves ``floor(f + 3.25) + 1 - f`` bits of room over the level,
``f`` being the level's place in its octave, so 3.25 to 4.25 bits. The output
IFFT keeps the extra bits to its core, whose rounding step is the LSB of the
merge result and sets the ceiling more than the output word does. Only the four
output paths take the 18-bit word, into a core of 20 bits (transform unit note,
Arithmetic). An inverse job uses only half of a core's range, so the core
needs one bit more, not two. The bank saturates the word to +-(2^17 - 32) so
that no core word can reach 2^19. The fine output of the output IFFT stays 16
bits.

``python3 dv/model/fbank_wide_study.py`` runs the bit-true model for 16-, 17-
and 18-bit words at margins of 1.25, 2.25 and 3.25 bits, into cores of 19 to 21
bits, and keeps the other words and arrangements in its outputs. It runs the
resolution case of ``canceller_resolution`` over 24 blocks (seed 34, the first
12 left out, where the test runs 120), a level sweep (DATA runs of 4,096 blocks
with the coefficients scaled by 2^(i/8), i = 0 to 7) and the 64 block phases of
the tone burst of ``dv/model/tx_peak_study.py`` on the 100 m channel
(``dv/model/fbank_wide_study.txt``). With ``--rates 524288`` it runs the long
DATA runs above (``fbank_wide_rates.txt``), with ``--burst-scales`` the tone
bursts on both channels and rates with the coefficients scaled by 2^(i/8)
(``fbank_wide_bursts.txt``), with ``--fine`` the fine output over 400 blocks
(``fbank_wide_fine.txt``), with ``--fine-rates 524288`` the fine output over
the long runs with DATA and PAM2 codes (``fbank_wide_fine_rates.txt``), and
with ``--area`` it counts the added cells (``fbank_wide_area.txt``). The
resolution case gives the lowest pair, and the level sweep the 100 m channel at
5G against the 16-bit word at 1.25 bits.

================== ============== ================ ============ =============
Word, margin       Resolution,    Level sweep,     Long runs,   Burst phases
                   5G, 2.5G       mean, lowest     saturated    saturated,
                                                   blocks       5G, 2.5G
================== ============== ================ ============ =============
16 bits, 1.25 bits 59.4, 58.9 dB  0, 57.7 dB       4            40, 34
16 bits, 3.25 bits 50.0, 48.4 dB  -10.55, 46.4 dB  0            0, 0
18 bits, 3.25 bits 60.6, 59.6 dB  +0.39, 57.7 dB   0            0, 0
================== ============== ================ ============ =============

With 18 bits at 3.25 bits the largest rounded block peak of the long runs was
0.291 of full scale, and the largest error that a burst block's estimate took
from rounding 0.44 (5G) and 0.26 (2.5G) ADC LSB rms. The level sweep gains
0.39 dB on average because ``s_peak``, which leaves one spare bit of the wider
word, takes a finer step than the 16-bit rule wherever it sets the shift. On
the same sums the shift is never larger than that of the 16-bit rule.
With ``--burst-scales`` the 16-bit word at 1.25 bits saturated 33 to 64 of
the 64 burst phases at every scale, channel and rate. The 18-bit word at 3.25
bits saturated none, but the largest burst block came to 0.91 (5G) and 0.90
(2.5G) of full scale on the 100 m channel and to 0.999 and 0.998 on the 10 m
channel at the worst places of the level in its octave, so a tone of this
kind on a short cable has almost no headroom left.

Where ``s_peak`` sets the shift the block before may leave at up to half the
word, and the fine output of the output IFFT comes closer to its 16-bit range.
Over 400 blocks of the resolution case on both channels and rates, the largest
fine output was 21,450 of 32,767 with the level left out, so that ``s_peak``
sets every shift, and 21,062 with the level, at the first block after reset.
The long runs of ``--fine-rates 524288`` are given in the transform unit note
(Arithmetic). A saturated fine point would put its excess into one sample of
``r``.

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
adds no latency.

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
into ``dv/tests/cases/canceller/``. Across the canceller scenarios the
output exponents range from -7 to 8, and the outputs of every scenario reach
both ends of the saturation, +-(2^17 - 32), which the generator requires. In
the filter bank vectors the level raises 44 of the 56 output shifts above
``s_peak``, which ``model_bank`` requires to be
more than none, and ``model_bank`` also checks the level arithmetic on a short
sequence worked by hand.

``canceller_resolution`` loads the 100 m reference channel's own echo and NEXT
responses as coefficients and passes 120 blocks of random DAC codes through the
bit-true TX FFT of the reference model, the filter bank model and the fine
output IFFT (merge and output from the transform note, core from the reference
model). It compares the estimate with the linear convolution of the codes with
the taps that the coefficients hold, after 12 blocks of settling. The
figures below are those of the test on 6ff5530.

======== ================= ============== ========= ===============================
Rate     Output exponent   Estimate rms   Error rms Ceiling per pair
======== ================= ============== ========= ===============================
5G       -1                250.9 LSB      0.232 LSB 60.7, 60.7, 60.7, 60.6 dB
2.5G     -1                209.3 LSB      0.219 LSB 59.6, 59.6, 59.6, 59.5 dB
======== ================= ============== ========= ===============================

No output component saturated in these runs. The remaining error comes mostly
from the 14-bit stored TX spectra.

The stored spectrum drops one bit of the transform word, not two. The TX FFT has
the fixed exponent 1, so its word has room for a block of equal full-scale
codes, while random codes give components of about 2,400 DAC LSB rms against a
stored limit of 32,764. Dropping two bits lowers the ceiling above to about
57.7 dB. A TX block that saturates the stored word (a long run of one level)
disturbs the estimate and the gradient only while it is in the delay line.

Synthesis
---------

The unit's figures in ``make synth`` are given in the README (Synthesis by
unit). The 18-bit output word was measured when it was built, on df3142f,
with the synthesis step of ``make pnr-fbank`` alone (the unit synthesized on
its own, ``THREADS=2``, without the layout).

=============== =========== ============== ================
Output word     Registers   Area (um^2)    Setup slack (ps)
=============== =========== ============== ================
18 bits         19,726      36,718.1       170.2
=============== =========== ============== ================

Not built
---------

* Nothing for 2.5G beyond the active set. The unit takes a 2.5G sweep as 64
  consecutive slots in a 128-cycle block, which the update bench runs
  (``canceller_2g5_s1``).
* Capture and restore use the update's merge and tap paths, not the bank's.
