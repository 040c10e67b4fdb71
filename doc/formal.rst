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
on a failed, undecided, errored or timed-out proof. Each proof has 300 s unless
it sets a limit of its own (1,800 s for ``snap_capture_crc`` and
``snap_capture_meet``, which CI runs beside the coverage builds), which the runner
extends by 30 s for the prover to stop, and ``FORMAL_JOBS`` proofs (4 by
default) run at a time. CI runs the target.

The prover does not read the units' own concurrent assertions, because its
front end does not take them, so the proofs define ``SYNTHESIS``. Those
assertions run in simulation.

The k-induction proofs use Bitwuzla, except ``thp_algebra``, which uses Yices.
Bitwuzla, as the prover drives it, did not decide the reordering of the grouped
sum within three minutes, and Yices decides the whole proof in about ten
seconds.

Proofs
------

Every proof below passes. A proof of k-induction passes only if both its base
case and its induction step pass, and it then holds in every reachable state,
without a bound.

====================== ====== =============================================================== ============
Proof                  Unit   Property                                                        Method
====================== ====== =============================================================== ============
``thp_swap``           THP    All 96 taps switch for the same symbol, and no shadow change    k-induction
                              reaches a stage before the swap symbol                          (depth 8)
``thp_bypass``         THP    A bypassed symbol leaves as exactly ``32 * x``, and             k-induction
                              ``v_o`` is zero while ``tx_silent`` is high                     (depth 8)
``thp_algebra``        THP    The unit's grouped sum is the plain sum, its form of the code   k-induction
                              equals ``wrap(32 * x - round(P))`` for every sum, and a         (depth 1)
                              receiver with the same sum slices the code back to the sent
                              level
``thp_model``          THP    Every pipeline sum and every code sent are the grouped sums     k-induction
                              of the note over the taps in force and the codes sent, and the  (depth 2)
                              taps and history hold the set in force and the codes sent
``snap_verify``        Snap   A verify pass only passes when the header and every needed      k-induction
                              record were read whole with their CRC, id and epoch correct,    (depth 4)
                              and it refuses otherwise
``snap_load``          Snap   No restore stream, restore job, direct load or ``pass_o``       k-induction
                              without a verify pass that no abort met                         (depth 4)
``snap_owner``         Snap   Capture never runs beside verify or load, and capture and       PDR
                              restore never start together
``snap_capture``       Snap   Capture writes one set of one boundary, clears the mark         k-induction
                              first, writes the mark last and only over a whole set, writes   (depth 2)
                              nothing after an abort, and writes the record of every stream
                              it took whole, with both streams interleaved
``snap_capture_crc``   Snap   Each record's stored CRC equals the CRC of its rows as          k-induction
                              written, and the header's that of the header row, with both     (depth 2)
                              streams interleaved
``snap_capture_meet``  Snap   The capture environment reaches a cycle in which both streams   cover
                              run and every kept point of both was taken                      (depth 70)
====================== ====== =============================================================== ============

``snap_capture_meet`` is a reachability check, not a proof. It passes when the
prover reaches the state within its depth, and fails otherwise.

``make formal`` passed all ten (nine proofs and the cover) in the CI run of
ad71271 (README, CI time). ``make formal FORMAL_JOBS=2`` of 9c2b281, before
the precoder's registered input stage and the matching change of its
checker, passed all ten in about 14 min of wall time, with two at a time on a
shared 8-core machine whose load average was about 38. The times below are
each one's own, from that run.

The restore load's schedule weighs on ``snap_verify`` although that proof does
not look at the load, because its script keeps the whole store. The 2.5G
schedule keeps a mask of the groups left per stream and does not search the
lane tables for each stream's next group, because with the search the proof
took 560 s at that load, beyond its 300 s.

====================== ======
Proof                  Time
====================== ======
``thp_swap``           107 s
``thp_bypass``         18 s
``thp_algebra``        12 s
``thp_model``          212 s
``snap_verify``        185 s
``snap_load``          170 s
``snap_owner``         84 s
``snap_capture``       129 s
``snap_capture_crc``   544 s
``snap_capture_meet``  355 s
====================== ======

THP precoder
------------

The harness (``formal/thp/abt_thp_fv.sv``) leaves every input free: the symbol
enable, block start and epoch, the levels, the precode flag, commit, disarm,
``tx_silent`` and all 96 coefficients. A trace starts in reset and may reset
again at any cycle. The only constraint is the rule of the registers, that the
shadow does not change at the end of a cycle with ``armed_o`` high.

The checker (``formal/thp/abt_thp_props.sv``) keeps its own copy of the swap
rules from the unit's note: the armed flag, the swap decision, the armed set and
the set in force. It follows each symbol through the five stage registers,
from the input register to that of the loop stage, with its level, flag, swap
mark and its own copy of the coefficient set. The swap proof compares
the taps each stage holds with the set in force for the symbol that stage works
on (far taps in the group stage, tap 3 in the near stage, tap 2 in the rest
stage, tap 1 in the loop stage), and also checks ``armed_o``, ``swap_o`` and
``swap_epoch_o``. To make induction close, the checker also asserts that the
unit's armed flag, swap stage flags, pending epoch and level pipeline agree with
its own. The unit decides the swap one slot after the checker, from its input
register, so its armed flag may fall one slot later.

Range, model and link
~~~~~~~~~~~~~~~~~~~~~

Every 10-bit code lies in [-16, 16) by its format, so a range check on the code
alone could not fail, and we do not count one. What can fail is which value in
that range the unit sends. The argument has these steps:

#. ``thp_model`` proves that the taps of each stage hold the set in force for
   the symbol in that stage, that the unit's history holds the codes sent, and
   that the levels and flags follow their symbols.
#. In the same proof, the checker forms the look-ahead group sums, the near sum
   (tap 3 and the three groups), the rest (level, rounding constant, near sum and
   tap 2) and the code (rest plus the negated tap-1 product, top 10 bits) stage by
   stage, as the unit's note groups them, and every register of the unit equals
   the checker's. Each product takes its tap and code from the unit's registers
   that step 1 ties to the set in force and the codes sent.
#. ``thp_algebra`` proves, for any 23 products, that the rest in the unit's
   grouping (level and rounding constant, less tap 3 and the three groups, less
   tap 2) equals the rest over the plain ``sum_(k=2..24) b_k * v_(n-k)``.
#. ``thp_algebra`` also proves, for every tap, code, product and rest sum, that
   the negated coefficient gives the negated product, that ``split(x, -p, R)``
   equals ``wrap(32 * x - round(p + R))``, and that a receiver that adds the same
   sum ``S`` to the code, wraps into [-16, 16) and slices returns ``x``.

Each step is machine-checked, and joined by hand they give the two properties
of the requirements: the code is the wrap into [-16, 16) of
``32 * x - round(P)``, and a back-to-back receiver with the matching taps
returns exactly the sent symbol.

``thp_model`` uses the harness of the other THP proofs, with free symbol
enables, resets and coefficients of all four pairs.

The products in step 2 use the unit's own tap and history registers. The prover
otherwise meets two copies of a 14 x 10 product whose operands are only proved
equal, and it did not decide that for one look-ahead group within two minutes,
even with the package reduced to 5-bit coefficients, 6-bit codes and 10 taps.
With the operands shared, the induction step decides in one to two minutes.
Step 1 ties those registers to the checker's own record of sets and codes.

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

The capture checker (``formal/snap/abt_snap_cap_props.sv``) states the
properties at the store's ports and the write port of its RAM, so they do not
depend on the capture engine's pipeline. It also takes the window's write
strobe, to tell window writes from capture writes. A capture starts on
``capture_i`` with no abort and no engine busy, and ends with ``done_o`` or an
abort. A start in the cycle of the previous capture's ``done_o`` begins a new
capture. The checker keeps the epoch and modes of that cycle and the records
written since.

* The first capture write is the header without the mark, and there is one.
* Every record row written is of a record in the needed set, its rows come in
  order 0 to 3 with none of another record between them, row 0 carries the
  record id, rows 1 and 2 carry the boundary's epoch, and a pair record has no
  exponent and no row shifts.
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
* The record of every capture stream whose 32 kept points were all taken is
  written whole, its row 3 exactly 7 cycles after the stream's last cycle,
  unless it was already written in this capture or the capture ended or was
  aborted in between (``capture_record_a``). A point is taken when it names a
  job of the running capture, with the epoch of a block since the boundary,
  and comes after the pair records. This holds for both streams and so for both
  record buffers.

A whole capture takes thousands of cycles, so both capture proofs are
inductive. Their environment, in the checker under ``SNAP_FV_CAPTURE``, adds
what the rest of the chip guarantees:

* no restore starts (verify and load only read the RAM, and their ownership has
  its own proof),
* capture results come as the transform unit sends them (below),
* a result names a job of the running capture (either capture stream), with the
  epoch of a block since the boundary,
* no result arrives while the capture clears the header, settles or writes its
  pair records (the unit asserts this as ``records_after_pair_records``).

Each capture stream lasts 64 cycles and keeps a point in every second cycle,
with ``idx`` the bit reverse of the cycle (0, 16, 8, ... 31) and one tag, and
nothing in the cycles between, where the transform unit drops the points from
32 up. The first stream (constraint IFFT path) starts in any cycle in which it
is not running and no kept point of the second is due. The second (constraint
FFT path) may start only 7 cycles after a first, as the update sends it, so
the kept points of the two alternate. A first stream that starts while a
second runs starts in one of the second's empty cycles, so its kept points
fall in the second's empty cycles as well.
Two streams in flight name different lanes, because each is the transform of
its own job and a capture issues each lane once. These rules are one
expression of the checker, ``shape_ok``, which the proofs assume and
simulation asserts (``capture_stream_a``). The job and epoch rules are not
asserted in simulation, because the unit testbench sends results of aborted
captures on purpose.

``snap_capture_meet`` checks that the environment lets the streams meet: from
reset it reaches a cycle of the capture in which both streams are running and
every kept point of both so far was taken. Bounded model checking reaches it
first at step 67 after reset (depth 70). No shorter trace exists, because no
point may come before the header clear, the 16 settle cycles and the four pair
records are done, and the second stream starts 7 cycles after its first.

The invariants that make the induction close tie the checker to the capture
engine: its state, pair and step, the latched epoch and modes, the received
set against the records written, the shift choice, drain and flush stages
against the record being written, the job lanes and the highest lane issued,
and the blocks since the boundary. For the streams they state that the first
fills record buffer 0 and the second buffer 1, with the buffer's lane and fill
flag, that the point pipeline holds the last kept point of the stream that
sent it, and that each stream's drain follows its last cycle: the shift choice
one cycle after, rows 0 to 3 read in the next four (rows 0 and 1 written as
they are read), rows 2 and 3 written in the two after. They also keep the verify and load engines idle, no stream
running while the capture settles or writes its pair records, and the second
stream 7 cycles behind its first.

``snap_capture`` proves every property except the CRC, with the CRC circuit
replaced by a free value (``formal/snap/abt_snap_crc_fv.sv``), which the
control of a capture does not depend on.

``snap_capture_crc`` uses the real CRC circuit. It takes the invariants of
``snap_capture`` as given, which is sound because the free CRC allows every
behaviour of this proof, and adds those of the CRC: in the pair-record passes,
the fetched payload is the row of the live state and the running CRC is the CRC
of the rows before it, and in a canceller record, the running CRC follows the
rows written and the holding registers of rows 2 and 3. It needs the live FFE,
AGC and DC state held while the capture runs, as the sequencer holds it.
Without that rule the prover finds a pair record whose CRC differs from its
rows, because the CRC pass and the write pass read the live state at different
times.

Findings
--------

* The capture engine takes only results whose lane and epoch belong to a job
  of the running capture (snapshot store note, Capture). The capture proofs
  assume results of jobs of the running capture only, so the stale result of
  an aborted capture is checked in simulation only (``snap_*`` tests), and the
  unit asserts that a taken result names an active lane
  (``capture_only_active``).
* A capture requested in the cycle of the previous capture's ``done_o`` is
  accepted, and the engine's CRC select flop gives the start priority over
  ``done_o``. With ``done_o`` first, the CRC circuit would follow the verify
  engine for that whole capture, every stored CRC would be wrong and the
  restore would refuse the set. The proof covers that cycle without an
  assumption.
* The verify engine reads partition 0 of every pair even when no echo
  partition is active. An echo partition count of 0 or above 8 is outside the
  documented range, and the registers should keep it there.

Simulation
----------

The checkers are bound into the unit testbenches by the file lists in
``formal/thp`` and ``formal/snap``. The tests ``thp_props_s1``,
``thp_props_s2``, ``snap_props_5g_s1`` and ``snap_props_random_s4`` run every
simulation property and pass in the simulator and under Verilator. The
capture checker's stream tracking is compiled there too, for the stream shape
(``capture_stream_a``) and the record property (``capture_record_a``), and
under Verilator both benches reach its cover points of two streams meeting
(``capture_streams_meet_c``) and of a second stream's record written
(``capture_second_record_c``). The job rules of the environment and the
invariants are compiled for the proofs only.

The proofs were checked against planted faults on copies of the RTL. With tap 3
multiplied by the code one symbol too old, ``thp_model`` fails its induction
step. With a pair record written with the next epoch, and with the abort
ignored by the capture engine, ``snap_capture`` fails its induction step. With
row 2 of a canceller record held one row early, ``snap_capture_crc`` fails its
induction step. With the drain taking the lane of buffer 0 for the record of
either buffer, ``snap_capture`` fails its induction step and
``snap_props_5g_s1`` fails ``capture_record_a``. With the second stream sent 9
cycles after the first in a copy of the testbench, ``snap_props_5g_s1`` fails
``capture_stream_a``. The base cases of these proofs are too short to reach the
faults, so the failures are of the induction step alone.
