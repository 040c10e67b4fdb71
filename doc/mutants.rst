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
sinks for unused bits are never drawn.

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
and model files there at run time. The copies once shared the tree's ``build/``,
and the six transform rows, which all run ``xform_unit_s1``, then wrote and read
one stimulus file at once, so m31 stopped on a torn file. ``JOBS`` runs go at a
time, with the wall-clock limits of ``make test``.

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

The target fails unless every row is killed or resolved in
``dv/mutants/survivors.csv``:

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

The equivalence check runs eqy on the module of the mutated file, against the
same module unchanged, with every other source from ``rtl/abt.f`` and the cell and memory
models of ``rtl/common/models``. The RAM wrappers instantiate the macros, which the reader
needs even where a wrapper is a black box:

.. code-block:: sh

   python3 dv/mutants/equiv.py <id>

It writes its work to ``build/mutants/eqy/<id>/`` and prints ``PASS`` only for a
proof of equivalence. ``--jobs N`` proves N partitions at once. ``--blackbox MODULE`` keeps
a submodule as the same black box on both sides, which is sound only for a module that the
row does not change (the script refuses the module of the mutated file). It keeps eqy off
large submodules such as the FFT core of a transform path, whose thousands of partitions
otherwise outlast the time limit. ``--depth N`` sets the induction depth of each partition
(5 by default). A ``PASS`` at any depth is a proof, because each partition is proved by
induction, and a shallower one only fails sooner where a partition needs a longer
induction. Depth 1 is faster on modules with thousands of partitions. A fault in a reset
value is never equivalent in this check, so such a survivor needs a test or, where no test
can see it, a waiver.

The cell model of the clock gate is only a port list, so a register behind ``abt_clk_gate``
would have an undriven clock and be swept from both sides, and a module with clock gates
would pass whatever the fault. m48, which ``rxeq_5g_s1`` kills, passed that way on
``abt_rxeq_ffe``. The script therefore keeps ``abt_clk_gate`` as a black box unless the row
lies in it, so that the gated clock is the same free signal on both sides. m48 then fails on
partition ``y_sat``, and ``equiv.py m08`` still passes. The check reads the module of the
row with its default parameters, so a proof says nothing about an instance that sets other
values.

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
buffer changed its line (``record_q`` is now indexed by buffer as well as row), so it left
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
row). The four survivors are resolved as follows.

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
m08    equivalent  ``equiv.py`` PASS         the capture request flag is
                                             recomputed at every block end in
                                             DATA before a capture lead ends
m22    test        ``canceller_restore_s1``  new restore scenario
m31    equivalent  ``equiv.py`` PASS         a write past the end of an
                                             unpacked array has no effect
=====  ==========  ========================  ==================================

* m03 faults a reset value, which the equivalence check never accepts. The
  register is written at the first slot of every block before the output
  stage reads it, and the pipeline that carries that slot is reset, so no test
  can see the fault.
* m05 changes only a localparam of a compile-time check. We elaborated
  ``abt_regs_file`` with and without it by the script of ``equiv.py``, and the
  two netlists were identical apart from the source path. ``equiv.py m05``
  gave no answer. Its eqy partition step writes thousands of partitions for
  this block and was still running after 1,200 s in one run and after 19
  minutes in another, so the row is waived and not listed as equivalent.
* m31, drawn later, runs the reset loop of the transform path's job descriptors
  to ``i <= Jobs``, so it also writes index 2 of ``count_q`` and ``desc_q``,
  whose last index is 1. ``equiv.py m31 --blackbox abt_xform_core --blackbox
  abt_xform_pair --blackbox abt_ram_1r1w`` proves the path equal to the product
  in 5 s. The same call on m29, a real fault of the same module, fails. Without
  the black boxes eqy had proved 2,009 of 9,160 partitions of the FFT core after
  30 minutes. That call no longer runs on this tree. Since ``abt_xform_core`` and
  ``abt_xform_pair`` took type parameters for the output paths, the reader refuses
  them as black boxes ("blackbox cannot have a type parameter"), and every
  submodule of the core has a type parameter as well. A run with only the RAM
  wrapper as a black box at ``--depth 1 --jobs 3`` proved 2,246 partitions in its
  first minute and then stayed more than 20 minutes on the twiddle products of the
  core, and it was stopped. The row keeps its verdict from the earlier proof, which
  has not been repeated.
* m08 sets ``capture_auto_q`` after every state change. Before the capture lead
  a capture started at the first healthy block end in DATA, and ``seq_s1`` got
  a check for it (a wait of four healthy blocks in DATA with no request, and a
  monitor that requires a command or ``capture_auto`` at every capture start).
  Since the lead a capture starts only at a block end with the launches held
  for the whole lead, and the flag that the fault sets is recomputed at every
  block end in DATA before any lead ends, so the flag is never used.
  ``equiv.py m08`` gives ``PASS``.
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
m53, m54, m55, m58, m61, m62, m65 and m68), and 13 survived it. Nine of those are resolved
and four are open.

=====  ==========  ===================================  ==================================
Row    Verdict     Test or proof                        Reason
=====  ==========  ===================================  ==================================
m38    test        ``ecsum_restart_5g_s1``              fence age of the restart
m41    equivalent  ``equiv.py`` PASS                    cast width of an operand
m47    open        none                                 decimation phase of the FFE update
m49    test        ``rxeq_ident_5g_s1``                 test enable of a clock gate
m50    test        ``rxeq_solve_5g_s1``                 new check of the solve cycles
m51    open        none                                 curvature test ``> 1``
m52    test        ``rxeq_solve_5g_s1``                 ``busy_o`` inverted
m57    equivalent  ``equiv.py`` PASS                    loop one stream past its end
m59    test        ``timing_guard_s1``                  guard never armed
m60    test        ``timing_2g5_band_s1``               new test of the phase band
m63    open        none                                 wait condition of the turnaround
m64    open        none                                 reset value
m67    test        ``canceller_chain_data_edge_5g_s6``  rotation point count
=====  ==========  ===================================  ==================================

* m38, m49, m52, m59 and m67 live in units with more than one bench or scenario, and
  another existing test of the same unit kills each of them. The survivors rows name
  that test.
* m50 gives the same taps after 24,774 cycles instead of 22,892. The solver bench now
  holds every solve to ``solve_cycles``, ``pin_cycles`` and ``read_cycles`` of the
  reference model's schedule (receive equalizer note, Solver), which the start's
  schedule relies on, and ``rxeq_solve_5g_s1`` fails on the count.
* m60 widens the condition under which a detector output joins the window sum of the
  lock detect. It survived the nine timing tests that we ran it against at both rates, and
  none of them held the phase away from the detector zero long enough for the band to
  decide lock. ``timing_2g5_band_s1`` holds it at 671 LSB of the 1,024 LSB band by the
  proportional path alone (timing recovery note, Verification), and lock never rises with
  the fault.
* m57 runs the stream loop of the load one index past the end of its arrays. eqy at the
  default depth of 5 had proved 107 of the 786 partitions of ``abt_snap_load`` after 12
  minutes on a loaded machine, so it was run with ``--depth 1 --jobs 3`` and passed in 11
  minutes. The module holds no clock gate, so the black box of the clock gate (section
  Running) does not touch the proof. With the same options eqy found partition ``block_lane`` of m55 not equivalent.
* m47 runs a loop of the FFE update over one more entry. It passed the check while the
  check still read the clock gate through its cell model (section Running), as did m48, which
  ``rxeq_5g_s1`` kills. With the clock gates as black boxes ``equiv.py m47 --depth 1 --jobs
  2`` fails on the update partitions of all 32 taps. The new FFE bench (``rxeq_ffe_lms_s1``,
  receive equalizer note, Adaptation) shows what is left: with the fault every tap still
  follows the adaptation rules bit for bit, at phase 3 of the decimation counter instead of
  4 from the same random start. The note leaves that phase free, so no test can tell the
  fault from another start, and the row is open.
* m41 casts the first operand of a subtraction to ``COEF_W + 2`` bits instead of
  ``COEF_W + 1``. Both operands are extended to the width of the expression and the
  result is cut to the width of ``coef_diff_q``, so by the rules of the language every bit
  that is kept is the same. ``equiv.py m41 --blackbox abt_ram_1r1w --blackbox abt_fbank_out
  --blackbox abt_clk_gate --depth 1 --jobs 3`` proved the 11,822 partitions of
  ``abt_fbank`` in 29 minutes. At depth 5 without the black boxes the partition step alone
  ran for more than 15 minutes.
* m51 tests the curvature ``p . A p`` of the solver with ``> 1`` instead of ``> 0``, which
  differs only for a dot sum of exactly 1. The seven solver tests and
  ``rxeq_start_5g_s1`` did not reach that value. We did not run ``equiv.py`` on it, because
  the sum is a register of the solver, and a proof that pairs it can set it to 1 freely.
  The row is open.
* m63 turns the ``&&`` of the turnaround wait of ``abt_xform_conbuf`` into ``||``.
  ``equiv.py m63 --blackbox abt_ram_1r1w`` proves every output partition equal and fails only on two partitions of
  ``count_q``, the wait count, whose state then differs. In a run by hand with ``count_q``
  left unpaired, the induction failed on the launch partitions. The row survived the three
  transform unit tests and ``canceller_chain_conv_5g_s1``, ``canceller_snap_5g_s1``,
  ``canceller_snap_2g5_s2`` and ``canceller_snap_abort_out_5g_s1``, whose snapshot
  scenarios restart the pipeline. It is open.
* m64 changes the reset value of ``flip_d_q`` in ``abt_xform_pair``, which the equivalence
  check never accepts. It survived ``xform_path_s1``, ``xform_path_reset_s2``,
  ``xform_unit_s1``, ``xform_unit_2g5_s3``, ``canceller_chain_conv_5g_s1`` and
  ``canceller_snap_5g_s1``, and the path bench run by hand on its own jobs reordered so
  that inverse jobs with and without ``(-1)^k`` come first after reset and after a reset in
  the middle of inverse traffic. Waiving it would make a third waived row, more than the
  target allows, so the row is open.

On the whole table of 60 rows ``make mutants JOBS=2`` kills 50, m22 and the seven ``test``
rows of the second draw by the tests of their survivors rows. It finds six survivors
resolved (m03 and m05 waived, m08, m31, m41 and m57 equivalent) and fails on the four open
rows. The run took 153 s.

Trial run
---------

We tried the scripts on provisional draws of 30 rows from the THP, converter
and common units, written to ``build/``. The committed table is drawn later over
every unit.

* In the first draw 25 rows were killed. Four survived and one gave no result,
  all in generate loops and generate conditions of the RAM and synchronizer
  wrappers. Such lines are no longer drawn, because the fault either stops
  elaboration or changes an unused bank.
* In the second draw (seed 11) 26 rows were killed and 4 survived. Two THP
  survivors were proved equivalent by eqy: a cast to 14 bits before a sign
  extension to 15 bits, and one more pass of a loop that only writes past the
  end of an array. The two converter survivors (the reset value of
  ``err_valid_q`` and ``agc_enable`` dropped from ``gain_may_change_q``) were
  not analysed further.

Each trial took about 30 s with two runs at a time.
