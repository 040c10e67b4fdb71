Sequencer
=========

``abt_seq`` owns the time base and the link state. It walks the link through
training, shifts the step-size gears, freezes adaptation per pair, schedules
snapshot captures and runs fast retrain and fallback. Its outputs are the time
base ``timebase_o``, the control word ``ctl_o``, the snapshot requests, the
interrupt events and ``link_state_o``. All of them are registered. The time
base is in ``abt_seq_timebase``, the per-pair freeze in ``abt_seq_freeze`` and
the control word table in ``abt_seq_ctl``.

Time base
---------

The time base runs in every state, IDLE included. During reset it rests on the
last cycle of a block with ``sym_en`` low, so block 0 (epoch 0, 5G) starts in
the first cycle after reset.

============= ===================================================================
Field         Behaviour
============= ===================================================================
``cycle``     0 to 63 at 5G, 0 to 127 at 2.5G
``blk_start`` high exactly when ``cycle`` is 0
``sym_en``    high in every cycle at 5G, in even cycles at 2.5G
``epoch``     steps by one in every ``blk_start`` cycle, wraps at 16 bits
``rate``      changes only in a ``blk_start`` cycle that enters LISTEN or AGC
============= ===================================================================

``timebase_o.rate`` always equals ``ctl_o.rate``.

State changes
-------------

Every state change except a stop happens at a block boundary. The sequencer
decides in the last cycle of a block from what it has seen during the block,
and the new state holds from the next ``blk_start`` cycle. ``link_state_o``,
``ctl_o.state`` and the rest of ``ctl_o`` change in that cycle. Command pulses (``cmd_i`` fields,
``pcs_retrain_i``, ``snap_pass_i``, ``snap_refuse_i``) are latched until the
block end that acts on them, and a pulse that the state at that block end does
not use is dropped. ``cmd.proceed`` is the exception: in LISTEN it is kept
until the slave has frequency lock.

============ ===================================================================== ===============
State        Leaves at the block end where                                         Next state
============ ===================================================================== ===============
IDLE         ``cmd.start`` was seen                                                LISTEN (slave),
                                                                                   AGC (master)
LISTEN       ``cmd.proceed`` was seen and, for a slave, ``freq_lock_i`` is high    AGC
AGC          ``agc_blocks`` blocks have passed                                     ECHO
ECHO         the echo gear schedule has ended                                      NEXT
NEXT         the NEXT gear schedule has ended                                      SILENT (master),
                                                                                   TIMING (slave)
SILENT       ``cmd.proceed`` was seen                                              TIMING
TIMING       ``agc_blocks`` blocks and the ``GEAR_TKP`` schedule have passed and,  EQ
             for a slave, ``freq_lock_i`` is high
EQ           ``eq_start_done_i`` or ``lms_only`` is high, and ``mse_i`` and         EXCHANGE
             ``mse_lt_i`` of every pair are below ``mse_eq_threshold``
EXCHANGE     the partner taps are committed, ``thp_precoding_i`` has been high,    DATA
             and ``PRECODE_LEAD`` symbols have passed since the announcement
DATA         a retrain request was seen (see below)                                RESTORE, LISTEN
RESTORE      the load passed and the refill blocks have passed                     DATA
============ ===================================================================== ===============

EQ is left only after the equalizer's least-squares start has given its
last load (``eq_start_done_i``, receive equalizer note, Least-squares
start), unless ``MODE.LMS_ONLY`` leaves the equalizer without the start.
The start loads the FFE and DFE of each pair twice and ends with the eighth
load, after about 2,995 blocks at 5G and 1,564 at 2.5G. An MSE that is
under the threshold before then does not end EQ, because the later loads can
still raise it. The EQ limit of 4,096 blocks leaves about 1,100
blocks at 5G for the MSE to settle after the last load.

The equalizer restarts a pair in EQ that makes its own decisions, and the
start then owes that pair both of its passes again, so ``eq_start_done_i``
falls until they have loaded and the exit waits (receive equalizer note,
Pairs that do not follow the partner). A restart late in EQ can leave too
few blocks for the new passes, and EQ then times out into the fallback, as a
pair that never converges would.

A load raises the short-term MSE of its pair for a short time. On the 10 m
links at 5G the last load, of pair 3, left its short-term MSE at -14.5 to
-15.6 dB at the block end that left EQ, while its long-term MSE read -26.9
to -27.7 dB. Those links still left EQ in that block, but a larger step
would hold the exit until the short-term MSE has settled.

The EQ exit waits for the long-term MSE as well, because the 128-symbol
``mse_i`` of a pair still far from convergence dips under the threshold for a
few blocks at a time. The long-term MSE restarts from zero on entry
to AGC and runs through ECHO and NEXT, where the equalizer sees no partner
signal and its clipped error is near one level, so it is high when TIMING
starts. On entry to EQ the 100 m links read -1.1 to -9.6 dB
(``top_link_master_5g_s1``, ``top_link_master_2g5_s1``). A pair frozen on a clip in EQ holds its
long-term MSE, which only delays the exit until the hold ends.

The partner taps count as committed once ``thp_armed_i`` has been high and has
fallen again, which the precoder does at the swap. The announcement is the
first cycle in EXCHANGE with both ``pcs_rx_precode_i`` and ``pcs_rx_strobe_i``
high, as in the equalizer. A pulse in another state or off the strobe is not
kept, and a later one does not move the exit.

The symbols of the lead are the symbol enables of the cycles after the
announcing cycle, and a block end counts those before its last cycle. With
the announcement in block cycle 62 at 5G (127 at 2.5G) EXCHANGE ends with the
block that holds the 513th (1,024th) cycle after it. With the announcement
one symbol later it ends a block after that.

``pcs_rx_precode_i`` is registered on entry, beside a flag that its cycle had
the strobe in EXCHANGE, and the announcement is taken one cycle after it came.
The lead then starts one symbol short if that cycle has ``sym_en``, so it
reaches zero in the same cycle as it would from the announcing cycle.

A master given ``cmd.start`` goes straight to AGC and transmits, so software
must give it only while the partner is silent. A slave listens first.

Commands
~~~~~~~~

A command that the state does not use has no effect, now or later:

* ``cmd.start`` outside IDLE,
* ``cmd.proceed`` outside LISTEN and SILENT,
* a retrain request outside DATA. In RESTORE the restore runs to its end, and a
  request in the last cycle of RESTORE is not carried into DATA,
* ``cmd.capture`` outside DATA, or while a capture is pending or running (up
  to ``snap_done_i``).

``cmd.stop`` in any state but IDLE wins over every other event. In the cycle
after the command the sequencer aborts a running capture or restore
(``snap_abort_o``) and freezes every loop, and ``link_state_o`` is IDLE in the
cycle after that, two cycles after the command. TX is silent and the armed
precoder set is withdrawn from then on. Block-end decisions in either cycle
are dropped, and so is any command pulse seen up to IDLE. The modes are kept.

A stop keeps the snapshot until the next training starts. A valid snapshot
stays valid in IDLE, and a stop during a restore leaves it valid. The store
clears the old snapshot when it starts a capture, so a stop during a capture
aborts it and leaves no valid snapshot. A stop in the boundary cycle cancels
the capture before the store starts it, and the old snapshot stays valid.

The stop takes two cycles because the restore streams of the store must have
stopped before the state leaves RESTORE, and ``snap_abort_o`` is registered.
A stop or fallback that leaves RESTORE while ``ctl_o.restore_paths`` is high,
that is before the load has passed, also sets ``ctl_o.restore_abort`` in the
first cycle of the new state. The transform unit and the update then drop the
restore jobs still in flight, which the output spectra and error blocks that
return to paths 4 to 11 would otherwise meet out of phase. A stop one cycle
before the pass puts ``snap_abort_o`` in the cycle of the pass, after the last
merged word. The store still gives ``snap_pass_i`` and its direct loads there
(snapshot store note, Abort), but the sequencer drops the block-end decision
of that cycle, enters IDLE without DATA or ``IRQ_RESTORE_DONE``, and sets
``restore_abort`` with no restore job left to drop. The loaded FFE taps, gains,
DC offsets and frequency are replaced when the next training starts. The
``top_restore_stop_trained_*`` tests stop trained links twice each in RESTORE
and then train, capture and restore again with no symbol error. The test list
places the stops from 360 to 680 cycles after the entry to RESTORE at 5G and
from 230 to 860 at 2.5G (``+stop_first`` and ``+stop_last``), and the bench
checks that each stop reaches the block 350 to 700 cycles (5G) or 210 to
1,050 cycles (2.5G) into RESTORE.

Timeouts and fallback
~~~~~~~~~~~~~~~~~~~~~

AGC, ECHO, NEXT, TIMING, EQ and EXCHANGE time out once ``limit_blocks`` blocks
have passed without a normal exit (``limit_blocks`` of zero disables this).
RESTORE times out after 64 blocks. LISTEN, SILENT, IDLE and DATA wait without a
limit.

Every fallback (a timeout, a refused restore, a failed post-restore check, or a
retrain that cannot restore) goes to LISTEN for both roles. The transmitter is
silent there, the modes are sampled again from ``cfg_i`` and the new rate takes
effect, and AGC is entered only on ``cmd.proceed``, once software knows the
partner is silent. A master in LISTEN adapts nothing. A running capture or
restore is stopped with ``snap_abort_o``.

Training after a fallback must start from the state of a first training,
because the cable may have changed. The ``pipe_restart`` pulses on entry to
LISTEN and AGC clear the canceller taps and restart the FFE and DFE (except
the pairs that trained in LISTEN on a slave's entry to AGC, receive
equalizer note, Start-up), the DC
estimate and the long-term MSE, and the converter starts the AGC gain again
at 1.0 on entry to LISTEN and on a master's entry to AGC (converter note,
AGC). On entry to LISTEN a slave's timing loop clears its lock and acquires
from a frequency of zero (timing note, Modes), so the lock of the old link
cannot end the new LISTEN. The deskew delays are kept, and software writes
them again before training. The snapshot store invalidates the snapshot on
``pipe_restart`` (snapshot store note, Validity), so a retrain request in the
new training before its first capture falls back again (case 5 under Fast
retrain), or, with the modes changed, is refused after one block in RESTORE
(case 2).

Modes
-----

``rate``, ``role`` and ``echo_parts`` are sampled from ``cfg_i`` at the block
end that leaves IDLE on ``cmd.start`` and at every fallback, and drive
``ctl_o.rate``, ``ctl_o.role`` and ``ctl_o.echo_parts``. ``echo_parts`` of 0 is
taken as 1 and above 8 as 8. At the block end that accepts a retrain request
the modes are sampled again and compared with the running ones, which are the
modes of the stored header. A difference refuses the restore (case 2 under
Fast retrain), because a restore runs at the running rate.

Control word
------------

======== ========= ===== ============ ==== ==== ===== ===== ============== =========
State    TX silent DC    AGC          echo NEXT FFE   DFE   timing (slave) error
======== ========= ===== ============ ==== ==== ===== ===== ============== =========
IDLE     yes                                                off            cancelled
LISTEN   yes       slave slave, first           slave slave acquire        cancelled
AGC                yes                                      hold freq      cancelled
ECHO                                  yes                   hold freq      cancelled
NEXT                                  yes  yes              hold freq      cancelled
SILENT   yes                                                off            cancelled
TIMING                   first                  yes   yes   phase          cancelled
EQ                                              yes   yes   track          cancelled
EXCHANGE                                        yes   yes   track          cancelled
DATA               yes                yes  yes  yes         track          slicer
RESTORE                                                     hold freq      slicer
======== ========= ===== ============ ==== ==== ===== ===== ============== =========

"first" means the first ``agc_blocks`` blocks of the state. A master's
``tim_mode`` is always ``TIM_OFF``.

In TIMING a slave holds its frequency and trims its phase with the
proportional path alone (``TIM_PHASE``), and it tracks from EQ on. The
frequency held from LISTEN is not exact (known issues, slave_timing), so the
phase has moved since LISTEN when TIMING starts, and a pair can lock onto its
own decisions if the phase stays there through TIMING (timing note, The phase
trim of TIMING). TIMING ends on the schedule and ``freq_lock_i``, which holds
its LISTEN value while the frequency is held.

From a capture boundary until the cycle after ``snap_swept_i`` rises, in
RESTORE, and in the cycle after a stop command, every adapt enable is low,
``ctl_o.freeze`` is all ones and a running timing loop (``TIM_ACQUIRE`` or
``TIM_TRACK``) is set to ``TIM_HOLD_FREQ``.

Three more bits steer the canceller. ``con_hold`` holds the constraint launches
ahead of a capture (Capture), and ``restore_paths`` gives the output and error
transform paths to the restore streams until the load has passed (Refill and
budget). ``restore_abort`` is a pulse in the first cycle after a RESTORE left
with ``restore_paths`` high (Commands).

The one-cycle pulses are set in the first cycle of the new state:

* ``pipe_restart`` on entry to LISTEN or AGC,
* ``thp_disarm`` on entry to IDLE, LISTEN or AGC (the committed-taps flag and
  the precode markers are cleared with it),
* ``dfe_export`` on entry to EXCHANGE.

AGC
~~~

The AGC gain follows the canceller and sets the scale of the equalizer input.
A slave trains its FFE and DFE and acquires timing in LISTEN with pair A's FFE
main tap pinned at 1.0, so the gain must settle early in LISTEN. The gain
therefore adapts in two places:

* the first ``agc_blocks`` blocks of LISTEN, in a slave only. The local TX is
  silent there, so the AGC sees the partner's signal alone.
* the first ``agc_blocks`` blocks of TIMING, in both roles. Both ends transmit
  and the trained canceller removes the local echo and NEXT.

In both places the AGC drives the mean magnitude of the equalizer input to
``cfg_i.agc_target``. The partner sends the PAM2 training levels in both, and
the local echo is absent in LISTEN and cancelled in TIMING, so one target
serves both. The value that puts pair A's main tap at 1.0 depends on the cable
and is given in Receive equalizer, Start-up. The gain is held in DATA, where
the PAM16 levels have a different mean magnitude.

The gain that is held after each window is the mean of the gain over its last
``W`` blocks, with ``W`` the largest power of two not above ``agc_blocks / 2``
and at most 32. ``agc_average_o`` is set in those blocks, and it is low
wherever the adapt enables are forced low. It is a port of its own, registered with
``ctl_o``, because only the converter reads it. The converter takes the mean as the
bit falls (converter note, Held gain).

Gear schedules
~~~~~~~~~~~~~~

Each loop has a schedule ``cfg_i.gear[g]``. In every training state the
schedule restarts at state entry: ``shift0`` for ``16 * dur0`` blocks, then
``shift1``. ECHO and NEXT end when ``16 * (dur0 + dur1)`` blocks of their own
schedule have passed. In NEXT the echo loop runs at its ``shift1``. In DATA every
loop runs at ``shift_track``.

The timing loop runs at its ``shift_track`` (kp 12, ki 26 with the reset
values) from EXCHANGE on. EXCHANGE lasts 54 to 76 blocks in the slave link
tests, and the DFE does not adapt after the export, so a restarted schedule
would run the acquisition gear (kp 10, ki 22) through all of it and move the
sampling phase away from the partner before the precode switch. The phase
still wanders with the training detector in EXCHANGE (known issues,
exchange_phase_step).

The FFE and DFE run at their ``shift_track`` in EXCHANGE as well, because a
restarted schedule would put a converged FFE back on its first gear of 2^-11
just before the precode switch, with the DFE frozen by the export. The
reference model, run from the FFE and DFE taps of the EXCHANGE entry on the
equalizer input recorded from a master on the 100 m channel at 2.5G (ac3735f,
seed 2), rose to 2.3 (pair 1) and 2.0 (pair 2) levels rms of slicer error at
2^-11, but stayed under 0.5 at 2^-12 and under 0.32 at the tracking step of
2^-13. A pair whose last start has loaded already tracks in EQ and EXCHANGE
(Receive equalizer, Least-squares start), so the rule matters only for links
trained with ``MODE.LMS_ONLY``.

After a restore a short re-convergence gear runs first. For the first 16 blocks
of DATA every loop, the echo and NEXT cancellers included, runs at
``shift_track - 1``, twice its tracking step, and a loop whose ``shift_track``
is 0 stays at 0. The rule is fixed, and no register sets it.

The restored set is a tracked set, so the gear only has to take up what the
round trip through the snapshot lost, and it must not add gradient noise that
outlasts the 4,096 symbols in which the MSE has to return. We chose it for
these reasons:

* The training gears do not fit. The cancellers' ``shift1`` is a step for the
  cancelled signal of ECHO and NEXT, with the partner silent. DATA adapts them
  on the slicer error, which reaches the update in s4.11 levels through the
  AGC and the FFE. One ADC LSB of residual echo there is ``128 g |C|`` error
  LSB against 16 in training, with ``g`` the AGC gain (0.59 to 0.82 on the
  10 m link) and ``|C|`` the FFE gain of the bin (up to 2.2), so the same shift
  is 4.7 to 14 times larger, past the stable step of the delayed update
  (Coefficient update, Whole canceller).
* The equalizer's ``shift1`` (2^-12) would run for the 640 blocks of
  ``GEAR_FFE.DUR1``, and its gradient noise outlasts the 4,096 symbols of the
  recovery.
* One binary step above tracking for 1,024 symbols is far inside the stable
  range of every loop and ends well inside the recovery window. We did not
  compare it with a gear of zero length on the 100 m links.

The MSE that ``top_retrain_trained_*`` measure after the restore is given in
the README.

Those tests compare the MSE after the restore with the 4,096 symbols before
the request, not with the snapshot, which is older. On the 100 m link at 2.5G
the capture comes 400 blocks into DATA, while pair 3 still converges. There
the long-term MSE latched at the boundary read -24.19, -22.22, -24.03 and
-23.80 dB and the 4,096 symbols before the request -24.08, -22.09, -24.14 and
-24.10 dB (``top_retrain_trained_100m_2g5_s1``), so the age of the snapshot
accounts for 0.3 dB on pair 3 and less than the drift between two such
windows (up to 0.58 dB) on the others.

The power normalization is not involved in the cancellers' step after a
restore: the per-bin power estimates and the reciprocal table are refreshed
in every sweep through the capture and the restore, because the TX FFTs run in
every state and the precoder keeps precoding in RESTORE, so they hold the DATA
values throughout. The shifts appear in ``mu_echo``, ``mu_next``, ``mu_ffe``,
``mu_dfe``, ``mu_agc``, ``tim_kp`` and ``tim_ki`` whether or not the loop
adapts.

Freeze
------

Freeze is per pair. A pair is frozen in the cycle after ``clip_i`` is high (in
any state but IDLE) or after a jump of its MSE (in DATA only), and stays
frozen until ``H`` block ends have passed without a new trigger. The clip and
jump holds count apart, and the pair is frozen while either runs. In
DATA a pair that has been frozen for ``freeze_limit`` block ends raises a
retrain request and ``IRQ_FREEZE_LIMIT`` once (``freeze_limit`` of zero
disables this).

The jump check compares the block MSE ``mse_block_i`` (the plain mean of the
squared error over 64 symbols, receive equalizer note, MSE) with a level
taken from the long-term MSE:

``level = max(mse_jump_ratio * mse_lt_i, mse_jump_floor)``

with the ratio in u2.2. The level is registered, and the check runs in every
cycle, so a block MSE over it triggers for the 64 symbols that it stands.

The long-term MSE holds while its pair is frozen. A pair whose MSE settles at
a new level after the event would then stay over the level of its held
long-term MSE and not thaw until the freeze limit retrained the link (design
review, R33), so two more rules set the thaw of a pair frozen by a jump:

* Its jump hold restarts in every cycle in which its ``mse_i`` is at or above
  ``mse_eq_threshold``, so it thaws only after a whole hold under that level.
  Only such a pair reaches the freeze limit, so the link falls back only
  while a pair cannot leave EQ again. A pair whose MSE hovers just over the
  EQ exit level dips under it for a few symbols at a time, and a plain
  comparison would let such a pair thaw and freeze again without ever
  reaching the limit (``top_mse_step_fallback_trained_10m_5g_s1``, MSE 0x0AC5
  to 0x0FCB).
* A jump disarms the pair, and only a block MSE over both its level and
  ``mse_eq_threshold`` freezes a disarmed pair. The pair is armed again once
  its jump hold has run out and ``mse_lt_i`` is at or above ``mse_i``. Its
  long-term MSE runs again after the thaw and climbs from its held value
  towards the new MSE, and until it has caught up the level stays under the
  MSE of a pair that has settled higher, with its block MSEs on both sides of
  it. A re-arm on the first block under the level would let the next one
  over it freeze the pair again, over and over.

The jump check is off outside DATA and from the cycle after a stop command.
While it is off the jump hold is cleared and masked and the pair is armed,
and a clip hold runs on, so after a stop no pair shows a jump freeze from the
first cycle in IDLE. A fallback leaves DATA at a block end, and the control
word of the first cycle in LISTEN still carries the freeze of the last DATA
cycle, beside its ``pipe_restart``. With the reset values the floor (0x1000)
lies over ``mse_eq_threshold`` (0x0A00), so a disarmed pair freezes on the
same blocks as an armed one, and the second rule matters only for a floor set
under the EQ exit level.

``H`` is ``hold_blocks``, raised to 6 at 5G and 4 at 2.5G where it is
smaller. The freeze must outlast the time that a clipped sample takes to reach the DC trim
and the AGC, and a trigger just before a block end gives the shortest freeze,
``H - 1`` blocks and two cycles at the converter. The shortest freeze at the
minimum is the one that ``seq_s1`` measured, in cycles from the one after a
clip flag of one cycle, and a hold one block shorter loses a block of it (at
2.5G the converter holds the flag for both cycles of a symbol, which adds a
cycle):

================================================ ========= ===========
Step after the clip flag                         5G cycles 2.5G cycles
================================================ ========= ===========
canceller sum, ``rx`` to ``r`` (DC trim)         297       356
AGC update on that sample                        300       362
shortest freeze at the minimum hold              322       386
shortest freeze one block below the minimum      258       258
================================================ ========= ===========

A hold one block below the minimum would let the trim and the AGC take the
clipped sample. The register keeps the value written, and the minimum applies
only to the hold counter.

The hold counter is loaded with the length of the rate that holds from the
next cycle, and every later block end counts one. A clip hold that is still
running at the block end where the rate changes is loaded again, with the
length of the new rate, so the freeze lasts at least ``H`` whole blocks of the
new rate after the change. The rate changes on entry to LISTEN or AGC, after a
start or a fallback, for example at the end of the one block of RESTORE that a
retrain with a new rate gives. A jump hold never runs across a change, because
the jump check is off outside DATA.

The restart is needed because the canceller sum reads the blocks written
before the pipeline restart back at the new rate, without their estimates
(canceller sum note, Pipeline restart). After a change to 5G the first four
blocks replay the last four 2.5G blocks, and after a change to 2.5G the first
two replay the last two 5G blocks. The AGC update on a sample clipped before
the change thus comes up to 300 cycles after it at 5G and 360 at 2.5G, which
the shortest restarted freeze covers. Counted on from the rate before the
change, a 2.5G hold at the minimum would end 192 cycles after a change to 5G,
before any sample of the RESTORE block comes back, and an early clip in that
block is replayed 353 cycles after its flag, more than the 300 of a clip at
5G. The restart costs no flop, only a compare of the rate and one more term
in the load enable of each clip hold.

=================================================== ========== ==========
Clip in the RESTORE block of a change, minimum hold 2.5G to 5G 5G to 2.5G
=================================================== ========== ==========
clipped sample at the converter, after the change   242 to 297 260 to 354
shortest freeze after the change                    384        512
=================================================== ========== ==========

The first row is measured by ``top_freeze_rate_up_s1`` and
``top_freeze_rate_down_s2``, which clip three pairs at the start and in the
last two symbols of that block and check that each pair is frozen at the
converter from its clipped sample to the AGC update. The other row is
counted by ``seq_s1``.

Capture
-------

A capture is requested in DATA by ``cmd.capture`` or, with ``capture_auto``,
every ``capture_period`` blocks. It starts only at a healthy block end:

* no pair frozen or in hold,
* no capture running and the store not busy,
* no post-restore check pending,
* every pair's ``mse_i`` within ``capture_margin`` of ``mse_lt_i``,
* no retrain request seen by that block end,
* the capture lead has run (below).

Before a capture boundary the sequencer holds the constraint launches and FFE
borrows of the update (``ctl_o.con_hold``) for a lead of ``CaptureLead5g`` (5)
blocks at 5G and ``CaptureLead2g5`` (2) at 2.5G. The last forward job on the
constraint FFT path then leaves it before the second capture stream of the
boundary block's sweep arrives, and the store, which sees ``con_hold`` high
when it is started, runs both capture streams from the first job block. A
periodic capture starts its lead that many blocks before the period ends, so
its boundary stays on the period. A command starts its lead at the block end
that follows it, so a commanded capture starts at the sixth block end after
the command at the earliest (third at 2.5G). The hold stays on through the
boundary block and drops at its end, or at once when DATA is left.

A command that is taken waits for the next healthy block end after its lead,
and the hold stays on while it waits, so a link that stays unhealthy also
launches no constraint. A periodic request that meets an unhealthy block end
is dropped until the next period. A ``capture_period`` at or below the lead
holds the launches for good.

Every loop is frozen from the first cycle of the capture block (the capture
boundary) until the store reports that every capture sweep has passed
(``snap_swept_i``), which is the block after its last job block.
``snap_capture_o`` is high in the second cycle of that block, and only when no
retrain request and no stop came in the boundary cycle. The store is started
one cycle late so that such a request still finds the old snapshot valid. A
cancelled capture lifts the freeze in the next cycle, and a command capture is
not retried.

The store writes the last records and the header about three blocks after its
last job block, and the capture counts as running until ``snap_done_i``. The
loops adapt again in that tail, because the coefficients of the last partitions
were already read by the last capture sweep. With every partition active and
the lead run, the loops are frozen for 28 blocks at 5G and 14 at 2.5G, and
``snap_done_i`` comes about 31 and 15 blocks after the boundary (snapshot store
note). A ``capture_period`` near that length keeps the loops frozen most of the
time, so the period must be well above it (its reset value is 4,096 blocks).

Fast retrain
------------

A retrain request is ``cmd.retrain``, ``pcs_retrain_i`` or a freeze limit. It
counts only in DATA. At the block end the sequencer takes the first case that
applies:

#. A post-restore check is pending: fallback.
#. ``cfg_i`` modes differ from the running ones: RESTORE without a store job.
   A running capture is aborted and leaves no valid snapshot. At the end of
   that block the restore is refused with ``IRQ_RESTORE_REFUSED`` and a
   fallback, which samples the modes again, trains in the new ones and so
   invalidates a valid snapshot.
#. A capture is running: RESTORE without verify or load. The freeze stays on
   until ``snap_done_i``, and DATA follows after the refill blocks. A
   request in the capture's tail, after its last sweep, finds the loops
   adapted for up to three blocks beyond the captured epoch.
#. A snapshot is valid: RESTORE with ``snap_restore_o`` in its first cycle.
#. Otherwise: fallback.

The store invalidates the snapshot on every entry to LISTEN or AGC, so case 4
restores only a set captured in the running training, or one that software
has written back and validated through the window.

A request seen up to and including the boundary cycle counts as before the
capture boundary. The capture is not started, the old snapshot stays valid and
case 4 applies. From the second cycle of the capture block on, case 3 applies.

In RESTORE, ``snap_refuse_i`` gives ``IRQ_RESTORE_REFUSED`` and a fallback at
the block end, as a mode change does. After ``snap_pass_i`` the refill blocks (six at 5G, four
at 2.5G) pass for the canceller and equalizer pipelines to refill, and DATA is entered with
``IRQ_RESTORE_DONE``.

After a restore the post-restore check runs at every block end in DATA. It
passes when every pair's ``mse_i`` is within ``restore_margin`` of
``snap_mse_ref_i``. If ``restore_window`` block ends pass without that, the
sequencer raises ``IRQ_MSE_CHECK_FAIL`` and falls back.

Refill and budget
~~~~~~~~~~~~~~~~~

The store passes in the last cycle of a block (block P), four cycles after the
update has written the last restored word (snapshot store note, Load). A sweep
writes each word in the cycle after the filter bank has read it, so the sweep
that merges the last load block still reads old words, and the next sweep is
the first to read only restored ones. That sweep starts 8 cycles before the
pass at 5G and is the sweep of block P-1, and at 2.5G it starts 56 cycles
after the pass and is the sweep of block P (update note, Update delay and
latency budget). Its output spectra reach the transform unit in block P+1,
after ``ctl_o.restore_paths`` has fallen, so its block is the first one
cancelled after the load. Every block whose spectra arrive while
``restore_paths`` is high gets no echo estimate at all, because the output
IFFTs serve the restore streams, so no block is cancelled with a partly
restored set. ``restore_paths`` is high from the entry to a RESTORE that loads
a snapshot up to the pass, and never in one that skips the load or refuses for
the modes. The first restored symbol with a full FFE window then reaches the
PCS after the receive pipeline:

================================================= ========= ===========
Step after ``snap_pass_i``                        5G cycles 2.5G cycles
================================================= ========= ===========
first ``r`` of the first cancelled block          170       229
AGC                                               2         4
rest of the FFE window (31 symbols)               31        62
equalizer, ``x(n)`` to its outputs                8         15
deskew, 31 symbols and 2 cycles at most           33        64
total                                             244       374
================================================= ========= ===========

The first row is measured by ``top_refill_5g_s1`` and ``top_refill_2g5_s2``
(297 and 356 cycles from the start of the block), and so is the sweep that
first reads only restored words. Those tests also check that no block whose
sweep read an old word in RESTORE is cancelled, and that every block from the
first restored sweep on is. A copy of the sequencer that kept
``restore_paths`` high for as long as the restore ran failed
``top_refill_5g_s1`` on blocks P-1 and P+2 without an estimate.

The refill is six blocks at 5G and four at 2.5G, and the count follows
``timebase_o.rate``. It ends 141 cycles after the first restored symbol
reaches the PCS at 5G and 139 at 2.5G. What sets it is the jump check, which
runs from the first cycle of DATA, so the block MSE that stands at DATA entry
must hold only symbols whose FFE window was cancelled. The first such symbol
is squared 212 cycles after the pass at 5G and 311 at 2.5G (the first row
plus AGC, FFE window, equalizer and the square register), and the block means
of a pair end at a fixed block phase. At DATA entry the block MSE spans the
squares 298 to 361 cycles after the pass at 5G and 355 to 481 at 2.5G, and
``top_refill_*`` check that it starts after the first whole window. One block
less would leave it spanning 234 to 297 at 5G, still clear, and 227 to 353 at
2.5G, which holds symbols of an uncancelled block. Four blocks are thus the
least at 2.5G, while five would do at 5G, and the sixth leaves 64 cycles of
margin inside the 5G budget.

The fast retrain must put the link back in service (``pcs_rx_valid_o``) within
1,536 cycles of the request at 5G, the requirement's own figure, and within
1,600 cycles (4 us) at 2.5G. ``abt_top`` registers ``pcs_retrain_i`` before it
reaches the sequencer, so a request at the pin is seen one cycle later, and
the budget counts from the pin. The restore runs from ``snap_restore_o`` in
the first cycle of RESTORE to ``snap_pass_i`` as the snapshot store note
(Load) gives it, and ``pcs_rx_valid_o`` follows the DATA entry by two cycles
(deskew note).

========================================== ============= ==========================
Step                                       5G cycles     2.5G cycles
========================================== ============= ==========================
request at the pin to the block end that   2 to 65       2 to 129
acts on it
``snap_restore_o`` to ``snap_pass_i``      831 (767)     895 (767)
pass to DATA, refill blocks                385 (6)       513 (4)
request to DATA                            at most 1,281 at most 1,537
DATA to ``pcs_rx_valid_o``                 2             2
request to ``pcs_rx_valid_o``              at most 1,283 at most 1,539
limit                                      1,536         1,600
========================================== ============= ==========================

The restore figures in parentheses hold for ``echo_parts`` up to 4, and the
others for every partition count. The request's block phase is the only other
term, so the worst case is a request in the last cycle of a block, which the
sequencer sees in the first cycle of the next. A request after a capture
boundary skips the store and reaches DATA within 449 cycles of the pin at 5G
and 641 at 2.5G. In the link,
``top_retrain_sweep_2g5_s1`` measured 1,284 to 1,539 cycles from the request
at the pin to ``pcs_rx_valid_o`` over eight block phases and the last cycle of
a block with ``echo_parts`` 1, 3, 5 and 8 (1,284 to 1,411 with the four-block
load), and ``top_retrain_sweep_5g_s2`` 1,159 to 1,283 cycles (``make test``).

Note that ``mse_i`` is an exponential average with a time constant of 128
symbols. At DATA entry it has taken 173 symbols at 5G and 101 at 2.5G whose
FFE window was cancelled, so the older symbols, which had no echo estimate,
still weigh about 26 % and 45 % in it, and at the first block end in DATA 16 %
and 28 %. A post-restore check can therefore pass a block end or two later
than the restored MSE alone would allow.

Interrupt events
----------------

``irq_event_o`` bits are one-cycle pulses, registered.

======================== ========================================================
Event                    Raised
======================== ========================================================
``IRQ_DATA_UP``          on entry to DATA
``IRQ_TIMEOUT``          with a timeout fallback
``IRQ_FALLBACK``         with every fallback
``IRQ_RESTORE_DONE``     on entry to DATA from RESTORE
``IRQ_RESTORE_REFUSED``  with the fallback after ``snap_refuse_i`` or a mode change
``IRQ_CAPTURE_DONE``     on ``snap_done_i`` during a capture
``IRQ_FREEZE_LIMIT``     when a pair reaches ``freeze_limit`` in DATA
``IRQ_FREQ_LOCK``        when ``freq_lock_i`` rises
``IRQ_MSE_CHECK_FAIL``   with the fallback after a failed post-restore check
======================== ========================================================

``IRQ_THP_SWAP`` and ``IRQ_CLIP`` are driven low here and raised at the top level.

Ports
-----

=========================== ===== =====================================================
Port                        Dir   Function
=========================== ===== =====================================================
``cfg_i``, ``cmd_i``        in    configuration and command pulses
``clip_i``                  in    ADC clip per pair
``mse_i``, ``mse_lt_i``     in    short-term and long-term MSE per pair
``mse_block_i``             in    block MSE per pair, for the jump check
``eq_start_done_i``         in    the equalizer start has given its last load
``freq_lock_i``             in    timing loop frequency lock
``thp_armed_i``             in    precoder holds an armed tap set
``thp_precoding_i``         in    precoder is precoding
``pcs_rx_precode_i``        in    PCS announcement of the partner's first precoded symbol
``pcs_retrain_i``           in    PCS retrain request
``snap_*_i``                in    snapshot store state and verdicts
``snap_swept_i``            in    every capture sweep has passed
``snap_capture_o``          out   start a capture, second cycle of the block
``snap_restore_o``          out   start a verify and load
``snap_abort_o``            out   stop the running capture or restore
``timebase_o``              out   time base
``ctl_o``                   out   control word
``agc_average_o``           out   the AGC gain joins its held average
``irq_event_o``             out   interrupt events
``link_state_o``            out   state, equal to ``ctl_o.state``
=========================== ===== =====================================================

Verification
------------

The sequencer carries assertions on the time base, the state change timing,
the snapshot requests and the freeze during a capture. The time base checks
that look back one cycle skip the first edge after a reset, because a reset
pulse shorter than a cycle is never seen by ``disable iff``.

``dv/unit/seq/tb_abt_seq.sv`` checks the control word in every cycle against
the table above, with a model of the snapshot store that answers like the
real one (pass in the last cycle of the 14th block at 5G and of the 7th at
2.5G, 896 cycles after ``snap_restore_o`` and the slowest of either rate,
capture done after one block per active partition plus two). It walks a
slave at 2.5G and a master and a slave at 5G from IDLE to DATA and checks:

* the rate switch on entry to LISTEN, the AGC in the first ``agc_blocks``
  blocks of LISTEN and TIMING, proceed without lock, state lengths for AGC,
  ECHO and NEXT, and DATA only after the precode markers and ``PRECODE_LEAD``,
  with an announcement in EQ, one off the RX strobe at 2.5G (the bench runs
  that strobe in the phase opposite to ``sym_en``) and a repeat 300 cycles
  after the one taken all ignored,
* the block end of the DATA entry, counted by the bench from the symbol
  enables after the announcement, with the announcement placed in turn so
  that the lead runs out in the cycle before a block's last cycle or one
  symbol later (both cases at both rates). A copy of the sequencer that
  registers the announcement without starting its lead one symbol short
  enters DATA a block late there,
* the EQ exit: no exit while every short-term MSE is under the threshold and
  the long-term MSE is above it, nor while one pair's long-term or short-term
  MSE equals the threshold, nor while both are under it but
  ``eq_start_done_i`` is low, and EXCHANGE within two blocks once it rises,
* a capture held back by a hold, a periodic capture skipped at an unhealthy
  boundary, and adaptation frozen through every capture,
* fast retrain by ``pcs_retrain_i`` and ``cmd.retrain`` at three block phases
  at both rates (worst 1,345 cycles at 5G and 1,537 at 2.5G as the testbench
  counts them, against 1,536 and 1,600), with DATA exactly the refill blocks
  of the rate after the pass,
* a request in the last cycle before a capture boundary and in the boundary
  cycle (restore, no capture, the loops frozen only in the boundary cycle, the
  snapshot kept), and in the cycle after it (no restore, DATA within seven
  blocks, freeze kept), with every freeze at a block start matched by a
  capture start or a cancelling request in the next cycle,
* retrain requests in the verify, load and refill phases of a restore and in
  its last cycle (DATA after exactly 20 blocks, no second restore, no
  fallback),
* the re-convergence gear in the first 16 blocks of DATA after every restore,
  with a tracking shift of zero on ``GEAR_AGC``,
* the FFE, DFE and timing kp gears at their ``shift_track`` in EXCHANGE,
* ``cmd.start`` and ``cmd.proceed`` in DATA, and ``cmd.proceed`` in the last
  cycle of NEXT, all without effect,
* stops in LISTEN, AGC, DATA, RESTORE and during a capture, at several block
  phases and in the last cycle of AGC: IDLE two cycles after the command, TX
  silent and disarmed, the abort only with a capture or restore running, the
  snapshot kept otherwise, no fallback event, and a start in the cycle after
  the stop ignored,
* a stop one cycle before the pass at 2.5G and at 5G: the pass in the cycle of
  the abort, IDLE without DATA or ``IRQ_RESTORE_DONE``,
* ``restore_abort`` in every cycle: high exactly in a cycle outside RESTORE
  that follows one with ``restore_paths`` high, which the stop during a load
  and the refused restore give, and low after every pass,
* a retrain request in the DATA of a training started after a capture, which
  falls back without entering RESTORE because the store model invalidates the
  snapshot on every pipeline restart, as the store does,
* a failed post-restore check, a retrain during the check, a refused restore,
  a rate change with and without a capture running (RESTORE for one block
  without a store job, then ``IRQ_RESTORE_REFUSED`` and a fallback at the new
  rate, the capture aborted), an ECHO timeout and a freeze limit,
* clips 10 cycles into the RESTORE block of a rate change, in the cycle before
  its last and in its last, on three pairs, from 2.5G to 5G and from 5G to
  2.5G: each hold followed cycle by cycle inside the sequencer against the
  restart at the change, no other pair frozen, and each freeze at least 300
  cycles past a change to 5G and 362 past one to 2.5G,
* the MSE jump with the reset values of ``MSE_THRESH``: no freeze at the
  highest healthy block MSE from which those values were chosen (0x1076 with
  a long-term MSE of 0x07BD, register map, Reset values) or with a block
  MSE equal to its ratio level, a freeze of that pair alone within three
  cycles of one LSB more or of a block MSE of 0x5555, its release after the
  hold, a jumped pair held while ``mse_i`` is at the EQ exit
  level and released a hold after it falls under, and, with a floor of
  0x0400, a pair that settles between its level and the EQ exit level: it
  thaws after the hold, is refrozen by a block MSE at the EQ exit level but not
  one under it, and is armed again once its long-term MSE lifts the level,
* with ``MSE_THRESH`` 0xB1003000 (EQ exit 0x3000), a lost signal and then a
  short-term MSE of 0x1300 with block MSEs alternating between 0x0F00 and
  0x1300: the pair thaws a hold after its MSE fell under the EQ exit level and
  stays free for 40 blocks while the bench lifts its long-term MSE (held while
  frozen), a block MSE over the level and under the EQ exit level freezes it
  not while ``mse_lt_i`` is one under ``mse_i`` but does once they are equal,
* a stop with one pair frozen on a jump and one on a clip: FREEZE shows the
  clip alone in the first cycle of IDLE, and with a start eight cycles after
  the stop the jumped pair stays free through IDLE and AGC, while the clip
  hold ends on time,
* single clip cycles in DATA at every ``hold_blocks`` from 0 to two above the
  rate's minimum, at both rates, each just before a block end and at a random
  phase: the pair's freeze followed cycle by cycle against the rule above, no
  other pair frozen, and every freeze at least 300 cycles long at 5G and 362 at
  2.5G,
* a reset pulse of 0.9 ns between two clock edges in IDLE, after which the
  time base restarts at block 0 and a master trains to DATA again,
* no capture in the first four blocks of that DATA, in which every pair is
  healthy and neither ``cmd.capture`` nor ``capture_auto`` is given, and in
  every capture start a command taken in DATA since the last capture or
  ``capture_auto`` set.

It runs as ``seq_s1`` and passes in the simulator and under Verilator 5.052.
Nine one-line faults in the stop, command and AGC logic were each caught by
it, and so was a copy of the RTL without the re-convergence gear.

The unit has no multipliers and no RAM. Its area, flip-flops and slack in
``make synth`` and its layout by ``make pnr-seq`` are given in the README
(Synthesis by unit, Layout).
