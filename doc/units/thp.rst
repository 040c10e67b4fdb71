THP precoder
============

``abt_thp`` holds four identical 24-tap Tomlinson-Harashima precoders, one per
pair, with one control block for all four. Each precoder is a direct-form
feedback filter whose sum is split by how recent the fed-back symbol is, so
only the first tap sits in a one-symbol loop. Every pipeline register advances
in cycles with ``timebase_i.sym_en``, so the same logic serves 5G and 2.5G.

Arithmetic
----------

For symbol ``n`` of a pair, with PCS code ``c`` (level ``x = 2c - 15``), taps
``b_k`` (``shadow_i[pair][k-1]`` once swapped in) and past DAC codes
``v_(n-k)``:

* ``P = sum_(k=1..24) b_k * v_(n-k)`` is exact, in units of 2^-15 (``b_k`` as
  an integer in units of 2^-10, ``v`` as an integer in units of 2^-5).
* The feedback is rounded half up to the DAC LSB:
  ``F = floor((P + 512) / 1024)``, in units of 1/32.
* While precoding, ``v_n = wrap10(32 * x - F)``, where ``wrap10`` keeps the low
  10 bits as a two's-complement number. The sign bit weighs -16, so ``v_n`` is
  always in [-16, 16) and a sum of exactly +16 gives -16.
* In bypass, ``v_n = 32 * x``.

The feedback uses the codes that the precoder computed, bypass codes included,
and not the zeros that ``v_o`` carries while ``ctl_i.tx_silent`` is high. After
reset the history and the active taps are zero.

The hardware keeps every partial sum modulo 2^20 in units of 2^-15 (one period
of the wrap), so each product is a 14 x 10 multiply truncated to 20 bits. The
rounding above is implemented by adding 511 to ``32768 * x - P`` and taking bits
19 to 10 of the result, which gives the same codes.

Pipeline
--------

The level taken in slot ``s`` passes five registered stages. The look-ahead
groups need ``v_(s-4)`` and older, which is in the output register two slots
before the loop stage runs.

====== ======== ==================================================================
Slot   Stage    Work
====== ======== ==================================================================
s      input    level and precode flag registered
s+1    select   swap decision, far taps loaded from the shadow on a swap
s+2    groups   taps 4 to 24 as three registered sums of seven products
s+3    near     the three group sums and tap 3
s+4    rest     level, rounding constant and tap 2
s+5    loop     tap 1 product added, wrap by truncation, bypass mux
s+6    output   ``v_o`` holds the code in the cycle with ``sym_en``
====== ======== ==================================================================

The loop stage is one 14 x 10 product and one add, both in one carry-save tree,
closing in one cycle at 5G. Tap 1 is stored negated (15 bits) so the loop adds
only.

The latency from ``level_i`` to ``v_o`` is six symbol slots: 6 cycles at 5G and
12 cycles at 2.5G. The level taken in block cycle 0 is on ``v_o`` in block cycle
6 at 5G and 12 at 2.5G. ``v_valid_o`` equals ``sym_en``, and ``v_o`` is stable
from the cycle after one ``sym_en`` to the end of the next.

Coefficient swap
----------------

The shadow in the registers is the armed set, so the precoder keeps only the
active taps.

* A ``commit_i`` pulse in cycle ``t`` arms the shadow from cycle ``t+1``. A
  commit while ``armed_o`` is high has no effect.
* ``ctl_i.thp_disarm`` in cycle ``t`` withdraws the armed set from cycle
  ``t+1``. It wins over a commit in the same cycle.
* The swap symbol is the first symbol ``s`` whose level is taken while the set
  is armed, whose precode flag is high, and which is either the first precoded
  symbol (the flag of ``s-1`` was low) or the first symbol of a block. No
  disarm may be present in that cycle.
* The flag is registered on entry with the level, so the decision is made in
  slot ``s+1`` from the registered flag and ``ready_q``, which holds the rest
  of the condition (armed, no disarm, first precoded symbol or block start)
  as it stood in slot ``s``. The epoch of slot ``s`` is kept in the same way.
  Every port therefore behaves as if the decision were made in slot ``s``, and
  ``armed_o`` stays high while the decision is pending.
* All 96 taps are in force from symbol ``s`` on, in every stage. Each stage
  loads its taps in the slot before it first works on ``s`` (far taps in slot
  ``s+1``, tap 3 in ``s+2``, tap 2 in ``s+3``, tap 1 in ``s+4``).
* Once the swap symbol has been taken the swap always completes. A later
  disarm has no effect on it.
* ``armed_o`` stays high until the swap symbol reaches ``v_o``. In that cycle
  ``armed_o`` falls, ``swap_o`` is high for one cycle and ``swap_epoch_o``
  changes to ``timebase_i.epoch`` of the cycle in which the swap symbol was
  taken.

The registers must not change ``shadow_i`` at the end of any cycle in which
``armed_o`` is high. The precoder checks this with an assertion, because a
change during the staged load would mix two sets.

``precoding_o`` is the precode flag of the symbol on ``v_o``. While
``ctl_i.tx_silent`` is high, ``v_o`` is zero in every cycle and the precoder
runs on underneath.

Ports
-----

================== ===== ============================================================
Port               Dir   Function
================== ===== ============================================================
``timebase_i``     in    ``sym_en``, ``blk_start`` and ``epoch`` are used
``ctl_i``          in    ``tx_silent`` and ``thp_disarm`` are used
``level_i``        in    PCS codes of the four pairs, taken in cycles with ``sym_en``
``precode_i``      in    precode flag, taken and registered with ``level_i``
``shadow_i``       in    armed coefficient set, s3.10, ``[pair][k-1]`` is ``b_k``
``commit_i``       in    one-cycle arm request
``v_o``            out   DAC codes, s4.5
``v_valid_o``      out   equal to ``sym_en``
``armed_o``        out   a set is armed or its swap is in flight
``precoding_o``    out   the code on ``v_o`` was precoded
``swap_o``         out   one-cycle pulse when the swap symbol reaches ``v_o``
``swap_epoch_o``   out   block epoch of the last swap symbol
================== ===== ============================================================

Cost
----

The unit has 96 multipliers (24 per pair), about 2,700 flip-flops, and the
look-ahead groups are its longest paths. Synthesis of the unit alone at the
slow corner meets 2.5 ns by its layout estimate.

Verification
------------

The testbench in ``dv/unit/thp`` drives the time base itself and checks every
code on ``v_o`` against a symbol-level model in the bench that uses wide integer
arithmetic and the rules above. A receiver in the bench passes the observed
codes through the channel ``1 + B(z)`` of the set in force for each symbol,
wraps the result into [-16, 16) and slices it. Every precoded symbol must come
back as the code that was sent.

The sequence runs at 5G, 2.5G and 5G again, with:

* random full-range and decaying coefficient sets, committed at random cycles,
  and random shadow writes that land only after a cycle with ``armed_o`` low,
* commits at every cycle offset from -3 to +3 around a block start, and from -3
  to +2 around the first precoded symbol (both ``sym_en`` phases at 2.5G),
* first precoded sums placed exactly on +16 and -16 by an engineered set, and
  integer-valued sets with levels chosen to land on +16 or -16,
* disarm before a swap, in the cycle of the swap decision and in the cycle
  after it, and a second commit while armed,
* ``tx_silent`` periods, repeated bypass and precode switches, random levels and
  flags between symbol enables, and reset in mid-traffic followed by a commit in
  the first cycle after reset.

The bench fails if any of these cases was not reached. Seeds 1, 2 and 3
(``thp_s1`` to ``thp_s3``) passed in ``make test`` of ad71271. On 0d31062 each
seed ran about 125,000 codes and 27,000 round trips, and eight one-line faults
of the swap staging, disarm, arming, rounding and level alignment were each
caught by seed 1.
