Snapshot store
==============

``abt_snap`` keeps one snapshot of the trained link for a fast retrain. The
snapshot sits in a 256 x 204-bit RAM built from six ``fakeram7_256x34`` macros
behind the one-port wrapper ``abt_ram_1p``. Four engines share its port:
capture, verify, load and the APB window. Capture, verify and load never
overlap, and the window only gets the port while all three are idle. One CRC
circuit serves both capture and verify.

The store is driven by the sequencer (``capture_i``, ``restore_i``,
``abort_i``) and answers with ``done_o``, ``pass_o`` and ``refuse_o``, each a
one-cycle pulse. ``swept_o`` is a level from the block after the last capture
job block until ``done_o``, and tells the sequencer that the loops may adapt
again.

.. records start

Record layout
-------------

A snapshot is a header and 60 records of four rows each. Every record sits at a
fixed place, so no engine searches the RAM. Record ``id`` takes rows ``4*id``
to ``4*id+3``.

============ ========== =========================================================
Rows         Record id  Contents
============ ========== =========================================================
0 to 223     0 to 55    canceller partition, id = lane = ``pair*14 + partition``
224 to 239   56 to 59   pair record of pair ``id - 56``
240          none       header
241 to 255   none       unused
============ ========== =========================================================

Records of inactive partitions are neither written nor read. Their rows hold
whatever was there before.

Each row of a record has a 192-bit payload (bits 191:0) and a 12-bit side field
(bits 203:192). The side fields of rows 0 to 3, read in that order, form a
48-bit trailer.

=============== ======= ==========================================================
Trailer bits    Field   Meaning
=============== ======= ==========================================================
47:42           id      record id, checked against the record's place
41:37           exp     tap exponent (canceller records), zero in pair records
36              shift3  further shift of row 3, 0 or 1, zero in pair records
35:34           shift2  further shift of row 2, 0 to 3, zero in pair records
33:32           shift1  further shift of row 1, 0 to 3, zero in pair records
31:16           epoch   block epoch of the capture boundary
15:0            crc     CRC of the record
=============== ======= ==========================================================

So row 0 carries ``id``, ``exp`` and ``shift3``, row 1 ``shift2``, ``shift1``
and ``epoch[15:8]``, row 2 ``epoch[7:0]`` and ``crc[15:12]``, and row 3
``crc[11:0]``.

Canceller records
~~~~~~~~~~~~~~~~~

A canceller record holds the first 64 real time-domain taps of a partition at
12 bits. Tap ``t`` is in row ``t / 16``, bits ``12*(t mod 16) + 11`` down to
``12*(t mod 16)``, as a two's-complement number. The tap value is
``tap * 2^(exp - shift_r)`` in the units of the capture IFFT's output word at
exponent 0, where ``r = t / 16`` is the tap's row and ``shift_0`` is zero.

Pair records
~~~~~~~~~~~~

========= ============ =================================================
Row       Bits         Field
========= ============ =================================================
0         191:0        FFE taps 0 to 11, 16 bits each, tap 0 lowest
1         191:0        FFE taps 12 to 23
2         127:0        FFE taps 24 to 31, bits 191:128 zero
3         11:0         AGC gain
3         27:12        DC offset removed at the capture (``16 O + F``, s11.4)
3         43:28        long-term MSE latched at the capture boundary
3         191:44       zero
========= ============ =================================================

Header
~~~~~~

============ ============= ========================================================
Bits         Field         Meaning
============ ============= ========================================================
15:0         crc           CRC of the header row
31:16        epoch         block epoch of the capture boundary
51:32        freq          timing frequency term
57:52        count         number of records in the set (active partitions + 4)
61:58        echo_parts    ``ctl.echo_parts`` at capture
62           role          0 master, 1 slave
63           rate          0 5G, 1 2.5G
79:64        mark          ``0xA55A`` when the set is complete
203:80       zero
============ ============= ========================================================

CRC
~~~

Every record and the header carry a CRC-16 with polynomial
x^16 + x^12 + x^5 + 1 (0x1021), initial value 0xFFFF, no reflection and no
final XOR (the CRC-16/CCITT-FALSE parameters, check value 0x29B1). The message
is the record's rows in order, each from bit 203 down to bit 0, with the 16 CRC
bits taken as zero. For the header the message is its one row with bits 15:0
taken as zero.

Active partitions
-----------------

The active set follows ``rate`` and ``echo_parts`` (1 to 8). With
``n = echo_parts`` at 5G and ``n = ceil(echo_parts / 2)`` at 2.5G, partitions
0 to n-1 (echo) are active. At 5G all six NEXT partitions are active, and at
2.5G only the delay-0 ones (partitions 8, 10 and 12). The record count is
``4 * (n + 6) + 4`` at 5G and ``4 * (n + 3) + 4`` at 2.5G.


.. records end

Capture
-------

The capture engine is ``abt_snap_capture``. Its job issue and the match of
results to issued jobs sit in ``abt_snap_jobs``, one level below.

A capture starts on ``capture_i`` and takes ``ctl_i.rate``, ``role`` and
``echo_parts``, ``timebase_i.epoch`` and ``mse_lt_i`` in that cycle. The
sequencer freezes every loop from the first cycle of the capture block (the
capture boundary) until ``done_o``, and raises ``capture_i`` in the second
cycle of that block. A retrain request or a stop in the boundary cycle cancels
the capture before ``capture_i``, and because the store changes nothing before
``capture_i`` the old snapshot and ``valid_o`` stay as they were. The epoch is
the same in both cycles. A ``capture_i`` later than the second cycle of a block
is an assertion, because the first job would miss the boundary block's sweep
and the join would come too early. The steps are:

#. The header row is written with all bits zero, which clears the mark, and
   ``valid_o`` falls.
#. After 16 cycles, for in-flight updates to land, the four pair records are
   written from the live FFE taps, AGC gains and DC offsets and the latched
   MSE. The frequency term for the header is taken at the same time.
#. Capture jobs are issued on ``job_o`` for every active partition in lane
   order. The first job is set in the cycle after ``capture_i`` and holds to
   the end of the boundary block, so the sweep that starts in block cycle 55
   of the boundary block already captures. Each later job is set in the last
   cycle of a block and holds through the next block. A job names one lane
   (``capture = 1``, ``pair``, ``part``) for the constraint IFFT path and,
   from the join on, a second one (``capture_fft = 1``, ``pair_fft``,
   ``part_fft``) for the constraint FFT path. The join is the first job block
   when ``ctl_i.con_hold`` is high with ``capture_i``, and otherwise the sixth
   job block at 5G and the third at 2.5G (below).
#. Each capture IFFT result on ``cap_i`` (``tag.kind = XF_CAP_IFFT``) of a
   job of the running capture is written as the record named by its tag. A
   result counts as one of those when its lane is at or below the last lane
   issued and its tag epoch lies between the boundary block and the current
   block (the 4-bit difference to ``timebase_i.epoch`` at most the blocks
   since the boundary). Jobs go out in lane order and carry the epoch of the
   block that holds them, so a result left over from an aborted capture fails
   one of the two and is dropped. The rule assumes that a result arrives
   within 15 blocks of its job. Such a result must not arrive before the pair
   records are written, which the path latency gives at both rates.
   Points with ``idx`` 0 to 31 carry taps ``2*idx`` (``re``) and
   ``2*idx + 1`` (``im``). Points from 32 up are ignored. The record is
   normalized before it is rounded. Its shift ``s`` is the largest value up
   to 15 for which every one of its 64 words times ``2^s`` still fits in 16
   bits and the magnitude sum of those 64 words times ``2^s`` stays under
   2^19, limited so that the record exponent ``cap_i.exp + 4 - s`` is -12 or
   above (the restore takes 4 off and the FFT adds 5). Row ``r`` is then
   shifted further by ``shift_r``, the largest value up to its row limit (3
   for rows 1 and 2, 1 for row 3, 0 for row 0) for which its 16 words times
   ``2^(s + shift_r)`` still fit in 16 bits. Each word is shifted left by
   ``s + shift_r``, rounded half up to 12 bits and saturated,
   ``(x * 2^(s + shift_r) + 8) >> 4``. The transform
   unit delivers the points in bit-reversed order, so a record is collected
   whole. In the cycle after point 31 the shifts are chosen from the record's
   finished magnitude sum and the sign changes of each row, and from the next
   cycle on its rows are written in order, rows 2 and 3 once the CRC is known.
   Two records are collected at once, one per stream. The
   second stream runs 7 cycles behind the first, and its points arrive in the
   cycles between those of the first. Point 0 of a record claims the buffer
   that is not filling, and the later points follow their lane. The first
   record's rows are written before the second is complete, and the next
   record of a stream may start two cycles after its point 31. Where a stream
   brings a point in every cycle, which the transform unit never sends and the
   capture proofs do not allow, the next record's point 16 could reach the
   head of row 2 before the drain reads that row, so the first point of row 2
   is copied aside in the cycle of the shift choice.

   We normalize because the capture stream is scaled to the peak of the
   partition's spectrum. A smooth partition of a trained link (the echo tail
   or a NEXT partition) has its time-domain peak 5 to 7 bits below that, so
   without the shift its taps would keep only 5 to 7 bits.

   The sum limit protects the restore. The restore FFT keeps two fraction
   bits (transform unit note, Arithmetic), so its output can reach a 32nd of
   the magnitude sum of its input words, which are the taps shifted left by
   4. Under 2^19 the output stays below 2^14 and never saturates. Only a
   record whose magnitude sum is more than 16 times its largest word, a flat
   part of the echo tail or of a NEXT response, is shifted less than the word
   limit alone allows, by two bits at most. The row shifts change the input
   words of the restore FFT only in their finer step, so the limit holds with
   them.

   The row shifts are there because the trained responses decay inside a
   partition. With one exponent per record, the taps after the peak of the
   echo's first partition would carry the rounding step of the peak, and that
   partition sets the round trip of every pair (Round-trip loss, below). The
   five spare trailer bits allow 3 more bits for rows 1 and 2 and one for row 3.

   The magnitudes are summed as one's complements of the registered words with
   their two signs as carries, so no adder sits on the path from the transform
   unit into the store.
#. When every active record has arrived, the header is written with the mark,
   ``done_o`` pulses and ``valid_o`` rises.

If the records have not all arrived 8 blocks after the last job, the capture
ends with ``done_o`` and ``valid_o`` stays low.

The constraint FFT path is free for the second stream only once it has drained
the last forward job launched before the boundary. The update launches no
constraint and borrows no sweep for the FFE quadrants while it sees a capture
job, and the sweep of the boundary block already has one. Without a lead the
last forward job is therefore a launch in the sweep before. Its transform
starts 184 cycles after that launch and leaves the path 115 + 64 cycles later,
at least 27 cycles before the second stream of the sixth job block (5G) or the
third (2.5G) reaches the path in sweep cycle 12. The sequencer normally holds
the launches for five blocks at 5G and two at 2.5G before the boundary
(``ctl_i.con_hold``), which moves the last forward job back by the same number
of sweeps, so the second stream can join in the boundary block's own sweep.
The store trusts the bit and does not check the lead, which the sequencer
asserts. With ``n`` active partitions and the join after ``j`` job blocks
(``j = 0`` after a lead), the capture takes
``min(n, j) + ceil((n - min(n, j)) / 2)`` job blocks.

``swept_o`` rises in the first cycle of the block after the last job block.
The last capture sweep started in cycle 55 of that job block and took its
update decisions at its first slot, so a sweep that adapts again starts in
cycle 55 of the next block, after the last capture read.

===== ==== ======= ========== ============= ============= ====================================
Rate  Lead Records Job blocks Frozen        To ``done_o`` Test
===== ==== ======= ========== ============= ============= ====================================
5G    5    56      28         1,792 (28.0)  1,986 (31.0)  ``canceller_snap_lead_full_5g_s5``
2.5G  2    28      14         1,792 (14.0)  1,922 (15.0)  ``canceller_snap_lead_2g5_s6``
5G    none 56      31         1,984 (31.0)  2,171 (33.9)  ``canceller_snap_full_5g_s3``
5G    none 48      27         1,728 (27.0)  1,915 (29.9)  ``canceller_snap_5g_s1``
5G    none 28      17         1,088 (17.0)  1,275 (19.9)  ``canceller_snap_one_5g_s4``
2.5G  none 28      15         1,920 (15.0)  2,050 (16.0)  ``canceller_snap_2g5_s2``
===== ==== ======= ========== ============= ============= ====================================

Times are in cycles (blocks) from the boundary. The canceller chain bench
raises ``capture_i`` in the first cycle of the boundary block, counts to
``swept_o`` (frozen) and to ``done_o``, and checks the first against the job
blocks exactly and the second only against its limit (coefficient update
note, Whole canceller). The times to ``done_o`` are those of ``make test`` of
d1b34a5. The runs without a lead start the capture with constraints in
flight and keep the late join in test. The capture in the link is given in
the README (Measured results). The plan's 28 blocks at 5G are met by the
freeze. The store itself stays busy, and the snapshot window refuses access,
for about three more blocks, because the last records leave the transform unit
about three blocks after their sweep.

Verify
------

A restore starts on ``restore_i`` and takes ``ctl_i.rate``, ``role`` and
``echo_parts`` in that cycle. The verify pass reads one row per cycle: the
header, then the pair records, then the active canceller records in lane order.
It refuses the set if any of these fails:

* header mark, rate, role, echo partitions or record count differ from the
  request,
* header CRC,
* a record's id differs from its place,
* a record's epoch differs from the header's,
* a record's CRC.

The pass takes ``17 + 4 * active`` reads plus four cycles, 245 cycles at 5G
with all partitions, counted from ``restore_i``. The stored CRC is compared in
the cycle after the computed one is registered. A refusal is reported by
``refuse_o`` at the end of the pass, and nothing is loaded.

Load
----

After a pass, the load streams the taps to the restore FFTs, up to eight lanes
per load block. A load block starts in block cycle 60, so that the restore FFT
output (115 cycles after the stream) reaches the update in block cycle 58,
three cycles after the first TX slot of a sweep, at both rates. Cycles of the
load are counted from that start (load cycles). Group ``g`` holds lanes ``8g``
to ``8g+7``, and lane ``8g+s`` always goes on ``res_o[s]``, because the update
takes stream ``s`` only for such a lane.

The schedule depends on the rate:

* At 5G every stream takes every group in turn, so load block ``g`` streams
  group ``g`` in seven load blocks. Inactive lanes are streamed as zeros.
* At 2.5G each stream takes only its active lanes, in group order, and a stream
  with no lane left is idle. The load takes as many blocks as the busiest
  stream has lanes. With ``n`` active echo partitions per pair that is four
  load blocks for ``n`` of 1 or 2 (``echo_parts`` 1 to 4) and five for ``n``
  of 3 or 4 (``echo_parts`` 5 to 8), where the seven groups hold 16 to 28
  active lanes. The update writes zero to inactive partitions in every sweep,
  so they need no stream.

===== ============ ============ ======================================
Rate  Active lanes Load blocks  Busiest streams
===== ============ ============ ======================================
5G    28 to 56     7            every stream, one lane per group
2.5G  16 or 20     4            0, 2, 4 and 6 (4 lanes each)
2.5G  24 or 28     5            0, 2, 4 and 6 (5 lanes each)
===== ============ ============ ======================================

========================= ==========================================================
Field of ``res_o[s]``     Value
========================= ==========================================================
``valid``                 high for 32 consecutive cycles from load cycle 11
                          (block cycle 7 at 5G, 71 at 2.5G)
``idx``, ``first``,       point ``m`` 0 to 31, ``first`` at 0, ``last`` at 31
``last``
``data.re``, ``data.im``  taps ``2m`` and ``2m+1`` shifted left by 4 and then
                          right by the row's ``shift_r`` (arithmetic, exact
                          because ``shift_r`` is at most 3), zero for inactive
                          lanes
``exp``                   stored exponent minus 4, zero for inactive lanes
``tag``                   ``XF_RES_FFT``, the lane's pair and partition, job epoch
========================= ==========================================================

The transform unit appends the zero half (points 32 to 63) after ``last``.
The row shifts of a stream are read with rows 0 and 1 and take effect from
point 8, the first point of row 1.

During a load block ``job_o`` has ``restore = 1``, names the lane of stream 0
(which has a lane in every load block at both rates) and carries the epoch
that tags its streams. With the appended zero
half the transform input is busy for 64 cycles from the stream start, up to the
next block's start. The update merges each load block into the sweep that
starts in the block after the stream (see the update note). That sweep writes
its last word in block cycle 123, which at 5G lies in the second block after
the one in which the last load block ends, and at 2.5G in that block itself.
``pass_o`` pulses in the last cycle of that block, where the sequencer decides,
four cycles after the last merged word is written at both rates. The FFE taps,
AGC gains, DC offsets and frequency term are loaded in the same cycle
(``ffe_load_o``, ``conv_load_o``, ``freq_load_o``), and ``mse_ref_o`` takes the
stored MSE.

The first load block starts in the first block cycle 60 after the verify has
passed. With ``restore_i`` in block cycle 0, the verify of a full set (245
cycles at 5G, 133 at 2.5G) ends before block cycle 60 of the fourth block at
5G and of the second block at 2.5G, so the load starts there. At 5G the
verify of 40 active lanes or fewer (``echo_parts`` up to 4) ends a block
earlier, and the restore takes 767 cycles.

======================== ========== ============= ================================
Step, ``restore_i`` in   5G, 44 to  2.5G, 24 or   2.5G, 16 or 20
block cycle 0            56 lanes   28 lanes      lanes
======================== ========== ============= ================================
verify and wait          252        188           188
load blocks              448 (7)    640 (5)       512 (4)
tail to the block end    131        67            67
``restore_i`` to pass    831        895           767
======================== ========== ============= ================================

The tail runs from the end of the last load block (block cycle 59) to the end
of the block that merges it. The snapshot bench measured these figures in
``snap_5g_full_s3``, ``snap_2g5_full_s5`` and ``snap_2g5_one_s6`` (767 cycles
at 5G in ``snap_5g_s1``), and the canceller chain bench measured 831 cycles in
``canceller_snap_full_5g_s3`` and 895 in ``canceller_snap_2g5_s2``. The chain
bench fails a pass in any other cycle than this schedule gives, and the
snapshot bench a later one.

.. window start

APB window
----------

The window is a word-addressed 32-bit view of the RAM on ``win_*``. Word
address ``8r + w`` maps to row ``r``:

========= =======================================================================
Word w    Row bits
========= =======================================================================
0 to 5    ``32w + 31`` to ``32w``
6         203 to 192 in bits 11:0, bits 31:12 read zero and are ignored on write
7         reads zero, writes are ignored
========= =======================================================================

A request is taken when ``win_req_i`` is high and has been seen low since the
last one, so it may be held until ``win_ack_o``. ``win_ack_o`` pulses two
cycles after the request is taken, with ``win_rdata_o`` for a read. A write
reads the row and writes it back merged in the second cycle, because the macro
has no write mask. Any access that meets a capture, verify or load,
including one that starts in the cycle of ``capture_i`` or ``restore_i``,
answers with ``win_err_o`` and has no effect.

A write of word 2 of the header row sets ``valid_o`` to whether bits 15:0 of
the written word equal the mark. This lets software validate a set it has
written back, or invalidate the stored one.

A written canceller record is loaded without saturation when the magnitude
sum of its 64 restore FFT input words (its taps shifted left by 4 and right by
their row shift) stays under 2^19. The sum limit of the capture keeps every
captured record under it (Capture), and a written record over it can saturate
the restore FFT. A loaded record is not bit-exact. Its coefficients are the
transform of its taps within the precision of the restore FFT (transform unit
note, Precision).

Validity
--------

``valid_o`` rises when a capture completes or a window write validates the
header. It falls when a capture starts, when a capture is aborted, and in the
cycle after ``ctl_i.pipe_restart``. The sequencer raises that pulse on entry
to LISTEN or AGC, where every training starts, after the start command or a
fallback. A set belongs to the training it was captured in, because a new
training may run on another cable and exports new DFE taps to the partner's
precoder. An older set would give wrong decisions in DATA while
``pcs_rx_valid_o`` is high. The store takes a window write in one cycle and
writes the row in the next. A pipeline restart in the cycle of that row write
or later leaves the set invalid, and one in the cycle the write is taken or
earlier comes first, so the mark validates the set after it. A training starts
at the block end after the start command or the fallback, so a mark written
between the command and that block end is undone by the restart, and its
write completes without an error. Software therefore writes the mark once
``STATUS.STATE`` shows the new training. The rows themselves are left as they
are, so the records stay readable, and a window write of the mark validates
them again.
In ``top_snap_stale_*`` a retrain request 20 blocks into the DATA of a
training after a stop, or after a cable swap and its fallback, finds
``STATUS.SNAP_VALID`` low and falls back without RESTORE.


.. window end

Abort
-----

``abort_i`` stops any engine at once. An aborted capture leaves ``valid_o`` low
and the mark cleared, and a point that arrives in the cycle of the abort is
dropped. An aborted restore gives no verdict, loads nothing directly and
leaves ``valid_o`` as it was. An abort in the cycle of the pass comes after
the last merged word. ``pass_o`` and the direct loads are registered and are
given in that cycle all the same, while ``mse_ref_o`` keeps its old value. The
sequencer drops the pass in a stop (sequencer note, Commands). Canceller coefficients already merged stay in the
coefficient RAM, and the restore jobs still in the transform unit are dropped
there and in the update with ``ctl.restore_abort`` (sequencer note, Commands).
``capture_i`` or ``restore_i`` together with ``abort_i`` starts nothing.

Ports
-----

============================ ===== ================================================
Port                         Dir   Function
============================ ===== ================================================
``capture_i``                in    start a capture, second cycle of the block
``restore_i``                in    start a verify and load
``abort_i``                  in    stop the running capture, verify or load
``busy_o``                   out   capture, verify or load running
``valid_o``                  out   a complete snapshot is stored
``done_o``                   out   capture ended (with ``valid_o`` set if complete)
``pass_o``                   out   restore loaded, direct loads in the same cycle
``refuse_o``                 out   verify failed
``mse_ref_o``                out   MSE latched at the boundary, or the restored MSE
``win_*``                    both  APB window
``job_o``                    out   capture or restore job of the running block,
                                   with a second capture lane from the join
``cap_i``                    in    capture IFFT results
``res_o``                    out   restore FFT inputs
``*_load_o``                 out   direct loads of FFE, AGC, DC and frequency
============================ ===== ================================================

Open points
-----------

* Restore streams 0 to 3 use the output IFFT paths and 4 to 7 the error FFT
  paths of the transform unit, so the filter bank and the error path must be
  idle in RESTORE.

Verification
------------

``dv/unit/snap/tb_abt_snap.sv`` builds its expected records and CRCs on its own
from this note and checks its CRC against the check value above. Per seed it
runs:

* window write and read back of all eight words of a row,
* a full set written through the window, restored, with every restore stream
  point, exponent, tag and direct load compared. The bench derives the load
  schedule of the rate from this note and checks the load block of every lane,
  the number of load blocks, that every loaded lane gets 32 points and every
  other none, and at 2.5G that the pass comes within ``128 * (2 + blocks)``
  cycles of ``restore_i``,
* refusals for a flipped payload bit, a flipped pair record trailer bit, a
  record of another epoch with a correct CRC, a record in another lane's place,
  a bad header CRC, and another rate, role or partition count,
* a pass with noise in the rows of an inactive lane,
* window reads and writes during a restore and a capture, which must error with
  no effect,
* a capture from random capture IFFT streams and live state, read back row by
  row against the expected records, and restored. Half the lanes carry words
  narrowed by 1 to 15 bits, so the normalization, its sum limit and its
  exponent limit are checked. A copy of the RTL without the sum limit failed
  ``snap_5g_s1`` and ``snap_random_s4``. Rows 1 to 3 of most records are
  narrowed by up to 5 bits more, and the bench fails unless some rows are
  shifted beyond their record and some reach their row limit. On d1b34a5,
  whose test list had only ``snap_5g_s1`` to ``snap_random_s4``, a capture
  of those four tests shifted 24 to 112 rows beyond their record, 13 to 60
  of them to their row limit. A copy of that RTL without the sign carries of
  the magnitude sum failed all four, and a copy of the load that applied
  only the shift of row 2 failed ``snap_5g_s1`` and
  ``canceller_snap_5g_s1``. The bench answers each job
  one block later as the transform unit would, with the two streams
  interleaved in bit-reversed order, and checks that every active lane got one
  job and that the number of blocks with two jobs follows the join,
* capture with abort in one cycle, abort in mid-capture and mid-restore (the
  set stays valid), and the valid mark written through the window,
* an abort in the cycle of the pass, after a set with other MSE values has
  been written: pass and direct loads in that cycle, the MSE reference of the
  earlier restore kept, nothing after it,
* the mark written through the window with a pipeline restart from one cycle
  before the write is taken to two cycles after: the set is valid after the
  first two and invalid after the last two, and the mark stays in the row,
* a pipeline restart with ``ctl.state`` AGC after a captured set and with
  LISTEN after a written set: ``valid_o`` low in the next cycle and two
  blocks later, and the header row unchanged,
* a capture aborted in its seventh job block at 5G (fourth at 2.5G) after the
  job of that block was taken, and a new capture of other taps at the next
  block start. Here the bench answers every job two blocks late, so the last
  three results of the aborted capture arrive during the new one, two of them
  in its canceller phase (``cover_stale_result``). Each result keeps the data
  of its launch. The new set is read back against the expected records and
  restored. A copy of the engine without the lane and epoch check fails there
  on ``records_after_pair_records`` and ``record_rows_in_order``, while a
  copy with either check alone passes.

The test list runs it at 5G and 2.5G with random and full partition sets
(``snap_*``), and at 2.5G with ``echo_parts`` 8 and 1 (``snap_2g5_full_s5``,
``snap_2g5_one_s6``) for the five-block and four-block loads. All six pass in
the simulator and under Verilator (``make coverage``).

The canceller chain bench (``canceller_snap_*``) captures random decaying
responses, drawn clear of row width boundaries, reads the records back through
the window and compares their exponents and row shifts exactly, and their taps
within one LSB of the record (``2^shift_r`` LSB of a shifted row), with the
taps that ``dv/unit/canceller/chain_vectors.py`` computes from the exact
coefficients. The capture IFFT's rounding is not modelled, which the tolerance
covers. The restored coefficients are compared with the exact transform of the
records read back.

Synthesis
---------

The area, flip-flops and worst path of the unit in ``make synth`` are given
in the README (Synthesis by unit). The unit has no multipliers. Most of its
flops are the record buffers of the two capture streams, the restore stream
buffers (two rows per stream, 3,072 bits) and the FFE load register (2,048
bits).

Round-trip loss
---------------

``dv/unit/canceller/snap_round_trip_study.py`` takes the channel's echo and
NEXT responses as the coefficient RAM holds them, captures every active
partition, restores it through the bit-true restore FFT and merges it as the
update does. It prints the error of the restored coefficients per pair, path
and partition in dB under the pair's whole echo and NEXT, which is the
cancellation that the round trip alone would leave. The capture IFFT is taken
as exact. On the 10 m channel at 5G with 7 echo partitions it gives:

==== ============ ====== ======= ========= ======= ===========
Pair One exponent Stored Without Peak at   Row     Rows scaled
     per record   taps   sum     full      shifts  to their own
                  only   limit   scale             peaks
==== ============ ====== ======= ========= ======= ===========
0    57.8         58.8   57.8    59.6      60.6    64.7
1    59.9         60.6   59.6    59.2      62.4    67.0
2    58.7         59.6   58.0    59.9      60.7    63.5
3    52.6         53.5   49.1    61.0      56.6    59.9
==== ============ ====== ======= ========= ======= ===========

* The first echo partition, which holds the hybrid's main response, is nearly
  all of the loss on every pair. Every NEXT partition stays above 80 dB and
  every later echo partition above 99 dB.
* The restore FFT's output step costs about 1 dB (stored taps only, restored
  exactly).
* The sum limit costs nothing here. Without it the restore FFT saturates on
  the flat tail partitions, and pair 3 falls to 49.1 dB.
* The power-of-two exponent is the largest loss left. On pair 3 the peak of
  the first partition lands just above 1,024, so its taps use little more
  than half of their range, and a full-scale peak would give 8.5 dB more.
  The trailer has no spare bit left for a finer exponent step.
* The row shifts win 2.0 to 4.0 dB here, 0.7 to 2.3 dB on the 100 m channel
  at 5G and 1.4 to 3.0 dB on the 10 m channel at 2.5G.

The link tests with a restore on the 10 m channel, ``top_parts_10m_5g_s1``
and ``top_parts_10m_2g5_s2``, are given in the known issues
(top_parts_10m_5g_s1 and restore_cancellation). The snapshot was taken eight
blocks before the request, and the test does not separate its age from the
rest. The agreement of restored and held coefficients in the canceller chain
bench is given in the coefficient update note (Whole canceller).
