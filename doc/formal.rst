Formal proofs
=============

We prove the properties that simulation is least likely to reach with
SymbiYosys, reading the RTL through Yosys's SystemVerilog front end. That front
end only takes immediate assertions and a clocked ``assert property`` of one
expression, so every property is written as a checker module with helper logic
(a reference model of the state that the property talks about) and a plain
Boolean check on it. The same checker module carries the property as concurrent
SVA for simulation, and it is bound into the unit, so the proof and the
testbench check the same statement.

Every proof is run by ``make formal``, which prints one line per proof and fails
on a failed, undecided, errored or timed-out proof. Each proof has 240 s, and
``thp_model`` sets its own limit of 150 s. The whole target takes about three
and a half minutes with two proofs in parallel, most of it the time limit of
``thp_model``.

Proofs
------

=============== ====== ============================================================= ============ =====================
Proof           Unit   Property                                                      Method       Result
=============== ====== ============================================================= ============ =====================
``thp_swap``    THP    All 96 taps switch for the same symbol, and no shadow change  k-induction  proved, unbounded
                       reaches a stage before the swap symbol                        (depth 8)
``thp_bypass``  THP    A bypassed symbol leaves as exactly ``32 * x``, and           k-induction  proved, unbounded
                       ``v_o`` is zero while ``tx_silent`` is high                   (depth 8)
``thp_model``   THP    Each code of pair 0 equals ``wrap(32 * x - round(P))`` over   BMC          times out, see below
                       the codes sent, for every coefficient set                     (depth 40)
``snap_verify`` Snap   A verify pass only passes when the header and every needed    k-induction  proved, unbounded
                       record were read whole with their CRC, id and epoch correct,  (depth 4)
                       and it refuses otherwise
``snap_load``   Snap   No restore stream, restore job, direct load or ``pass_o``     k-induction  proved, unbounded
                       without a verify pass that no abort met                       (depth 4)
``snap_owner``  Snap   Capture never runs beside verify or load, and capture and     PDR          fails, see below
                       restore never start together
=============== ====== ============================================================= ============ =====================

The results above are from the RTL of this landing. A proof of k-induction
passes only if both its base case and its induction step pass.

THP precoder
------------

The harness (``formal/thp/abt_thp_fv.sv``) leaves every input free: the symbol
enable, block start and epoch, the levels, the precode flag, commit, disarm,
``tx_silent`` and all 96 coefficients. A trace starts in reset and may reset
again at any cycle. The only constraint is the rule of the registers, that the
shadow does not change at the end of a cycle with ``armed_o`` high.

The checker (``formal/thp/abt_thp_props.sv``) keeps its own copy of the swap
rules from the unit's note: the armed flag, the swap decision, the armed set and
the set in force. It follows each symbol through the five stages with its level,
flag and swap mark. The swap proof compares the taps each stage holds with the
set in force for the symbol that stage works on (far taps in the group stage,
tap 3 in the near stage, tap 2 in the rest stage, tap 1 in the loop stage), and
also checks ``armed_o``, ``swap_o`` and ``swap_epoch_o``. To make induction
close, the checker also asserts that the unit's armed flag, swap stage flags,
pending epoch and level pipeline agree with its own.

We do not state the output range [-16, 16) as a separate property, because every
10-bit code is in that range and the check could not fail. The property that
matters is that each code equals ``wrap(32 * x - round(P))`` over the codes sent.
The checker computes it for every symbol (``expected_a`` and ``model_a``), and
it runs in simulation on every code of the THP testbench. ``thp_model`` states
it as a bounded proof on pair 0 (the other pairs have zero taps), with a depth
of 40 cycles so that a swap and a full history of 24 codes fit. It does not
finish in its 150 s. The solver has to show the pipelined sum and the
reference sum equal through their multipliers, and even with a single free tap
it did not get past step 9 in two minutes. The property is therefore only
checked in simulation for now.

Snapshot store
--------------

The harness (``formal/snap/abt_snap_fv.sv``) drives a time base at one rate,
leaves the requests, abort, window, capture stream and live state free, and
keeps the programmed echo partition count in its documented range of 1 to 8.
The RAM wrapper is replaced by ``formal/snap/abt_ram_1p_fv.sv``. In these proofs
every read returns any value, which covers every stored snapshot and every
corruption of it.

``snap_verify`` checks the verify pass against an independent check of each row
it reads. The checker takes the request's rate, role and partition count,
derives the needed record set and count from the unit's note, and checks the
header mark, modes, count and CRC, each record's id, epoch and CRC, that the
rows of a record come in order and that the header comes first. It uses its own
instance of the CRC circuit, whose function the unit's testbench checks against
the CRC-16/CCITT-FALSE check value. The invariants that make the induction
close tie the checker to the verify engine (its state, read position, running
CRC, stored CRC and error flag). This proof starts no capture, so it does not
depend on ``snap_owner``.

``snap_load`` ties the load engine to a grant that a verify pass sets and an
abort or the end of the load clears. Its invariants name the load engine's
state, group flag, emission flag, point counter and load cycle, so they follow
the timing of the load engine and must be updated with it.

The proofs were checked for vacuity by hand on copies of the RTL. With the epoch
check of row 1 removed from the verify engine, ``snap_verify`` no longer
proves. With tap 2 loaded one stage late, ``thp_swap`` fails in its base case at
step 6. With the load engine started by a stray data bit, ``snap_load`` fails.

The prover does not read the units' own concurrent assertions, because its
front end does not take them, so the proofs define ``SYNTHESIS``. Those
assertions run in simulation.

Findings
--------

* ``snap_owner`` fails in one step: with ``capture_i`` and ``restore_i`` high in
  the same cycle, both ``capture_go`` and ``restore_go`` rise and capture and
  verify run together on one CRC circuit and one RAM port. The unit's note does
  not say which wins or that the sequencer must never do this. With that
  combination excluded by an assumption, the same property proves by PDR in
  about 20 s, which was run but is not part of ``make formal``.
* The verify engine reads partition 0 of every pair even when no echo
  partition is active. An echo partition count of 0 or above 8 is outside the
  documented range, and the registers should keep it there.

Simulation
----------

The checkers are bound into the unit testbenches by the file lists in
``formal/thp`` and ``formal/snap``. The tests ``thp_props_s1``,
``thp_props_s2``, ``snap_props_5g_s1`` and ``snap_props_random_s4`` pass. We
checked that the bound checkers are live: with the bypass code of the THP
checker off by one LSB, ``bypass_a`` and ``expected_a`` fail on every pair, and
with tap 2 loaded one stage late in the THP, ``tap2_a``, ``model_a`` and
``expected_a`` fail.
