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
on a failed, undecided, errored or timed-out proof. Each proof has 240 s unless
it sets a limit of its own (``thp_model`` 200 s, ``snap_capture`` 420 s,
``snap_capture_crc`` 240 s), which the runner extends by 30 s for the prover to
stop. Two proofs run at a time. The whole target took 7 min 24 s of wall time,
with two proofs failing at their limits.

The prover does not read the units' own concurrent assertions, because its
front end does not take them, so the proofs define ``SYNTHESIS``. Those
assertions run in simulation.

Proofs
------

====================== ====== =============================================================== ============ =====================
Proof                  Unit   Property                                                        Method       Result
====================== ====== =============================================================== ============ =====================
``thp_swap``           THP    All 96 taps switch for the same symbol, and no shadow change    k-induction  proved, unbounded
                              reaches a stage before the swap symbol                          (depth 8)
``thp_bypass``         THP    A bypassed symbol leaves as exactly ``32 * x``, and             k-induction  proved, unbounded
                              ``v_o`` is zero while ``tx_silent`` is high                     (depth 8)
``thp_algebra``        THP    The unit's form of the code equals ``wrap(32 * x - round(P))``  k-induction  proved, every value
                              for every sum, and a receiver with the same sum slices the      (depth 1)
                              code back to the sent level
``thp_model``          THP    Each code of pair 0 equals the unit's form of the code over     k-induction  undecided, fails
                              the codes sent, for every coefficient set                       (depth 2)
``snap_verify``        Snap   A verify pass only passes when the header and every needed      k-induction  proved, unbounded
                              record were read whole with their CRC, id and epoch correct,    (depth 4)
                              and it refuses otherwise
``snap_load``          Snap   No restore stream, restore job, direct load or ``pass_o``       k-induction  proved, unbounded
                              without a verify pass that no abort met                         (depth 4)
``snap_owner``         Snap   Capture never runs beside verify or load, and capture and       PDR          proved, unbounded
                              restore never start together
``snap_capture``       Snap   Capture writes one set of one boundary, clears the mark         BMC          no failure within
                              first, writes the mark last, and writes nothing after an        (depth 80)   the bound
                              abort
``snap_capture_crc``   Snap   Each record's stored CRC equals the CRC of its rows as          BMC          undecided, fails
                              written                                                         (depth 40)
====================== ====== =============================================================== ============ =====================

The results above are from the RTL of this landing and were measured with
``make formal``. A proof of k-induction passes only if both its base case and
its induction step pass.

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
flag, swap mark and its own copy of the coefficient set. The swap proof compares
the taps each stage holds with the set in force for the symbol that stage works
on (far taps in the group stage, tap 3 in the near stage, tap 2 in the rest
stage, tap 1 in the loop stage), and also checks ``armed_o``, ``swap_o`` and
``swap_epoch_o``. To make induction close, the checker also asserts that the
unit's armed flag, swap stage flags, pending epoch and level pipeline agree with
its own.

Range, model and link
~~~~~~~~~~~~~~~~~~~~~

Every 10-bit code lies in [-16, 16) by its format, so a range check on the code
alone could not fail, and we do not count one. What can fail is which value in
that range the unit sends. The checker states it in three steps:

#. ``thp_model``: each precoded code equals ``split(x, -b_1 * v_(n-1), R)``,
   the top 10 bits of ``32768 * x + 511 - R`` plus the tap-1 term with the
   coefficient negated, where ``R`` is the sum of taps 2 to 24 over the codes
   sent. This is the unit's own form from its note, computed here from the
   checker's sets and codes.
#. ``thp_algebra``: for every tap, code, product and rest sum, the negated
   coefficient gives the negated product, ``split(x, -p, R)`` equals
   ``wrap(32 * x - round(p + R))``, and a receiver that adds the same sum ``S``
   to the code, wraps into [-16, 16) and slices returns ``x``.
#. Together they give the two properties of the requirements: the code is the
   wrap into [-16, 16) of ``32 * x - round(P)``, and a back-to-back receiver with
   the matching taps returns exactly the sent symbol.

``thp_algebra`` takes its free operands from the harness's shadow input, which
is the only free value the harness offers at every width.

``thp_model`` is written for induction. Besides the swap invariants it asserts
that the unit's code history equals the checker's, that each look-ahead group,
the near sum and the rest register hold the sum of their taps over the codes
sent for the symbol in their stage, and that the checker's rest sums have the
form above. All of these also run as assertions in simulation and hold there.
The proof does not decide. With 200 s its induction step is still open, and so
it fails ``make formal``. We tried, each without a decision after five minutes:
a symbol in every cycle with a reset only at the start, the induction step
without the reset, one pair of checkers, one look-ahead group, and, as an
experiment outside the repository, 4-bit coefficients. The earlier bounded
form of the model (depth 40) did not get past step 9 in two minutes. The cause
is not found. The model and link properties are therefore checked in simulation
(``model_a``, ``split_form_a``, ``link_a``) and their arithmetic is proved by
``thp_algebra``, but the pipeline step is not proved.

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
CRC, stored CRC and error flag). This proof starts no capture.

``snap_load`` ties the load engine to a grant that a verify pass sets and an
abort or the end of the load clears. Its invariants name the load engine's
state, group flag, emission flag, point counter and load cycle, so they follow
the timing of the load engine and must be updated with it.

``snap_owner`` assumes that ``capture_i`` and ``restore_i`` are never high in
the same cycle. The sequencer asserts this (``snap_request_onehot``) and so does
the store (``one_request_at_a_time``). Without the assumption the property
fails in one step, because both requests would start together, and the unit's
note does not say which wins.

Capture
~~~~~~~

The capture checker (``formal/snap/abt_snap_cap_props.sv``) sees only the
store's ports and the write port of its RAM, so it does not depend on the
capture engine's pipeline. It also takes the window's write strobe, to tell
window writes from capture writes. A capture starts on ``capture_i`` with no
abort and no engine busy, and ends with ``done_o`` or an abort. The checker
keeps the epoch and modes of that cycle and the records written since.

* The first capture write is the header without the mark, and there is one.
* Every record row written is of a record in the needed set, its rows come in
  order 0 to 3 with none of another record between them, row 0 carries the
  record id, and rows 1 and 2 carry the boundary's epoch.
* The header with the mark is written only after every needed record was
  written whole in this capture, with the boundary's epoch and the captured
  rate, role, partition count and record count. Nothing is written after it.
* No capture write happens in a cycle after an abort. A write in the cycle of
  ``abort_i`` itself can still land.
* ``valid_o`` is low from the cycle after the start until the mark is written,
  and rises only after ``done_o`` with the mark written, or after a window
  write. ``done_o`` comes only in a capture, and the window never writes while
  an engine runs.
* Each record's stored CRC equals the CRC of its rows as written, and the
  header's CRC that of the header row (``capture_crc_a``).

For the capture proof the harness adds what the rest of the chip guarantees:
no restore starts (verify and load only read the RAM), and capture results
come as whole transforms, 64 points on consecutive cycles in bit-reversed
order with one tag, only for jobs issued in the current capture.

``snap_capture`` runs every property except the CRC, with the CRC circuit
replaced by a free value (``formal/snap/abt_snap_crc_fv.sv``), which the
control of a capture does not depend on. It is a bounded proof of depth 80. A
capture can start in cycle 1 at the earliest, and within the bound it clears
the header, writes all four pair records (the last row in cycle 58 at the
earliest), enters its canceller phase and can be aborted in any of those
cycles. The first capture job is issued at the end of a block, in cycle 63 at
the earliest, and its last point reaches the store 62 cycles later, so no
canceller record and no header with the mark is written within the bound. Those
parts are checked only by the same assertions in simulation, over whole
captures. Run unbounded by PDR, the same properties were still undecided after
six minutes.

``snap_capture_crc`` checks the CRC property with the real CRC circuit. It needs
the live FFE, AGC and DC state held while the capture runs, as the sequencer
holds it. Without that rule the prover finds a pair record whose CRC differs
from its rows, because the CRC pass and the write pass read the live state at
different times. With the rule, the bounded proof does not get past step 28,
the first row 3 of a pair record, within its 240 s, so it fails. The property
also runs in simulation (``capture_crc_a``) and passes there.

Findings
--------

* The capture engine took a result for any lane that its tag named and did
  not check the tag's epoch, so a result in flight when a capture was aborted
  would have been collected by a capture started before it arrived. It now
  takes only results whose lane and epoch belong to a job of the running
  capture (snapshot store note). The capture proof still assumes results of
  issued jobs only, so the stale case is checked in simulation only
  (``snap_*`` tests), and the unit asserts that a taken result names an active
  lane (``capture_only_active``).
* The verify engine reads partition 0 of every pair even when no echo
  partition is active. An echo partition count of 0 or above 8 is outside the
  documented range, and the registers should keep it there.

Simulation
----------

The checkers are bound into the unit testbenches by the file lists in
``formal/thp`` and ``formal/snap``. The tests ``thp_props_s1``,
``thp_props_s2``, ``snap_props_5g_s1`` and ``snap_props_random_s4`` pass in the
simulator and under Verilator. We checked that the bound checkers are live on
copies of the RTL and checkers. With the bypass code of the THP checker off by
one LSB, ``bypass_a`` and ``expected_a`` fail on every pair. With tap 2 loaded
one stage late in the THP, ``tap2_a``, ``model_a`` and ``expected_a`` fail. With
the receiver's slicer sign bit inverted, ``link_a`` fails. In the capture
engine, a pair record written with the next epoch, the mark written after the
first record, and row 2 of a canceller record held one row early make
``capture_write_a`` or ``capture_crc_a`` fail.

The proofs were checked for vacuity in the same way. With the epoch check of
row 1 removed from the verify engine, ``snap_verify`` no longer proves. With
tap 2 loaded one stage late, ``thp_swap`` fails in its base case at step 6. With
the load engine started by a stray data bit, ``snap_load`` fails. With the
rounding constant of the unit's form off by one, or the slicer's sign bit
inverted, ``thp_algebra`` fails. With a pair record written with the next
epoch, ``snap_capture`` fails at step 26, and with the abort ignored by the
capture engine it fails at step 25 on a write after the abort.
