Mutation testing
================

We measure whether the tests catch faults by planting one-line faults in a copy
of the RTL and running the test that should catch each one. The faults are kept
in one table, ``dv/mutants/mutants.csv``, which is committed before any run.
Every row is a deliberate test bug for a copy of the design in
``build/mutants/<id>/`` and is never applied to the product RTL.

Drawing the table
-----------------

The table is drawn once, across the RTL units (``rtl/*/`` without the package,
the include folder, the memory models and generated constant tables):

.. code-block:: sh

   python3 dv/mutants/draw.py --count 30 --seed N > dv/mutants/mutants.csv

A later draw only adds rows, numbered after the last one, and never redraws a
line that is already in the table (``--kind`` draws every row from one class, to replace a
retired row of that class):

.. code-block:: sh

   python3 dv/mutants/draw.py --count 10 --seed M --append >> dv/mutants/mutants.csv

The script lists every logic line that can carry a fault, sorts the lines into
control and datapath, and draws half of the rows from each list with ``shuf``.
The random source of ``shuf`` is a byte stream derived from the seed, so a draw
is repeatable. Declarations, assertion macros, generate constructs and lint
sinks for unused bits are never drawn. A fault in a generate construct either
stops elaboration or changes an unused bank.

A line counts as control when it holds a condition, a case or a signal of
control by its name (state, valid, enable, start, done, request, count, address,
swap, armed, abort and the like). Every other line counts as datapath. The
class is stored in the row, so it can be reviewed.

Each line gets one fault. The script first picks an operator among those that
apply to the line, then one place on the line, both from the seed:

==============  ==========================================================
Operator        Fault
==============  ==========================================================
``eq_ne``       ``==`` and ``!=`` swapped
``relational``  ``<`` and ``<=`` or ``>`` and ``>=`` swapped
``add_sub``     binary ``+`` and ``-`` swapped
``and_or``      ``&&`` and ``||`` or ``&`` and ``|`` swapped
``constant``    a literal one larger (``1'b0`` and ``1'b1`` swapped)
``invert``      an ``if`` condition negated, or a ``!`` dropped
``drop_term``   one operand of a sum or of a logic or bitwise chain dropped
``stuck``       a control signal assigned zero
==============  ==========================================================

=========  ==================================================================
Column     Meaning
=========  ==================================================================
``id``     row name, ``m01`` upwards
``file``   RTL file, relative to the repository root
``line``   line number in that file
``old``    the line as drawn, which must still match when the row is run
``new``    the line with its fault
``unit``   RTL folder of the file
``kind``   ``control`` or ``datapath``
``test``   name of the test in ``dv/tests.list`` that must catch the fault
=========  ==================================================================

The test comes from the unit (for example ``thp_s1`` for the THP and
``ram_wrappers_s1`` for the RAM wrappers). A row whose unit has no test yet gets
``none`` until a test is named for it.

Running
-------

``make mutants`` runs the rows of the units listed in
``dv/mutants/enabled.list``. A unit is listed once its own tests pass.
``make mutants MUTANTS="m03 m07"`` runs the named rows whatever their unit.
The runner first runs each needed test on an unchanged copy, then for each row
copies ``rtl``, ``dv`` and ``sw`` to ``build/mutants/<id>/``, applies the row and
runs its test with the simulator command and test list of ``make test``. Every
copy has an empty ``build/`` of its own, because the benches write their vectors
and model files there at run time, and rows that run the same test at once would
otherwise write and read one stimulus file. ``JOBS`` runs go at a time, with the
wall-clock limits of ``make test``.

==================  =============================================================
Verdict             Meaning
==================  =============================================================
killed              the test ran to its end line and failed, or the bench's own
                    cycle watchdog fired
survived            the test passed
timeout             the test ran past its wall-clock limit, which is not a kill
no result           the test ended without its end line, for example on a build
                    error, which is not a kill
line gone           the line no longer matches ``old``, so the row must leave
baseline fails      the test fails on the unchanged design, so the unit is not
                    ready
==================  =============================================================

The target fails unless every row is killed, resolved in ``dv/mutants/survivors.csv`` or
listed as a known survivor:

===========  ===============================================================
Column       Meaning
===========  ===============================================================
``id``       row of the table
``verdict``  ``test``, ``equivalent`` or ``waived``
``test``     for ``test``, the test that must kill the row, otherwise ``-``
``reason``   the new check, the proof log, or why the row is waived
===========  ===============================================================

A row with verdict ``test`` is run against the test of its survivors row in
place of the test of the table, and it must be killed there. The table itself
is not changed. A row that is ``equivalent`` or ``waived`` may survive or time
out, but it fails the target if its test kills it, because the listing is then
stale. Any other verdict, a listed id that is not in the table, or more than
two waived rows also fail the target. An ``equivalent`` row needs a ``PASS``
from the equivalence check below, and a ``test`` row needs a check whose
expected values come from the bench model or the unit note, never from the RTL.

A survivor that none of these resolves is a failing check of the benches, and it is
treated as a failing test is. It stays in the table and gets a row of its own in
``doc/known_issues.rst``, whose first column is the row id and whose reason says why the
row survives. The runner reads that file with the reader of the test runner. A listed row
that survives or times out is printed on a line of its own before the summary (``6
survivor(s) listed as known issues: m08 (survived) ...``) and does not fail the target. A
listed row that its test kills fails the target as stale, as does a listed id that is not
in the table or a row that is listed there and in ``survivors.csv`` as well. A listing is
not a waiver, so the limit of two waived rows is unchanged.

The equivalence check runs eqy on the module of the mutated file, against the
same module unchanged, with every other source from ``rtl/abt.f`` and the cell and memory
models of ``rtl/common/models``. The RAM wrappers instantiate the macros, which the reader
needs even where a wrapper is a black box:

.. code-block:: sh

   python3 dv/mutants/equiv.py <id>

It writes its work to ``build/mutants/eqy/<id>/`` and prints ``PASS`` only for a
proof of equivalence. eqy cuts both sides at every pair of signals with the same name
and proves each partition between the cuts by k-induction in smtbmc, from any state,
so a ``PASS`` covers every reachable state and more. ``--jobs N`` proves N partitions at
once. ``--blackbox MODULE`` keeps a submodule as the same black box on both sides, which is
sound only for a module that the row does not change (the script refuses the module of the
mutated file). It keeps eqy off
large submodules such as the FFT core of a transform path, whose thousands of partitions
otherwise outlast the time limit. ``--depth N`` sets the induction depth of each partition
(5 by default). A ``PASS`` at any depth is a proof, and a shallower one only fails sooner
where a partition needs a longer induction.

The check does not use eqy's ``sat`` strategy. That strategy starts the gate's registers
from arbitrary values and the gold's from undefined ones, and asks that the start be
defined, which no start can meet, so it would prove every partition that holds a register
whatever the two sides do. The reader keeps an unpacked array as a memory cell, which eqy
pairs whole and places in no partition, so the script maps arrays to flip-flops on both
sides, and each word is proved.

``mutants_equiv_check`` (``dv/mutants/test_equiv.py``) holds controls of the check: a
module against itself passes, and a register that loads the inverted input or an array
with one more write fails.

A row whose fault only changes state that is never read in the states that reset can reach
cannot pass the partition proof, because eqy starts every partition from any state and pairs
the registers by name. ``--from-reset`` proves such a row instead. It builds one miter of
the two modules, flattened, in which each black box becomes ports, so that both sides share
the box's outputs and the miter compares its inputs as well as the module outputs, and it
proves with PDR (``abc pdr`` in SymbiYosys) that no input sequence after a start with the
reset (``--reset``, ``rst_ni`` by default) low makes them differ. Later resets and flushes
are free inputs. Registers without a reset start from independent values on the two sides,
so a row can fail on an output that shows such a register before it is written (m05 below).
Registers are stepped on every cycle, so the script refuses a module that holds clock
gates. The controls of ``mutants_equiv_check`` include a timer whose count runs
down while idle, which passes, and the same timer with a step of two or with other reset
values, which fail. A ``PASS`` from reset proves that no test can see the fault, and it
counts as the ``PASS`` of an ``equivalent`` row. A fault in a reset value can pass only this
way.

The cell model of the clock gate is only a port list, so a register behind ``abt_clk_gate``
would have an undriven clock and be swept from both sides, and a module with clock gates
would pass whatever the fault. The script therefore keeps ``abt_clk_gate`` as a black box
unless the row lies in it, so that the gated clock is the same free signal on both sides.
The check reads the module of the row with its default parameters, so a proof says nothing
about an instance that sets other values.

The reader also differs from the language at one point. A write to an unpacked array at a
constant index past its end has no effect in SystemVerilog, and both simulators ignore it
(a loop to 5 over a 4-word array leaves word 0 as written by the loop), but the reader
makes it a write of an unknown value to the word that the low bits of the index address
(word 0 for index 16 of a 16-word array). The check then fails such a row on that word,
although the fault changes nothing.

Rows that left the table
------------------------

Row m04 (the slot 0 post-adder of the filter bank's MAC lanes) left the table when the
lanes' slot 0 operands were rearranged for timing and its line was gone. Row m31 was
drawn in its place with ``draw.py --count 1 --seed 31 --append``, so the table keeps 30
faults.

Rows m17 (the reset loop of the update's own slot pipeline) and m23 (the launch lane
select of the update) left the table when the update was changed to take the filter
bank's sweep stages and the shared lane select of the canceller package, and both
lines were gone. Rows m32 (the row read of the capture assembly in ``abt_snap_capture``) and m33
(the shift loop of the slot pipeline in ``abt_update_norm``) were drawn in their place with
``draw.py --count 2 --seed 53 --append``.

Row m32 was drawn on a tree without the second capture stream, whose record double
buffer changed its line (``record_q`` is indexed by buffer as well as row), so it left
the table before it was run. Row m34, on the verify issue of ``abt_snap_verify``, was drawn
in its place from the control lines alone with ``draw.py --count 1 --kind control --seed 67
--append``, which keeps 15 control and 15 datapath rows.

Row m25 negated the restart condition of the restore streams in the update. That line
became ``if (restart_i || abort_i) begin`` when a stopped restore load got its abort, so the
row left the table, and m35, on the swap epoch output of the precoder, was drawn in its place
with ``draw.py --count 1 --kind control --seed 71 --append``.

Rows m44, m56 and m66 of the second draw (below) left the table because they do not
build. m44 swapped ``==`` for ``!=`` in the enum comparison of the register map constants,
and the elaboration check of ``abt_regs_file`` stops the build on it. m56 and m66 are faults
of the drawing script. In m56 ``drop_term`` took the function name ``lane_active`` as the
operand to drop and left its argument list behind, and in m66 ``relational`` took the
nonblocking ``<=`` of a write whose target index holds a function call for a comparison.
Rows m66 and m67 were drawn for m44 and m56 with ``draw.py --count 2 --kind datapath --seed
1229 --append``, and m68 for m66 with ``draw.py --count 1 --kind datapath --seed 1231
--append``, each while the rows they replace were still in the table, so the same lines
could not be drawn again. The script itself was left as it is, because a change to its
operators would change the rows that the earlier seeds give.

Survivors of the first draw
---------------------------

``make mutants`` kills 26 of the 30 rows of the first draw (m22 by the test of its survivors
row). Of the four survivors m03 and m05 are waived, and m08 and m31, which have no
proof, are listed in ``doc/known_issues.rst``.

=====  ==========  ========================  ==================================
Row    Verdict     Test or proof             Reason
=====  ==========  ========================  ==================================
m03    waived      none                      ``coef_ok_align_q`` is reloaded
                                             at ``stage_q[StageAlign-1].first``
                                             before its one reader samples it
                                             at ``stage_q[StageSum].first``,
                                             and ``stage_q`` is reset, so the
                                             reset value is never seen
m05    waived      none                      ``GEAR_ECHO`` is 0, so ``4 *`` and
                                             ``5 *`` give the same constant
m08    listed      known issue               the capture request flag is
                                             recomputed at every block end in
                                             DATA before a capture lead ends
m22    test        ``canceller_restore_s1``  new restore scenario
m31    listed      known issue               a write past the end of an
                                             unpacked array has no effect
=====  ==========  ========================  ==================================

* m03 faults a reset value, which the partition proof never accepts, and the proof
  from reset refuses ``abt_fbank``, which holds clock gates. The register is written at
  the first slot of every block before the output stage reads it, and the pipeline that
  carries that slot is reset, so no test can see the fault.
* m05 changes only a localparam of a compile-time check. We elaborated
  ``abt_regs_file`` with and without it by the script of ``equiv.py``, and the
  two netlists were identical apart from the source path. ``equiv.py m05``
  gave no answer. Its eqy partition step writes thousands of partitions for
  this block and was still running after 1,200 s in one run and after 19
  minutes in another, so the row is waived and not listed as equivalent. ``equiv.py
  m05 --from-reset`` fails in the reset cycle on ``snap_wdata_o``, which shows a
  register without a reset, and such a register starts from independent values on the
  two sides.
* m31, drawn later, runs the reset loop of the transform path's job descriptors
  to ``i <= Jobs``, so it also writes index 2 of ``count_q`` and ``desc_q``,
  whose last index is 1. By the language the row changes nothing, but it has no
  proof. The reader refuses ``abt_xform_core`` and ``abt_xform_pair`` as black
  boxes, because they take type parameters for the output paths ("blackbox cannot
  have a type parameter"), and every submodule of the core has a type parameter as
  well. A run with only the RAM wrapper as a black box at ``--depth 1 --jobs 3``
  proved 2,246 partitions in its first minute and then stayed more than 20 minutes
  on the twiddle products of the core, and it was stopped. The proof from reset
  refuses the path, whose pairs hold clock gates. The row is listed as a known
  survivor.
* m08 sets ``capture_auto_q`` after every state change. A capture starts only at
  a block end with the launches held for the whole lead, and the flag that the
  fault sets is recomputed at every block end in DATA before any lead ends, so the
  flag is never used. ``seq_s1`` checks against a capture without a request (a
  wait of four healthy blocks in DATA with no request, and a monitor that requires
  a command or ``capture_auto`` at every capture start). ``equiv.py m08`` fails
  only on the partition of ``capture_auto_q``, whose value differs, and ``equiv.py
  m08 --from-reset`` gave no answer within 1,500 s, so the row is listed as a known
  survivor.
* m22 takes the magnitude bits of the launch scale from bit 18 instead of the
  sign, which differs only for words of ``2^18`` or more. The update scenarios
  never gave a candidate whose every word lay in the range where the fault
  lowers the peak. The restore scenario writes such words into the candidate
  group and checks ``con_o.exp`` of the launch after it.

Second draw
-----------

The first 30 rows over about 17,000 lines of RTL said little about the strength of the
benches, so 30 more were drawn with ``draw.py --count 30 --seed 1223 --append`` (m36 to m65,
with m67 and m68 in place of the rows that left). ``make mutants MUTANTS="m36 ... m68"``
killed 17 of them with the test of their unit (m36, m37, m39, m40, m42, m43, m45, m46, m48,
m53, m54, m55, m58, m61, m62, m65 and m68), and 13 survived it. Nine of those are resolved,
and m41, m47, m51 and m64 are listed as known survivors in ``doc/known_issues.rst``.

=====  ==========  ===================================  ==================================
Row    Verdict     Test or proof                        Reason
=====  ==========  ===================================  ==================================
m38    test        ``ecsum_restart_5g_s1``              fence age of the restart
m41    listed      known issue                          cast width of an operand
m47    listed      known issue                          adder-tree loop past its arrays
m49    test        ``rxeq_ident_5g_s1``                 test enable of a clock gate
m50    test        ``rxeq_solve_5g_s1``                 new check of the solve cycles
m51    listed      known issue                          curvature test ``> 1``
m52    test        ``rxeq_solve_5g_s1``                 ``busy_o`` inverted
m57    equivalent  ``equiv.py`` PASS                    loop one stream past its end
m59    test        ``timing_guard_s1``                  guard never armed
m60    test        ``timing_2g5_band_s1``               new test of the phase band
m63    equivalent  ``equiv.py --from-reset`` PASS       wait condition of the turnaround
m64    listed      known issue                          reset value
m67    test        ``canceller_chain_data_edge_5g_s6``  rotation point count
=====  ==========  ===================================  ==================================

* m38, m49, m52, m59 and m67 live in units with more than one bench or scenario, and
  another existing test of the same unit kills each of them. The survivors rows name
  that test.
* m50 gives the same taps after 24,774 cycles instead of 22,892. The solver bench
  holds every solve to ``solve_cycles``, ``pin_cycles`` and ``read_cycles`` of the
  reference model's schedule (receive equalizer note, Solver), which the start's
  schedule relies on, and ``rxeq_solve_5g_s1`` fails on the count.
* m60 widens the condition under which a detector output joins the window sum of the
  lock detect. It survived the nine timing tests that we ran it against at both rates, and
  none of them held the phase away from the detector zero long enough for the band to
  decide lock. ``timing_2g5_band_s1`` holds it at 671 LSB of the 1,024 LSB band by the
  proportional path alone (timing recovery note, Verification), and lock never rises with
  the fault.
* m57 runs the stream loop of the load one index past the end of its arrays. ``equiv.py m57
  --jobs 2`` proved all 786 partitions of ``abt_snap_load`` by k-induction in 450 s, and the
  same call on m55, a real fault of the module, finds partition ``block_lane`` not
  equivalent.
* m63 turns the ``&&`` of the turnaround wait of ``abt_xform_conbuf`` into ``||``. A
  parity's count is then also decremented while the parity is not pending, and it wraps from
  0 to 127 in the cycle of the launch. The count is read only together with its pending bit
  (the launch, its parity and the assertion ``one_launch``), and a start loads it whenever
  it sets that bit, so the count of a parity that is not pending is never used. ``equiv.py
  m63 --blackbox abt_ram_1r1w`` fails only on two partitions of ``count_q``, because eqy
  pairs the two counts and starts from any state. ``equiv.py m63 --blackbox abt_ram_1r1w
  --from-reset`` gave ``PASS`` in 713 s on a loaded machine, with the RAM's inputs compared
  and its read word shared. The same call on a copy that steps the count by 2 instead of 1
  fails in 4 s, with the outputs apart 40 cycles after reset. The row survived the three
  transform unit tests and ``canceller_chain_conv_5g_s1``, ``canceller_snap_5g_s1``,
  ``canceller_snap_2g5_s2`` and ``canceller_snap_abort_out_5g_s1``, whose snapshot scenarios
  restart the pipeline.
* m47 runs the loop that writes ``sum1_q[i]`` from ``pair_sum[i]`` in the adder tree of
  ``abt_rxeq_ffe`` to ``i < 17``. The extra pass writes ``sum1_q[16]`` and reads
  ``pair_sum[16]``, both one past the end of their 16-entry arrays, which the language
  defines as an ignored write and a default read, so no output can change.
  ``rxeq_ffe_lms_s1`` (receive equalizer note, Adaptation) gives the same trace byte for
  byte with and without the fault, in the simulator (decimation phase 4) and under Verilator
  (phase 0), each from its own two-state start of the same seed. The reader's netlist of the
  faulted module holds a 17th write port of ``sum1_q``, at address 0 with an unknown word
  (section Running), so the check, which maps the arrays, would meet that write and cannot
  prove the row. The check was not run on it. A proof with the extra pass left out of both
  sides would not be a proof of this fault. No test can see the row, the two waivers are
  taken, and it is listed.
* m41 casts the first operand of a subtraction to ``COEF_W + 2`` bits instead of
  ``COEF_W + 1``. Both operands are extended to the width of the expression and the
  result is cut to the width of ``coef_diff_q``, so by the rules of the language every bit
  that is kept is the same. The check was not run on the 11,822 partitions of
  ``abt_fbank``, and the proof from reset refuses ``abt_fbank``, which holds clock gates, so
  the row has no proof and is listed.
* m51 tests the curvature ``p . A p`` of the solver with ``> 1`` instead of ``> 0``, which
  differs only for a dot sum of exactly 1. The seven solver tests and
  ``rxeq_start_5g_s1`` did not reach that value. A probe on a copy of the solver bench
  (not kept) printed the sum at the end of every curvature step. In ``rxeq_solve_5g_s1`` it
  ranged from 1.15e11 to 1.17e13. Three identified channels written by hand to be
  ill-conditioned, with a main tap of 2^18 - 1 and precursors of 1 to 3 LSB (one with a
  post-cursor of 2^17 - 1 as well, one with a noise of 1), gave sums of both signs and none
  smaller in magnitude than 2.3e7. The sum is taken
  over products of 22-bit mantissas normalized per vector, so a sum of 1 needs a cancellation
  to about one part in 2^40, and the bench's reference, a floating-point solve, cannot say
  where the solver's integer sum is 1. No directed case was found, and the row is listed.
* m64 changes the reset value of ``flip_d_q`` in ``abt_xform_pair`` to 1. ``flip_d_q`` loads
  on the odd phase of every element pair, as do the sum and difference registers whose
  results it negates, and the pair has no flush. After reset, the only words that use the
  reset value are ``inv_o`` at the first odd phase and ``second_inv_q``, and both are formed
  from registers that no element after reset has loaded, so they belong to no job. It
  survived ``xform_path_s1``, ``xform_path_reset_s2``, ``xform_unit_s1``,
  ``xform_unit_2g5_s3``, ``canceller_chain_conv_5g_s1`` and ``canceller_snap_5g_s1``, and the
  path bench run by hand on its own jobs reordered so that inverse jobs with and without
  ``(-1)^k`` come first after reset and after a reset in the middle of inverse traffic. The
  partition proof never accepts a reset value, and the proof from reset refuses the pair,
  which holds clock gates. No test can see the row, the two waivers are taken, and it is
  listed.

On the whole table of 60 rows ``make mutants`` kills 50, m22 and the seven ``test``
rows of the second draw by the tests of their survivors rows. Of the 10 survivors it finds
four resolved (m03 and m05 waived, m57 and m63 equivalent) and six listed as known issues
(m08, m31, m41, m47, m51 and m64), and it passes with the line ``6 survivor(s) listed as
known issues: m08 (survived) m31 (survived) m41 (survived) m47 (survived) m51 (survived) m64
(survived)`` and the summary ``50 killed, 10 survived``. ``make mutants JOBS=2`` of e5cf0a4
gave this outcome, and the CI run of ad71271 gave the same counts (README, CI time).
