Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added cases R11 to
R15. Each row gives the failing case, its severity, the fix, and the test or
run that covers it. Where that test does not exist yet, the row says so.

Rows R16 on review the changes made after that reading, from the
specification alone: the detector target and ``TIM_PHASE``, the tracking
guard, the frequency search and the LISTEN estimate, the equalizer's
least-squares start and the pinned solve of pair A, the DC trim of ECHO and
NEXT, the AGC over both gears, the re-convergence gear, the capture lead, and
the restore transform's extra bits with the record's magnitude-sum limit.
Every change has a row. Where the specification already answers the case, the
severity is "none" and the row gives the test that covers it. The tests
added with these rows were run in the simulator and under Verilator with the
same figures. The older tests that the rows name were not run again for this
review, except the slave link tests of R5.

Rows R27 to R31 review the changes made after R26 in the same way: the held
AGC mean, the equalizer's own-decision and polarity checks with the start's
restart and void solve, the timing lock on phase and the guard carried along
while locked, the timing loop's tracking gear from EXCHANGE on, and the row
shifts of the snapshot records. No test was run for these rows, and the
tests they name were not run again.

Rows R22 and R27 were fixed after that, and their tests were run in the
simulator (``make test``). Row R32 reviews the receive polarity register
added with them. Under Verilator (``make coverage`` on a list of these tests)
``conv_s1``, ``conv_s2``, ``seq_s1``, the lock and register benches,
``top_agc_window_5g_s1``, ``top_freeze_hold_short_5g_s2`` and
``top_link_swapped_5g_s1`` passed with the same figures.

Row R32 was fixed after that. Its new tests passed in the simulator, and
``rxeq_solve_pin_swapped_5g_s1``, ``rxeq_solve_pin_swapped_2g5_s2``,
``top_link_swapped_slave_pair_a_5g_s1`` and
``top_link_swapped_slave_pair_a_clear_5g_s1`` passed under Verilator with the
same figures.

Rows R33 to R40 review the MSE jump check and the thaw of a frozen pair,
which replace the comparison of the 128-symbol MSE with the held long-term
MSE plus ``MSE_THRESH.JUMP``. R33 and R34 are the failures that led to the
change, and R35 to R40 work the new check through a freeze, a restart, a
restore and fast retrain, a rate change and the capture boundary. The tests
they name were run in the simulator on the tree of the change.
``seq_s1``, ``rxeq_lock_trained_s1``, ``top_mse_jump_trained_10m_5g_s1``,
``top_mse_jump_trained_100m_5g_s1``, the two ``top_mse_step`` tests and the
three long link tests also passed under Verilator, the top-level ones with
the simulator's figures.

Rows R41 to R51 review, from the specification alone, the separate clip and
jump holds with the re-arm after a thaw, the snapshot cleared at every
training start, the abort of a restore load, the packed 2.5G restore load
with four refill blocks, the reset synchronizer of ``clk_i``, the APB clock
and crossing bounds, and the sweep's stage 0 formed in the update. R41 to R45
give the cases worked with no fault and the tests that cover them, R46 and R47
are faults, and R48 to R51 are statements that two readers could build in
different ways.

Rows R46 and R48 to R51 were closed after that. R46 was settled by a run of the
link with a monitor of the words each sweep reads, the others by reading the
RTL, and each row names the tests added for it. The rows' tests were run in the
simulator (``make test``) and under Verilator (``make coverage``) with the same
figures. The other top-level tests that drive ``pcs_retrain_i`` (the corner,
partition and review lists) passed in the simulator after the input was
registered, but for ``top_parts_10m_5g_s1``, which fails as its known issue
gives.

Rows R52 to R57 review, from the specification alone, the filter bank's
output shift that takes a slow level of the block peaks beside the peak of
the previous block (filter bank note, Output exponent and Sudden peaks). R52
is a fault in the evidence for the margin of the level, R53 and R54 are
sudden peaks that the rule does not meet, R55 is a statement that two readers
could build in different ways, and R56 and R57 give the cases worked with no
fault. The note was then changed for R52 to R55, and those rows say what the
changed text fixes. No test was run for these rows.

Rows R58 to R66 review, from the specification alone, the filter bank's
18-bit output word at a margin of 3.25 bits and the 20-bit cores of the four
output IFFT paths (filter bank note, Output exponent and Sudden peaks;
transform unit note, Path variants and Arithmetic). R58 and R59 are faults in
the evidence and the tests of the change, R60 to R63 are figures and
statements that are wrong, missing or stale, and R64 to R66 give the cases
worked with no fault. The bounds on the merge and core words were computed
from the transform note's arithmetic alone, by a script that is not kept, and
checked against ``numpy.fft``. No test was run for these rows. The notes, the
model and the benches were then changed for R58 to R63, and all six are fixed.
The rows give the figures that the changed notes report, and the tests they
name were not run for this review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - With an update delay of 3 blocks at 5G, the sweep of block m+3 reads
       the error of block m-2, so every partition gets the gradient of another
       partition and training does not converge.
     - high
     - Update delay from ``64 D >= De + r``, output IFFT input multiplied by
       (-1)^k, training error delayed to the data-mode timing. With the
       transform latencies as built and the FFE main cursor at tap 10, D is 6
       at 5G and 4 at 2.5G, and the delay line holds 13 spectra.
     - ``canceller_update_s1`` (error block of every partition),
       ``canceller_chain_train_5g_s3`` and ``canceller_chain_train_2g5_s4``
   * - R2
     - A retrain request just after a capture boundary waited for the capture
       and then ran a full restore, 1,678 cycles against the limit of 1,536.
     - high
     - Every loop is frozen from the boundary, so the request skips verify and
       load, lets the capture finish and enters DATA after the refill. A
       request in the boundary cycle cancels the capture.
     - ``top_retrain_capture_before_s1``, ``top_retrain_capture_at_s2``,
       ``top_retrain_capture_after_s3`` (cycles to DATA measured); on trained
       links with the register defaults
       ``top_retrain_capture_trained_before_10m_5g_s1``,
       ``top_retrain_capture_trained_at_10m_5g_s2``,
       ``top_retrain_capture_trained_after_10m_5g_s3`` and
       ``top_retrain_capture_trained_at_100m_2g5_s2``
   * - R3
     - The THP was switched on by an APB commit while the partner still sliced
       PAM2 without modulo, so a symbol such as +15 with ``b1 = 0.5`` and
       ``v(n-1) = -10`` arrived as -17.
     - high
     - The PCS switches precoding with a per-symbol flag and announces the
       partner's first precoded symbol on its RX timeline. Each pair's slicer
       switches at that symbol less its deskew delay.
     - ``rxeq_5g_s1`` (switch at the announced symbol per pair), ``seq_s1``
       (announcements in EQ, off the strobe and repeated are ignored) and the
       top-level link tests (in EQ and off the strobe),
       ``top_precode_skew_s1`` and the ``top_precode_phase_*`` tests (every
       decision 64 strobes either side of the switch at several start
       phases)
   * - R4
     - A commit between the look-ahead stage and the first-tap stage precoded
       one symbol with mixed taps, and at 2.5G the result depended on the
       enable phase.
     - medium
     - A commit only arms the shadow. The swap happens at the first precoded
       symbol or the first symbol of the next block, both stages switch in the
       same symbol, and shadow writes are refused until then.
     - ``thp_s1`` to ``thp_s3`` (commits at every enable phase at both rates),
       ``thp_swap`` proof
   * - R5
     - A slave trained its cancellers before locking frequency. At +100 and
       -100 ppm, echo tap 400 moved 0.08 UI and cancellation stopped near
       42 dB.
     - high
     - The slave locks frequency in LISTEN while the master trains and holds
       its frequency term while it trains its own cancellers and through
       TIMING. In training the detector takes pair A's main-tap input ahead
       of the FFE. Each acquisition starts on the proportional path alone at
       twice the gain, loads a frequency estimate as the integrator joins,
       and at 5G restarts from the next of three candidate frequencies when
       its frequency runs to the limit. The DC estimate restarts on AGC
       entry.
     - ``timing_200ppm_s1``, ``timing_m200ppm_s2``, ``timing_limit_s1`` (no
       lock at the frequency limit), ``timing_search_s1``,
       ``timing_guard_s1`` and ``timing_2g5_guard_s2``. The five slave link
       tests (``top_link_slave_p100_s1``, ``top_link_slave_m100_s2``,
       ``top_link_slave_0ppm_s1``, ``top_link_slave_0ppm_s3`` and
       ``top_link_slave_2g5_p100_s4``) lock in LISTEN and run DATA with no
       symbol error. The known issues (slave_timing) give the lock times of
       the four 5G tests, and the README (Measured results) the cancellation
       and slicer SNR of the slaves
   * - R6
     - At a capture boundary the capture took the constraint FFT path with a
       constraint in flight, and the fixed merge wrote captured taps of one
       partition into another.
     - high
     - Every transform job carries a tag and a merge needs a matching tag.
       Capture takes the constraint FFT path once the last constraint
       launched before the boundary has left it, five job blocks after the
       IFFT path at 5G and two at 2.5G, and no constraint or FFE job is
       started on it during a capture. The sequencer holds the launches for
       that many blocks before a boundary, and after such a lead the path
       joins in the first job block.
     - ``canceller_update_s1`` (merge by tag, both capture streams),
       ``canceller_snap_5g_s1``, ``canceller_snap_full_5g_s3``,
       ``canceller_snap_2g5_s2`` (capture with a constraint in flight),
       ``canceller_snap_lead_full_5g_s5``, ``canceller_snap_lead_2g5_s6``
       (capture after the lead), ``seq_s1`` (lead before every capture),
       ``top_snap_window_busy_s1``, ``snap_5g_s1`` to ``snap_random_s4``
       (results of an aborted capture in flight at a restart)
   * - R7
     - A one-cycle reset of ``clk_i`` alone was missed by the APB side, which
       then ran the pending write again after the reset.
     - high
     - An APB-side flag set asynchronously by ``rst_ni`` and cleared after the
       synchronized release, PSLVERR while it is set, and the ``clk_i`` side
       taking a request only after it has seen the request low.
     - ``regs_s1``, ``regs_long_s3`` (reset pulses at every handshake phase),
       ``top_reset_clk_s1``, ``top_reset_apb_s1``
   * - R8
     - After a cable swap the periodic capture stored the wrong cable's
       coefficients, the post-restore check passed against them, and with a
       short freeze limit restores repeated forever.
     - high
     - Capture only at a healthy boundary and store the long-term MSE. From a
       restore until its check passes, a retrain or freeze expiry falls back to
       full training. Every training start (start command or fallback)
       invalidates the snapshot, so a retrain on the new cable before its
       first capture trains fully instead of restoring the old cable's set.
     - ``snap_5g_s1`` to ``snap_random_s4`` (invalidation on the pipeline
       restart), ``seq_s1`` (fallback without RESTORE in the new training),
       ``top_snap_stale_fallback_10m_5g_s1`` (retrain on the new cable after
       the failed check, before its first capture), ``top_snap_stale_stop_*``,
       ``top_restore_recheck_s1``, ``top_cable_swap_s1``; with the register
       defaults and a relink on the new cable
       ``top_cable_swap_trained_10m_5g_s1`` and
       ``top_cable_swap_trained_100m_2g5_s1``, whose 10 m swap has turned on
       the draw (known issues, swap_training_draws)
   * - R9
     - A rate change written before a retrain had two outcomes depending on
       which copy of the rate the restore compared.
     - medium
     - Modes are sampled when a retrain request is accepted and compared with
       the header. A mismatch refuses and trains fully in the new mode.
     - ``seq_s1``, ``top_retrain_rate_down_s1``, ``top_retrain_rate_up_s2``;
       on trained links with the register defaults
       ``top_retrain_rate_down_trained_10m_s1`` and
       ``top_retrain_rate_up_trained_10m_s2``
   * - R10
     - Slot 0 carries bins 0 and 64, so 65 reciprocals per block were needed
       from two Newton multipliers, and a shared power and error word needed
       two accesses per cycle on a 1R1W macro.
     - medium
     - One reciprocal per bin per block into a 65-entry flop table, bins 0 and
       64 in alternate blocks. Power stays in flops and the scaled error has
       its own array.
     - ``canceller_update_s1`` (reciprocal of every bin, slot 0 included)
   * - R11
     - In DATA the canceller error is the slicer error, seen through the FFE.
       Where the FFE phase in a bin passes 90 degrees (taps -0.6, 1, -0.6 give
       -0.2 at DC), each normalized update grows the residual in that bin.
     - high
     - Rotate each error bin by minus the FFE phase rounded to 90 degrees,
       with the quadrants taken from FFE tap transforms in borrowed
       constraint slots and refreshed every 16 sweeps and after every restart
       and restore.
     - ``canceller_chain_data_dc_5g_s5`` (taps -0.6, 1, -0.6),
       ``canceller_chain_data_edge_5g_s6`` (phase past 90 degrees near the
       band edge), ``canceller_chain_data_dc_2g5_s7``; what the rotation
       changes on the 100 m link in DATA is not measured (known issues,
       data_tracking_gain)
   * - R12
     - A fallback sent the sequencer to AGC and ECHO on a block count while the
       partner still transmitted, so the far-end signal became noise in the
       echo error.
     - high
     - Every fallback silences TX and sends the block to LISTEN in either
       role, where a master adapts nothing. Training starts again only on the
       proceed command, given once the partner is silent. Rate changes apply
       on entry to LISTEN too.
     - ``seq_s1`` (fallback from every training state to LISTEN)
   * - R13
     - The AGC gain was set on local echo alone and frozen. On a short cable
       the partner's signal later saturated the 12-bit alignment buffer.
     - high
     - The AGC gain is applied to the cancelled signal and adapts at the start
       of TIMING (and of LISTEN in a slave), and it holds the mean of its gain
       over the end of each window. The canceller's training error is taken
       ahead of the gain.
     - ``conv_s1``, ``conv_s2``, ``seq_s1`` (AGC windows and held mean),
       ``model_rxeq``
   * - R14
     - An exchange that timed out left the old partner taps armed, and the
       shadow refused the taps of the next training.
     - medium
     - Entry to IDLE, LISTEN or AGC withdraws an armed set and unlocks the
       shadow.
     - ``thp_s1`` (disarm), ``seq_s1``, ``top_thp_commit_race_5g_s1`` (exchange
       timeout)
   * - R15
     - A retrain request after a capture boundary skipped verify, which held
       the only comparison of the sampled modes with the coefficient set, so a
       rate change was missed.
     - medium
     - Before skipping verify, the sampled rate, partitions and role are
       compared with the running ones. A difference aborts the capture, leaves
       the snapshot invalid and starts full training.
     - ``seq_s1`` (mode change with and without a capture running); on a
       trained link ``top_retrain_capture_trained_rate_before_10m_5g_s1`` and
       ``top_retrain_capture_trained_rate_after_10m_5g_s3`` (rate written
       before the capture command, request one cycle before or after the
       boundary)
   * - R16
     - ``TIMING.TED_TARGET`` is written from 0 to 2 while a locked loop
       tracks a partner at 0 ppm. The register takes effect in the next cycle,
       and the loop must move to the phase where the detector mean meets the
       new target.
     - none
     - The specification answers it (Timing recovery, Detector target, and
       the register map). The loop settled at -0.0313 UI against the
       -0.0314 UI solved from the bench's pulse, 0.13 ppm from the partner.
     - ``timing_target_write_s3``; ``timing_target_s1`` and
       ``timing_2g5_target_s2`` for lock at a target of 8
   * - R17
     - A slave enters EQ from TIMING, so its ``TIM_TRACK`` follows
       ``TIM_PHASE``. The timing note's mode list puts that entry under the
       tracking guard, but its Tracking guard section takes the guard value
       only after ``TIM_HOLD_FREQ`` and leaves a ``TIM_TRACK`` entered from
       any other mode unguarded. The start of EQ, for which the guard was
       added, has two readings.
     - low
     - The unit guards the entry from ``TIM_PHASE`` and does not repeat the
       phase-first period there. The Tracking guard section now names
       ``TIM_PHASE`` beside ``TIM_HOLD_FREQ``.
     - ``timing_phase_track_s1`` and ``timing_2g5_phase_track_s2``
       (frequency held through 16,384 symbols of ``TIM_PHASE``, the
       integrator on in the first cycle of ``TIM_TRACK``, set back five and
       six times after the partner moved 50 ppm, at most 10,751 and
       21,486 LSB from the resumed value)
   * - R18
     - A slave resumes ``TIM_TRACK`` after a capture at +95 ppm, and the
       partner then drifts to +80 ppm over 100,000 symbols and stays there,
       inside the range of the requirement. The guard sets the frequency back
       whenever it strays 10 ppm from the value held at the resume, so
       80,000 symbols later the frequency term is still 14.9 ppm from the
       partner, the phase sits 0.045 UI off its target and lock is low. The
       guard lasts as long as ``TIM_TRACK``, from EQ through EXCHANGE and
       DATA, and only a capture or a restore renews it. With the reset
       values a healthy periodic capture renews it every 4,096 blocks, so
       the case needs 10 ppm of drift between renewals. With
       ``CAPTURE.AUTO`` clear, or while the boundaries stay unhealthy, it is
       never renewed, and a restore renews it at the stored frequency, which
       is older than the live one. The bench drifts in 100,000 symbols, but
       the guard does not depend on the rate of the drift. A drift of 5 ppm
       passes the same test.
     - medium
     - While lock is high, the guard value takes the mean frequency of every
       lock window whose phase held, so a locked loop carries the guard with
       it. On 939cde7 the loop ended 0.05 ppm from +80 ppm with lock high.
     - ``timing_drift_s4``; ``timing_guard_s1`` and ``timing_2g5_guard_s2``
       (the guard still sets back a runaway)
   * - R19
     - Pair A is frozen by a clip from symbol 6,000 to 7,000 of an
       acquisition at +100 ppm, inside the half of the phase-first period
       that sums the frequency estimate. Separately, ``TIM_PHASE`` is asked
       for while the search of ``TIM_ACQUIRE`` is running.
     - none
     - The specification answers both. The phase-first period starts again
       when the detector comes back on, and the estimate is the mean over the
       second half of the new period (0.83 ppm off, lock after). The search
       runs only in ``TIM_ACQUIRE`` and a restart clears lock, which LISTEN
       needs before it is left, so TIMING never starts during a search.
     - ``timing_freeze_estimate_s1`` (frequency held for 8,192 symbols after
       the freeze), ``timing_search_s1``, ``timing_phase_track_s1``
       (frequency held in ``TIM_PHASE``)
   * - R20
     - EQ is left while the least-squares start solves window ``w`` (a stop
       command) and entered again before that solve ends, 22,892 cycles
       later. This takes shortened AGC, ECHO, NEXT and TIMING schedules,
       because with the register defaults a master needs about 1,985 blocks
       from IDLE back to EQ and a solve takes 358. The solver has no clear, and the start takes its
       late result as a load of the new run: the taps of window ``w`` go to
       pair 0 and count as one of the eight loads. With ``w`` = 2, pair 2's
       solution was loaded into pair 0, and ``done_o`` rose after eight
       counted loads with pair 3's second load missing (``final_o`` 0111),
       so EQ can end on it. A change of rate across the stop meets the same
       fault, because the rate changes only with a new training.
     - medium
     - A solve that is still running when the run ends is marked void and
       runs on without a load, and the new run's first solve waits for it.
       A retrain request in EQ is dropped by the sequencer (Commands), and
       no test sends one there.
     - ``rxeq_start_restart_s1``, ``rxeq_start_restart_pair2_s3`` and
       ``rxeq_start_restart_2g5_s4`` (new run at the 2.5G rate);
       ``rxeq_start_restart_late_s2`` (run low past the end of the solve: no
       load while low, then eight loads in pair order)
   * - R21
     - A slave's pair A is solved with its main tap held while the timing
       loop tracks on that pair. The pinned solve takes 443 cycles more than
       the others.
     - none
     - The specification answers it. The load writes back the live main tap,
       so the detector's reference does not step. With two pinned solves the
       last load at 5G comes about 3,009 blocks into EQ, which leaves about
       1,087 blocks of the 4,096-block limit.
     - ``rxeq_solve_pin_5g_s1``, ``rxeq_solve_pin_2g5_s2`` (main tap within
       one LSB of 1.0) and the slave link tests of R5
   * - R22
     - A clip on one pair during ECHO freezes that pair, and the DC trim must
       skip the clipped samples. The freeze starts in the cycle after the clip
       at the ADC, but the cancelled value of that sample reaches the trim
       297 cycles later at 5G (356 at 2.5G), and a freeze lasts at least
       ``FREEZE.HOLD`` - 1 blocks and two cycles at the converter (sequencer
       note, Freeze). With a hold below 6 blocks at 5G (4 at 2.5G) the trim
       integrates the clipped samples.
     - low
     - Fixed. The hold counter takes the larger of ``FREEZE.HOLD`` and the
       rate's minimum, 6 blocks at 5G and 4 at 2.5G, whose shortest freezes
       of 322 and 386 cycles outlast the 300 and 362 cycles from the clip
       flag to the AGC update. A read returns the value written (register
       map, Training and adaptation, and sequencer note, Freeze).
     - ``seq_s1`` (every hold from 0 to two above the minimum at both rates,
       each freeze followed cycle by cycle), ``top_freeze_hold_min_5g_s1``,
       ``top_freeze_hold_short_5g_s2`` (hold 1),
       ``top_freeze_hold_min_2g5_s1`` and ``top_freeze_hold_short_2g5_s2``
       (hold 0): single clips in ECHO, NEXT and the AGC window of TIMING,
       each clipped sample's pair frozen from its cancelled sample to the AGC
       update at the lag that the bench measures, with 23 to 25 symbols to
       spare at 5G and 14 to 16 at 2.5G. A copy of the sequencer without the minimum fails
       ``top_freeze_hold_short_5g_s2`` and ``seq_s1``.
   * - R23
     - ``LIMIT.AGC_BLOCKS`` of 64 makes the AGC state 4,096 symbols long,
       one time constant of the DC estimate, so the AGC state removes about
       63 % of an ADC offset. The known issue on the ADC offset and the
       converter note (Trim in ECHO and NEXT) still give the figures of
       32 blocks, 40 % and a 2,048-symbol average. Separately,
       ``AGC_BLOCKS`` and the ECHO and NEXT gear durations are written below
       the blocks already spent in the running state.
     - low
     - The known issue (adc_offset) and the converter note (Trim in ECHO and
       NEXT) now give 64 blocks and 63 %. For the writes the specification
       answers the case:
       the sequencer tests the value it finds at the next block end, so the
       state ends there.
     - ``conv_s1``, ``conv_s2`` (trim of the rest of the offset),
       ``top_gear_write_5g_s1`` (AGC_BLOCKS 8 after 20 blocks of AGC,
       ECHO and NEXT durations of 32 blocks after 100 blocks of each)
   * - R24
     - A capture is commanded right after a restore, once the post-restore
       check has passed. Its boundary falls at the sixth block end, inside
       the 16-block re-convergence gear, and the capture freezes every loop
       for 28 blocks, past the end of the gear. A clip freezes one pair
       inside the gear.
     - none
     - The specification answers both. The gear counts the first 16 blocks
       of DATA whether or not a loop is frozen, and a freeze wins over every
       adapt enable, so the captured set is one epoch. A capture can start
       only once the MSE is back within ``MSE_MARGIN.RESTORE``.
     - ``top_capture_in_gear_100m_2g5_s1`` and
       ``top_capture_in_gear_10m_5g_s1`` (register defaults, capture started
       in DATA block 5 and 6, PAIR_MSE within 0.41 and 0.54 dB of its value
       before the request after 4,096 symbols, no symbol error, valid
       snapshot), ``seq_s1`` (gear after every restore); no test puts a clip
       inside the gear
   * - R25
     - A retrain request arrives during the five lead blocks of a capture.
       Separately, a commanded capture meets unhealthy block ends after its
       lead.
     - none
     - The specification answers both. The hold drops at once when DATA is
       left, and a request up to the boundary cycle finds the old snapshot
       valid. A command waits with the hold on, so the gradient constraint
       and the quadrant refresh stay off until a healthy block end. A pair
       whose MSE steps up without freezing keeps the boundaries unhealthy
       only until its long-term MSE follows. A ``CAPTURE.PERIOD`` at or
       below the lead holds the constraint for good, as the snapshot note
       states.
     - ``seq_s1`` (lead before every capture, requests before, at and after
       the boundary), ``canceller_snap_lead_full_5g_s5``,
       ``canceller_snap_lead_2g5_s6``, ``top_retrain_capture_before_s1``,
       ``top_retrain_capture_at_s2`` and ``top_retrain_capture_after_s3``
   * - R26
     - We recomputed the restore bound. The store limits the magnitude sum of
       a record's 64 words, before they are rounded to 12 bits, to under
       2^19. Rounding adds up to 8 per word in the restore input, so the sum
       can reach 2^19 + 511 and the fine output of the restore FFT
       2^14 + 15, just over the half of the 16-bit range that the transform
       note gives, but far from its saturation at 2^15.
     - none
     - No restore output can saturate. The bounds of the transform unit
       note (Arithmetic, below half of the range) and of the snapshot store
       note (APB window, every captured record under 2^19) hold for the
       words before the rounding and should allow for it. Not changed here.
     - ``canceller_snap_5g_s1``, ``canceller_snap_full_5g_s3`` (agreement of
       the lowest partition in the README, Measured results),
       ``top_retrain_trained_100m_5g_s1``
   * - R27
     - A clip in the last ``hold_blocks`` blocks of an AGC window keeps its
       pair frozen in the cycle where ``agc_average`` falls, so that pair
       keeps its last gain and not the mean. The converter note puts the last
       gain up to 23 to 34 % from a long average, and saturation of the
       equalizer input, then s4.11, began 4 to 13 % above that average, so
       DATA peaks of that pair can clip. A stop freezes every pair in the
       falling cycle and keeps every last gain, as stated.
       A fallback after a power of two of averaging blocks loads their mean,
       which the next window adapts from.
     - low
     - Fixed. Every pair loads the mean, frozen or not, since a frozen
       pair's gain is held and still summed. A stop cut to a power of two
       of symbols loads the mean, and one cut to another count keeps the
       last gain (converter note, Held gain). A fallback enters LISTEN, where
       the gain starts again from 1.0. The equalizer input is now s5.11, and
       a pair that keeps its last gain passes its limit on fewer than 10^-12
       of the symbols (converter note, Equalizer input range).
     - ``conv_s1``, ``conv_s2`` (a clip in the last eight blocks of a full
       window, fallbacks and stops after a power of two and after another
       count, against the bench's own sums), ``top_agc_window_5g_s1`` (a
       clip 57 to 62 blocks into TIMING with the register defaults, a stop
       at a random cycle of the averaging blocks, a timeout of TIMING 16
       blocks into them, each end against the bench's sums of the gain
       codes or, after the timeout, a gain of 1.0), ``seq_s1``, ``model_rxeq``. With the earlier rule the clipped
       pair of ``top_agc_window_5g_s1`` held 630 where the mean was 537 (a
       copy of the converter, run by hand).
   * - R28
     - A turn leaves the start alone, unlike a restart. Take a pair whose
       last identification window closed on inverted decisions (it went
       inverted inside the detector's window, or its MSE was above 0x4000 at
       that window end). Its solve of 22,892 cycles spans at least one
       window end of 8,192 decisions at either rate, where the pair is
       turned. The solve was formed from inverted decisions, so its FFE is
       negated (``G`` and the right-hand side change sign, ``T`` and
       ``H_d H_d^T`` do not), and the load undoes the turn while the DFE
       still fits. If that is the eighth load, ``start_done`` rises and EQ
       can be left at the next block end with every MSE low, up to 128
       blocks before the next window end. The pair then decides inverted in
       DATA. Also worked, and answered by the text: a restart during the
       last solve near the EQ limit owes two windows and two solves (at
       least about 850 blocks at 5G) and times out into the fallback; a
       restart and a turn in one window (the restart wins); a restart in
       the cycle of an exit (``start_done`` held low); EQ left during a
       solve (void solve, R20).
     - high
     - A turn now restarts the pair's start as a restart does (its open
       window dropped, its solve in flight void, both passes owed again),
       but keeps the pair's taps. The EQ exit is held in the cycle of a
       turn as in that of a restart.
     - ``rxeq_lock_trained_s1``, ``rxeq_lock_forced_2g5_s2`` and
       ``rxeq_lock_inverted_s3`` (no start loads), ``rxeq_start_restart_s1``
       to ``rxeq_start_restart_2g5_s4`` (void solve); the link tests run
       on the change (``top_link_master_5g_s1``, ``_2g5_s1``,
       ``top_link_slave_0ppm_s1``, ``_m100_s2``) gave the same figures as
       without it, so none of them turned a pair; no test turns or restarts
       a pair while its window or solve is open, or near the EQ limit
   * - R29
     - A phase that slips with the frequency at its limit never locks,
       because a window that ends at a limit or in which the integrator
       clipped never counts. With the guard carried along, a partner that steps by 10 ppm
       while locked is followed as long as the frequency stays within
       10,737 LSB of the mean of the last window whose phase held. A step
       that the frequency crosses inside one window trips the guard, which
       clears the lock, and the guard then stays at the old value, the state
       of R18. The loop gains in the text do not show whether a 10 ppm step
       does that.
     - none
     - The requirement gives an offset range and no frequency step, and a
       crystal drifts slowly, so the guard band suffices.
     - ``timing_limit_s1``, ``timing_slip_s1``, ``timing_2g5_slip_s2``,
       ``timing_guard_s1``, ``timing_2g5_guard_s2``, ``timing_drift_s4``
       (+95 to +80 ppm); no test steps the partner's frequency while locked
   * - R30
     - The timing loop runs ``shift_track`` from EXCHANGE on. At the EQ exit
       only its step changes, and the integrator, the guard and the lock
       windows carry on. A fallback goes to LISTEN, where every schedule
       restarts. The phase still moves in EXCHANGE of a 2.5G slave.
     - none
     - The specification answers it. The move that remains is listed (known
       issues, exchange_phase_step).
     - ``seq_s1`` (control word in every cycle),
       ``top_link_slave_2g5_p100_s4`` (no symbol error),
       ``top_link_slave_p100_s1``
   * - R31
     - A record whose rows are all zero takes the largest shift that 15 and
       its exponent limit allow, every row takes its row limit, and every tap
       stores and restores as zero. Only the exponent and the shifts differ,
       and the CRC covers them. A row with a word that needs all 16 bits
       keeps a shift of 0. The restore shifts left by 4 and right by at most
       3, so it is exact, and its input words keep the sum bound of R26.
       Pair records keep zero shifts.
     - none
     - The specification answers it.
     - ``snap_5g_s1``, ``snap_2g5_s2``, ``snap_5g_full_s3`` and
       ``snap_random_s4`` (rows narrowed, shifts beyond the record and at
       the row limit), ``canceller_snap_5g_s1``, ``top_parts_10m_5g_s1``;
       we did not find a test that stores an all-zero record
   * - R32
     - A cable swaps the wires of a pair, and software sets its bit of
       ``POLARITY.INVERT`` when the PCS reports it. A master's pair, or a
       slave's pairs B to D, then converge either way and are turned by the
       polarity check if their decisions are inverted. A slave's pair A
       keeps its main FFE tap pinned at 1.0, so on a swapped pair it can
       only follow the partner with inverted decisions, and the check never
       turns a pinned pair. Its decisions stay inverted whatever the bit
       says.
     - medium
     - Fixed. The pinned main tap takes the sign of the pair's bit, -1.0
       where it is set. The pin is on from the restart at the entry to
       LISTEN, so a slave's pair A starts there at -1.0, and a restart of
       the pair in EQ returns to it. Reset and IDLE leave 1.0. The start
       solves the other taps around a pin of -4/9 (``pin_negative_i`` of
       the solver), and the training sample of the timing detector, pair A's
       FFE input at the main tap, is negated, because behind a pin of -1.0
       it has the sign opposite to the decisions. The timing loop itself
       takes products of samples and decisions and was not changed. The
       model pins the same sign, and the link sidecar gives it the
       register's bits as ``rx_polarity``. Nothing changes for a clear bit.
     - ``top_link_swapped_slave_pair_a_5g_s1`` (pair 0 of a slave swapped,
       bit set, model on: no symbol error in DATA, pair 0 at 36.67 dB
       against 36.75 dB in the model), ``top_link_swapped_slave_pair_a_clear_5g_s1``
       (bit clear: every checked decision of pair 0 inverted),
       ``rxeq_solve_pin_swapped_5g_s1`` and ``rxeq_solve_pin_swapped_2g5_s2``
       (input negated, pin -1.0, against the model's solve), ``model_rxeq``;
       ``top_link_swapped_5g_s1`` (pair 1 of a master swapped, bit set: no
       symbol error in DATA), ``top_link_swapped_clear_5g_s1`` (bit clear:
       every decision of pair 1 inverted), ``rxeq_lock_cable_s4`` and
       ``rxeq_lock_cable_inverted_s5``
   * - R33
     - A pair frozen by a jump whose MSE settles more than the margin over its
       held long-term MSE never thaws, because the long-term MSE holds while
       the pair is frozen, and the freeze limit then retrains the link. Seen
       on the 100 m channel at 2.5G (seeds 1 and 3), where pair 0 froze on
       entry to DATA and the link fell back to LISTEN after 256 blocks.
     - high
     - A jumped pair thaws once its short-term MSE has stayed under
       ``MSE_THRESH.EQ`` for a whole hold. A jump disarms the pair until it
       has thawed and its long-term MSE has reached its short-term MSE, so
       only a block MSE over both the level and the EQ exit level freezes it
       again while its long-term MSE catches up. A pair whose MSE
       stays at or above the EQ exit level stays frozen and reaches the
       freeze limit (sequencer note, Freeze).
     - ``seq_s1`` (settled between the level and the EQ exit level, thaw,
       refreeze and re-arm, and settled at 0x1300 with block MSEs across the
       level under an EQ exit level of 0x3000), ``top_mse_step_thaw_trained_10m_5g_s1`` (6 dB
       noise step, thawed 1,032 cycles after the event, link kept in DATA),
       ``top_mse_step_fallback_trained_10m_5g_s1`` (24 dB noise step, frozen
       until the freeze limit, then restore and fallback, with the MSE range
       in the sequencer note, Freeze)
   * - R34
     - The 128-symbol MSE of a healthy link scatters widely against its
       long-term MSE. A 10 m link at 5G froze some pair in 7 of 8 reads with
       the earlier margin, so other pairs were frozen during an event on one
       pair and most capture boundaries were unhealthy, while a pair whose
       ADC was held at mid-scale for two blocks reached only 0x2CB2 against
       a level of 0x314A and did not freeze.
     - high
     - The check takes the plain mean of the squared error over 64 symbols
       against ``max(MSE_THRESH.RATIO * long-term MSE, MSE_THRESH.FLOOR)``,
       with a ratio of 2.75 and a floor of 0x1000 from the long DATA runs
       below and the jump tests (register map, Reset values).
     - ``top_link_master_5g_long_s1``, ``top_link_master_10m_5g_long_s1``,
       ``top_link_master_2g5_long_s1`` (no pair frozen, every block end a
       healthy boundary), ``top_mse_jump_trained_10m_5g_s1`` and
       ``top_mse_jump_trained_100m_5g_s1`` (the block MSE of the lost pair
       over its level, interface specification, MSE and freeze),
       ``rxeq_lock_trained_s1`` (block MSE against a bench reference). The
       margin left on pair 1 of the 100 m link at 5G is small (known issues,
       jump_margin_100m).
   * - R35
     - Freeze. A clip and a jump each start a hold of their own, and the
       pair is frozen while either runs, so the later of the two ends the
       freeze. A jumped pair whose MSE stays over the EQ exit level stays
       frozen past the hold.
     - none
     - The specification answers it.
     - ``seq_s1``, ``top_clip_burst_trained_10m_5g_s1``,
       ``top_mse_step_fallback_trained_10m_5g_s1``
   * - R36
     - Restart. ``pipe_restart`` clears the block mean and its symbol count
       with the other averages, and the jump check runs only in DATA, so the
       first block mean of DATA covers symbols of EXCHANGE, whose error is
       that of the same decisions. Leaving DATA clears the jump hold and
       arms every pair, and a clip hold runs on.
     - none
     - The specification answers it.
     - ``seq_s1`` (a stop with one pair frozen on a jump and one on a clip),
       ``top_link_master_*_long_s1`` (no freeze from the first DATA cycle on)
   * - R37
     - Restore and fast retrain. A restore enters DATA with every pair
       armed, and the block MSE of the refill can lie over the level. Such a
       pair freezes for a hold, which delays the post-restore check by at
       most that hold, and a pair still at or above the EQ exit level stays
       frozen and the check or the freeze limit falls back, as before.
     - none
     - The specification answers it. A restore that leaves a pair frozen for
       a hold has not been seen.
     - ``top_retrain_trained_100m_5g_s1``, ``top_retrain_trained_10m_5g_s1``,
       ``top_retrain_trained_100m_2g5_s1``, ``top_mse_jump_trained_*`` (long
       jump, restore and clean window)
   * - R38
     - Rate change. The block mean counts symbols, so a block is 64 symbols
       at either rate, and the level does not depend on the rate. A retrain
       with a new rate leaves DATA, which clears the jump state.
     - none
     - The specification answers it.
     - ``top_link_master_2g5_long_s1``, ``top_retrain_rate_down_trained_10m_s1``,
       ``top_retrain_rate_up_trained_10m_s2``
   * - R39
     - Capture boundary health. A boundary is healthy only with no pair
       frozen, so every false jump skips a capture. With the new defaults no
       pair froze in the long runs, and on 05f79d9 the short-term MSE stayed
       within ``MSE_MARGIN.CAPTURE`` of its long-term value at every block
       end but one, where pair 1 of the 100 m link at 5G rose 0x0433 over
       it. That block end only moves a capture to the next boundary.
     - none
     - The specification answers it. The capture margin left on pair 1 is
       listed in the known issues (jump_margin_100m).
     - ``top_link_master_5g_long_s1``, ``top_link_master_10m_5g_long_s1``
       and ``top_link_master_2g5_long_s1`` (block ends counted, interface
       specification, MSE and freeze), ``top_capture_in_gear_*``
   * - R40
     - The jump level lies in the middle of a narrow window on pair 1 of the
       100 m link at 5G. On 06389fb its healthy block MSE came within
       0.89 dB of the level, and a lost pair lay about 6.2 dB over it, so no
       pair of register values gives both sides much room there.
     - medium
     - Not fixed. Listed in the known issues (jump_margin_100m), which gives
       the measured margins.
     - ``top_link_master_5g_long_s1``, ``top_mse_jump_trained_100m_5g_s1``

   * - R41
     - Freeze. A clip hold and a jump hold run apart. A stop in DATA with one
       pair frozen on a jump and one on a clip shows only the clip in the
       first cycle of IDLE. A fallback, a retrain into RESTORE and back, a
       rate-change refusal, the freeze limit after a restore and a clip in
       the last cycle before a capture boundary were worked through.
     - none
     - The specification answers it.
     - ``seq_s1`` (thaw at 0x1300 with block MSEs across the level, re-arm
       when the long-term MSE reaches the short-term MSE, stop with a jump
       and a clip), ``top_jump_thaw_trained_10m_5g_s1``,
       ``top_jump_stop_trained_10m_5g_s1``,
       ``top_jump_stop_restart_trained_10m_5g_s2``,
       ``top_jump_stop_trained_100m_2g5_s1``,
       ``top_jump_stop_restart_trained_100m_2g5_s2``
   * - R42
     - Snapshot validity. A retrain in the first cycle of LISTEN or AGC after
       a fallback, or at the fallback's block end, and a capture running
       when the restart of a fallback comes (abort and restart in one cycle
       leave the snapshot invalid).
     - none
     - The specification answers it.
     - ``snap_5g_s1`` to ``snap_random_s4`` (restart after a captured and a
       written set), ``top_snap_stale_stop_10m_5g_s1``,
       ``top_snap_stale_stop_100m_2g5_s2``,
       ``top_snap_stale_fallback_10m_5g_s1``
   * - R43
     - Restore abort. A stop in the first cycle of RESTORE, in the verify
       pass, in the last cycle of a load block at either rate, in the pass
       cycle and in the refill, and the abort with a refusal or the RESTORE
       timeout together with the pipeline restart.
     - none
     - The specification answers it.
     - ``canceller_snap_abort_*`` (five stops in the load and the verify
       pass), ``seq_s1`` (the abort pulse in every cycle),
       ``top_restore_stop_trained_*`` (five links, two stops each)
   * - R44
     - The 2.5G fast retrain budget. For every ``ECHO_PARTS`` value the
       packed load takes four blocks (16 or 20 active lanes) or five (24 or
       28), so the pass comes at 767 or 895 cycles, and request to block end
       (128), restore (895), refill (513) and the two cycles to
       ``pcs_rx_valid_o`` sum to 1,538 against 1,600. At 5G the sum is
       1,282 against 1,536.
     - none
     - The specification answers it. With ``pcs_retrain_i`` registered
       (R51) the request at the pin waits up to 129 cycles for its block end,
       and the sums are 1,539 and 1,283.
     - ``top_retrain_sweep_2g5_s1`` (1,284 to 1,539 cycles over 36
       requests), ``top_retrain_sweep_5g_s2``, ``snap_2g5_full_s5``,
       ``snap_2g5_one_s6``, ``seq_s1``
   * - R45
     - Resets and clocks. ``rst_ni`` alone or ``presetn_i`` alone during a
       restore, an APB access refused for at most 8 ``pclk_i`` and 6
       ``clk_i`` periods around a ``clk_i`` reset, the crossing bounds of
       2,500 ps and 4,000 ps against two periods of the receiving clock, and
       the release on the second or third ``clk_i`` edge against the time
       base.
     - none
     - The specification answers it.
     - ``top_reset_clk_release_s1``, ``top_reset_clk_release_fast_s2``,
       ``top_reset_*``, ``make pnr-regs`` (recovery, removal and the crossing
       bounds)
   * - R46
     - Refill start. By the update's latency table the sweep that starts 8
       cycles before the pass at 5G (the pass block at 2.5G) reads only
       restored words, so the first block cancelled with the restored taps
       comes two blocks (5G) or one block (2.5G) before the one the
       sequencer note names, and the first restored symbol would reach the
       PCS 244 cycles after the pass at 5G and 373 at 2.5G instead of 372
       and 501. If the sequencer note is right instead, the block MSEs that
       end before DATA hold symbols with no echo estimate, and every pair
       would jump in the first cycle of DATA, which no restore test has shown.
       Either way the Refill and budget figures of the sequencer note and
       the restored symbols of ``mse_i`` at DATA entry are not both right.
     - medium
     - Fixed in the sequencer note. Measured on the link, the sweep that
       starts 8 cycles before the pass at 5G (block P-1) and 56 cycles after
       it at 2.5G (block P) is the first to read only restored words, and its
       block is the first one cancelled after the load. No earlier block in
       RESTORE has an echo estimate. The update's table was right, but for
       the first ``r`` at 2.5G, which comes at 356, so the first restored
       symbol reaches the PCS 244 and 374 cycles after the pass. The block
       MSE that stands at DATA entry holds only symbols of cancelled blocks
       at both rates, and ``mse_i`` has taken 173 and 101 such symbols. The
       pipeline table and these figures are restated. The refill counts and
       the budget are unchanged.
     - ``top_refill_5g_s1``, ``top_refill_2g5_s2``, ``top_retrain_sweep_*``
   * - R47
     - The port tables of the transform unit and the update did not list
       ``restore_paths`` and ``restore_abort``, and the update's restore job
       was still a group, so a unit bench written from them would not drive
       these inputs. The transform note also credited a load tail, which the
       2.5G schedule no longer has, for the turn of paths 4..7.
     - low
     - Fixed in the transform unit and update notes.
     - ``canceller_snap_abort_*``, ``xform_unit_s1``
   * - R48
     - The abort flushes paths 4..11 in the cycle the restore column is
       left, and output spectra and error blocks join their path at its next
       ``first``. Whether a ``first`` point that enters in the flush cycle
       starts a job or is dropped is not stated. The abort tests stop at 400,
       700, 600 and 1,050 cycles and miss those block cycles.
     - low
     - Such a point starts a job. The path registers its input and starts
       the job in the next cycle, which the flush does not reach (transform
       unit note). The error block enters in block cycle 81 at 2.5G, not 80.
     - ``canceller_snap_abort_out_5g_s1``, ``canceller_snap_abort_err_5g_s1``,
       ``canceller_snap_abort_out_2g5_s2``, ``canceller_snap_abort_err_2g5_s2``
       (first cycle of IDLE in block cycle 2, 32, 66 and 81, each block
       transformed)
   * - R49
     - The snapshot note says that an aborted restore gives no verdict and
       loads nothing. Whether ``abort_i`` in the cycle of the pass masks
       ``pass_o`` and the direct FFE, AGC, DC and frequency loads is not
       stated, and a stop one cycle before the pass (830 cycles at 5G, 894 at
       2.5G) puts the abort there.
     - low
     - It does not. The abort comes after the last merged word, the store
       still gives the pass and the direct loads and keeps its MSE reference,
       and the sequencer drops the pass and enters IDLE (snapshot store note,
       Abort, and sequencer note, Commands).
     - ``seq_s1`` (stop one cycle before the pass at 2.5G and 5G), ``snap_*``
       (abort in the cycle of the pass), ``canceller_snap_abort_pass_full_5g_s3``
       and ``canceller_snap_abort_pass_2g5_s2`` (the whole set in the
       coefficients)
   * - R50
     - The pipeline restart wins over a window write of the mark "in the
       same cycle". The note does not say whether that is the cycle the
       request is taken or the cycle of the RAM write, and the restart after
       a start command comes at the next block end, so a mark written between
       the start and that block end is undone without an error.
     - low
     - The restart wins in the cycle of the row write, the cycle after the
       store takes the request, and in any later cycle. A mark written
       between the start command and the block end of the restart is undone
       and its write completes without an error, so software writes the mark
       once ``STATUS.STATE`` shows the new training (snapshot store note,
       Validity). Sets of an earlier training stay a known issue
       (snapshot_write_back).
     - ``snap_*`` (restart from one cycle before the write is taken to two
       cycles after it)
   * - R51
     - Other statements open to two readings: whether a freeze hold started
       in RESTORE before a rate change counts the old rate's hold in the new
       blocks; whether the fast-retrain bound of 1,282 and 1,538 cycles
       counts from the pin or from the sequencer's registered input (one
       cycle apart); whether the two resets may be asserted apart (the Resets
       section says they may); whether ``irq_o`` belongs to ``clk_i`` (the
       port table) or to neither clock (Clocks and domains); and whether the
       update's stage 0 takes the TX slot that comes with
       ``pipe_restart``.
     - low
     - ``pcs_retrain_i`` reached the sequencer unregistered. ``abt_top`` now
       registers it, and the bound counts from the pin: 1,283 cycles at 5G
       and 1,539 at 2.5G. A clip hold still running at a rate change
       starts again with the new rate's length, because the canceller sum
       replays the blocks from before the change at the new rate (sequencer
       note, Freeze). The resets may be
       asserted apart (Clocks and domains now says so). ``irq_o`` is a
       ``clk_i`` output, driven by a register of that domain. Stage 0 takes
       the TX slot of the restart cycle, after which the transform unit's
       flush ends the cut sweep (update note, Coefficient write).
     - ``top_retrain_sweep_5g_s2`` (1,159 to 1,283 cycles),
       ``top_retrain_sweep_2g5_s1`` (1,284 to 1,539 cycles),
       ``top_retrain_capture_*``, ``seq_s1`` (holds across a change in
       both directions), ``top_freeze_rate_up_s1`` and
       ``top_freeze_rate_down_s2``, ``canceller_snap_*`` (sweep cut by the
       restart),
       ``top_reset_*``
   * - R52
     - The margin of 1.25 bits is the smallest with no saturated block in
       the study, 524,288 pair-blocks in all (8 runs of 16,384 blocks on
       four pairs), which is 31 ms of link time per pair, half of it
       training-like. With 1.125 bits the same runs saturated 3 blocks, and
       with 1.0 bit 11, so the counts fall about 3.7 times for each eighth
       of a bit. Continued to 1.25 bits, that fall gives about 0.8
       saturated blocks in the study, one in about 650,000 pair-blocks, or
       some five a second on each pair at 2.5G in the study's mix. None
       observed bounds the rate only under 3 in 524,288 (95 %), 18 a second
       on each pair at 2.5G and 36 at 5G. The one saturation seen in
       DATA put 9.0 to 9.9 ADC LSB rms into ``r`` and froze the pair for
       11 blocks. The note gives no rate of saturated blocks in DATA, and
       a link runs for hours.
     - medium
     - Fixed in the text. The filter bank note (Sudden peaks) now gives the
       rate from 8,355,840 pair-blocks of the model in DATA: 4 saturated
       blocks at 1.25 bits (4.8e-7 per pair-block), 1 at 1.375 bits and
       none at 1.5 bits, which costs 2.3 dB of the lowest ceiling on the
       100 m channel at 5G. One of the four added 9.7 ADC LSB rms, enough to
       freeze a pair, which put the freezes at some 0.4 to 0.8 a second on
       each pair. The margin was left open then, and R58 reviews the one
       built. The one such block seen in the RTL, at 2.5G, made no symbol
       error, and symbol errors at 5G were not measured.
     - ``top_retrain_trained_100m_2g5_s2`` (the one draw that saturated
       before, which passes in ``make regress``, README, Regression over
       seeds; not run for this review)
   * - R53
     - The rule assumes random TX, in which a sudden peak is one bin of a
       random block, at most 2.97 times the block before in the study. The
       level leaves 2.4 to 4.8 times of room over itself, depending on where
       it lies in its octave, and ``s_peak`` 2 to 4 times over the block
       before. A burst of PCS levels that holds the DAC codes near zero for
       three blocks and then sends a tone of 448 DAC LSB on one bin per
       pair, through the precoder, grows the peak by 5.45 to 6.74 times from
       one block to the next in a bit-true study of that burst. Three low
       blocks move the level down by at most 3/16 of their drop, so the tone
       block fits only where its peak stays under 2.4 to 4.8 times the
       level. The note gives no figure for such TX. With ``s_peak`` alone a
       top-level run of that burst on the 100 m link at 5G took the
       cancellation from 53.3 to 54.2 dB down to 14.5 to 24.8 dB, with 73
       to 99 symbol errors per pair per burst.
     - low
     - Fixed in the text. The filter bank note now sizes the rule for
       scrambled levels and says that a TX block whose spectrum stands on a
       few bins, such as a tone, can still saturate a block with or without
       quiet blocks before it. The burst was not run on that change.
     - ``top_tx_peak_100m_5g_s1`` and ``top_tx_peak_100m_2g5_s1`` (the
       burst in the link),
       ``python3 dv/model/fbank_wide_study.py --burst-scales`` (R58)
   * - R54
     - A master's TX is silent in SILENT while the slave trains its
       cancellers, so its sums fall to zero within 8 blocks and the level
       falls towards ``g = 8 (b - 1)`` by 1/16 of the gap per block. After
       some hundreds of blocks the first block of TIMING has ``s_peak`` 0
       and ``s_level`` near 0. Its sums carry E0 and the delay-0 NEXT
       partitions with trained coefficients, so every pair saturates. With
       ``s_peak`` alone the 2.5G link showed this in the first block of
       TIMING, and the level does not change it. The saturated block falls
       in the AGC's window at the start of TIMING. A wake from low-power
       idle, which is later work, will meet the same.
     - low
     - Fixed. A block whose sums are all zero leaves the level as it is
       (filter bank note, Sudden peaks). In three link runs the level fell
       by 1.2 to 1.4 bits at 5G and 0.4 to 0.6 bits at 2.5G over SILENT
       while the delay line emptied, and the first block of TIMING reached
       0.26 to 0.59 of full scale, where it had saturated 85 to 106 slots on
       every pair. No 10 m link was probed. After a fallback the level
       is now held from the old training through the zero blocks of AGC,
       which only coarsens the first small sums of ECHO.
     - ``top_link_master_5g_s1``, ``top_link_master_2g5_s1`` and
       ``top_retrain_trained_100m_2g5_s2`` with a probe that is not kept;
       not run for this review
   * - R55
     - Forced-zero blocks. By the Pipeline table the level takes the peak
       of the block before in cycle 10 of a block, one cycle after that
       block's shift is chosen. If the clear after a forced-zero block
       comes with that shift, the forced block's own peak is then the first
       ``g`` after the clear. After reset that peak comes from coefficients
       that are not yet written (X in simulation), so ``L = 16 g`` starts
       from them, and an X stays in ``L`` through IDLE until the next
       forced-zero block, because ``L + floor((16 g - L) / 16)`` keeps it.
       In silicon a random level decays by 1/16 of its gap per block. The
       other reading leaves the forced block out. Separately, the note says
       that a pipeline restart does not reset the prediction, while the
       update note (Coefficient write) forces the bank's output to zero in
       the first sweep after a restart as well, which by this rule sets the
       shift to 8 and clears the level. The model's rule was changed
       together with the RTL, so the bit-exact benches cannot tell which
       reading the text means.
     - low
     - Fixed. The sums of a forced block enter neither prediction, and only
       the zero sweep after reset is forced. The filter bank note and the
       update note (Coefficient write) now both say that the output of the
       zero sweep after a restart comes from the words written before the
       restart, so a restart does not reset the prediction.
     - ``canceller_fbank_s1`` (restart before sweep 11, bit exact against
       the model), ``model_bank``; no test starts from unwritten
       coefficients with the level checked for X
   * - R56
     - Resets, restarts and modes. After reset the shift is 8 and the level
       is set by the first ``g``. The echo partitions and the rate change
       only at a training start, where the restart's zero sweep clears the
       coefficients, and the level falls through the 64 blocks of AGC
       before ECHO adapts. The TX FFT has the fixed exponent 1, so
       ``e_max`` is 2 in every block with a stored spectrum and ``b`` does
       not move. A restore merges words of the same training, whose sums
       are of the same size, the sweep before the pass already reads
       restored words, and ``s_peak`` follows within one block. A capture
       changes no coefficient. The level can only raise the shift above
       ``s_peak``, so training from zero coefficients saturates no more
       than before. With back-to-back sweeps ``s_peak`` takes the last slot
       of the block before directly, and the level takes it one block
       later.
     - none
     - The specification answers them.
     - ``canceller_fbank_s1``, ``canceller_update_s1``,
       ``canceller_reset_s1``, ``canceller_2g5_s1``, ``model_bank``
   * - R57
     - Resolution and formats. On the 100 m channel the lowest ceiling of
       the study stays at 59.8 dB at 5G and rises from 58.9 to 59.2 dB at
       2.5G. On the 10 m link at 5G it falls from 58.9 to 57.7 dB, which
       moves the 51.6 dB of cancellation that ``top_model_short_5g_s1`` then
       gave by about 0.25 dB. The worst octave position of the scaled runs
       (1.8 dB off the ceiling) would take 52.7 dB on the 100 m link at 5G
       to about 52.3 dB, still over the 50 dB of the requirement.
       ``s_level`` reaches at most 19 before the clamp at 16, and the output
       exponent stays in -7 to 9. With an output exponent of -1 to 0 the
       fine output gives the estimate an LSB of 1/4 to 1/2 ADC LSB. In fixed
       point the level
       sits up to 15/128 bit under ``16 g``, and ``g`` up to about 0.2 bit
       under ``log2 P`` (three mantissa bits read as linear, the rest
       truncated), so the margin holds against ``L`` rather than the true
       mean of the logs, which the bit-true study includes.
     - none
     - The specification answers them. The README's cancellation and
       slicer SNR figures were measured with the change (README, Measured
       results).
     - ``canceller_resolution``, ``top_link_master_5g_s1`` and
       ``top_link_master_2g5_s1``
   * - R58
     - Tone bursts at 3.25 bits. The level rule leaves ``floor(f + m) + 1 -
       f`` bits of room over the level, ``f`` being the level's place in its
       octave: 2.25 to 3.25 bits at a margin of 2.25 bits, and 3.25 to 4.25
       bits at 3.25 bits. The worst place at 3.25 bits thus leaves the room
       of the best place at 2.25 bits. The long runs sweep ``f`` (coefficients
       scaled by 2^(i/8)), but the bursts are the 64 block phases of
       ``tx_peak_study.py`` on the 100 m channel at one scale, so one ``f``.
       There 2.25 bits saturated 4 (5G) and 8 (2.5G) phases with up to 18.6
       and 41.4 ADC LSB rms of added error. If that ``f`` gave 2.25 bits a
       room of ``r`` bits, those bursts fit at the worst ``f`` of 3.25 bits
       only if they overshot by less than 2^(3.25 - r), which is 1 where ``r``
       is 3.25. A link at another cable, AGC gain or echo level can sit
       there. The changed note also drops the statement that closed R53 (the
       rule is sized for scrambled levels, and a tone can still saturate a
       block with or without quiet blocks before it). Bursts on the 10 m
       channel, and a tone after random levels without quiet blocks (10 of
       16 phases at 1.25 bits), were not run at 3.25 bits.
     - medium
     - Fixed in the text. The bursts were run with the coefficients scaled
       by 2^(i/8), i = 0 to 7, at both rates on both channels. No phase
       saturated, but the largest burst block came to 0.999 (5G) and 0.998
       (2.5G) of full scale on the 10 m channel at the worst place, and the
       filter bank note and ``fbank_output_saturation`` now say that such a
       tone on a short cable has almost no headroom. The sentence on
       scrambled levels and tones is back. The tone after random levels
       without quiet blocks was not run at 3.25 bits.
     - ``python3 dv/model/fbank_wide_study.py --burst-scales``;
       ``top_tx_peak_100m_5g_s1`` and ``top_tx_peak_100m_2g5_s1`` (the
       bursts in the link, known issues, fbank_output_saturation); not run
       for this review
   * - R59
     - No test named in the change reaches the bits that it adds. The path
       bench and ``xform_path_bittrue_s1`` run a 19-bit path,
       ``tb_abt_xform`` drives 16-bit output spectra, and the canceller
       benches carry sums whose peaks stayed under 0.291 of full scale in
       the long runs. An output path left at 19 bits in one delay line or
       pairing-buffer word, or a 16-bit field left in ``out_stream_t``, can
       pass every listed test. The saturation to +-(2^17 - 32) is new at
       both ends. The filter bank note says that the update scenarios include
       saturated blocks, which at a margin of 3.25 bits they may no longer
       do, and no vector is said to reach either end.
     - medium
     - Fixed. The unit bench drives the output spectra at four scales up to
       +-(2^17 - 32) and one block with every component at that limit,
       against ``numpy.fft``, in the simulator and under Verilator. The
       canceller vectors reach both ends of the saturation in every
       scenario, and their generator fails if one does not. An output path
       (18-bit input, 20-bit core) is checked bit for bit against the model
       on the sign patterns of R60 and other inputs at +-(2^17 - 32), and a
       19-bit core fails it on the first pattern.
     - ``xform_unit_s1``, ``xform_unit_s2``, ``xform_unit_2g5_s3``,
       ``xform_path_wide_bittrue_s1``, ``canceller_fbank_s1`` and the update
       scenarios; not run for this review
   * - R60
     - The transform note gives 386,624 as the largest word inside the core
       for inputs at the corners of the 18-bit range. Worked from the note's
       arithmetic, the first butterfly on core inputs 17 and 49 reaches
       447,288 with bins 15, 17, 47 and 49 at the corners (447,179 inside
       +-(2^17 - 32)). The largest merge word agrees (523,968, and 523,840
       inside the saturation). A check built on the note's figure fails on a
       legal input. The argument also bounds the merge per component and the
       core by magnitude. A W8 or W64 rotation can raise a component by up to
       the square root of 2 over the largest component at its input, so the
       component bound alone leaves 4 x 2^17 x 1.41 possible. The bound holds
       because the merge result's magnitude is at most ``|a| |1 + u| + |b|
       |1 - u|``, which is 4 times the input limit, and the note does not
       give that step. No core word reaches 2^19.
     - low
     - Fixed in the text. The transform note (Arithmetic) bounds the merge
       result's magnitude by ``|a| |1 + u| + |b| |1 - u|`` and gives 523,840
       and 447,179 (first butterfly) inside +-(2^17 - 32), the figures of
       the computation above.
     - ``model_xform``, which works the bound per word and fails at
       2^19 - 64; not run for this review
   * - R61
     - The change removes evidence that R52 to R54 and the known issue cite:
       the rate of saturated blocks per margin from 1.0 to 1.5 bits, the
       error that each added, the SILENT and TIMING probe figures, the other
       rules weighed and the statement that the rule is sized for scrambled
       TX. The new text still extrapolates from the removed table (the rate
       divided by about 4 per eighth of a bit). ``fbank_output_saturation``
       still gives the margin as 1.25 bits, cites the section Wider output
       word, which is gone, and calls the word not built. For no saturated
       block in 8,355,840 it gives "below 1.2e-7 per pair block or 0.75 a
       second at 5G by count", but none observed bounds the rate only under
       3.6e-7 (2.2 a second at 5G) at 95 %, as the removed table gave for
       1.5 bits. The new text also makes 5.4 ADC LSB rms of added error the
       freeze threshold of any pair. That figure came from one pair of
       ``top_retrain_trained_100m_2g5_s2`` at 2.5G and that pair's jump
       level.
     - low
     - Fixed in the text. The rate table with the 95 % bound (below 3.6e-7
       per pair block, 2.2 a second at 5G) and the caveat are back in the
       filter bank note (Sudden peaks), which no longer gives a freeze
       threshold, and ``fbank_output_saturation`` is written for the built
       word. The SILENT and TIMING probe figures stay in R54 only.
     - none (text)
   * - R62
     - Fine output in blocks that ``s_peak`` sets. The 16-bit fine output
       rests on the estimate lying far below the full scale of its spectrum.
       Where ``s_peak`` sets the shift, the previous peak now leaves at 2^15
       to 2^16 and the block may grow to 2^17 - 32 unsaturated. The fine
       output is twice the normalized inverse in input LSB, so it saturates
       at a time point of 16,384 input LSB. In 20,000 blocks of a white
       Gaussian spectrum the largest kept time point was 0.116 of the
       largest spectral component on average and at most 0.252. A block
       that grows to 2^17 - 32 therefore saturated the fine output in 31 %
       of them, where with the 16-bit word's limit of 2^15 none came near
       it. ``s_peak`` sets the shift when the previous peak is 4.8 to 9.5
       times the level (1.2 to 2.4 before), as in ECHO and NEXT while the
       coefficients grow. The removed figure of 4,522 came from the level
       sweep and bursts, where the level sets the shift. A saturated fine
       point spoils one sample of ``r``, not the whole block.
     - low
     - Fixed in the text. The filter bank note gives the largest fine output
       over 400 blocks of the resolution case on both channels and rates,
       21,450 of 32,767 with ``s_peak`` setting every shift and 21,062 with
       the level, and says that a saturated point spoils one sample of
       ``r``. The long runs were measured after this review, and the
       transform unit note (Arithmetic, Fine output) gives them: no fine
       sample saturated in 534,773,760 settled samples each of DATA and PAM2
       codes (largest 5,155 and 3,943), a bound of 5.6e-9 per sample at 95 %,
       and the first 64 blocks after a start reached 28,143.
     - ``python3 dv/model/fbank_wide_study.py --fine`` (400 blocks) and
       ``--fine-rates 524288`` (long runs, model only)
   * - R63
     - Figures that disagree or are stale. The new table gives the
       resolution case of ``canceller_resolution`` with the 16-bit word at
       1.25 bits as 59.4 and 58.9 dB (lowest pair), and the Tests section
       gives the same test's lowest pair as 59.8 and 59.2 dB "of make test",
       with no word on what differs. That table, the output exponent of -1
       to 0 and the estimate LSB of 1/4 to 1/2 ADC LSB are those of the
       16-bit rule. "Synthesis gives the measured figures", but both notes'
       Synthesis sections hold only the figures of aea4db1, and the transform
       note's register count (31,724 delay-line bits, 17,252 pairing-buffer
       bits) is for 19-bit cores. The design note (Dataflow) still passes
       every spectral stream as ``xf_stream_t``. A cell of the new table
       ("-10.55, 46.4") has no unit.
     - low
     - Fixed in the text. ``canceller_resolution`` was run on the change
       (output exponent -1, lowest pair 60.6 dB at 5G and 59.5 dB at 2.5G),
       and the study's case is given as 24 blocks against the test's 120.
       Both notes give the synthesis of the unit alone with the change (the
       transform unit 41,277.6 um^2), the transform note gives the register
       counts of the 20-bit cores, the design note names ``out_stream_t``,
       and the cell has its unit.
     - ``canceller_resolution``, the synthesis step of ``make pnr-xform``
       and ``make pnr-fbank``; not run for this review
   * - R64
     - Merge, inner saturation, rounding into the canceller sum, forced-zero
       block, reset, restart and rate change. The largest merge word is
       523,840 inside +-(2^17 - 32) and 523,968 over the whole 18-bit range,
       both under 2^19 (R60). The inner saturation is therefore margin, and
       no 18-bit input can wrap a core word. ``floor((L + 416) / 128) - b -
       16`` equals the old ``floor((L + 160) / 128) - b - 14``, and
       ``s_peak`` is 2 lower, so on the same sums the shift never exceeds the
       16-bit rule's and its output step is never coarser. The output
       exponent stays in -7 to 9 and the fine exponent in -8 to 8, so the
       canceller sum's shift of ``exp + 4`` and its 16-bit saturation are
       unchanged. A 32-bit sum gives ``s_peak`` at most 15, under the clamp.
       The forced block after reset sends zero data at shift 8 and enters
       neither prediction. A restart does not reset the prediction, and the
       rate changes only at a training start (R56). Nothing in the width
       depends on the rate. The port and format tables (filter bank Ports
       and Formats, transform unit Ports, Path variants and Arithmetic) agree
       on 18-bit output spectra, 20-bit cores, 40-bit pairing words and a
       16-bit fine output.
     - none
     - The specification answers them.
     - ``canceller_fbank_s1``, ``canceller_reset_s1``, ``model_bank``; not
       run for this review
   * - R65
     - Shared paths and snapshot. In training and DATA paths 4..7 run only
       output IFFTs. In RESTORE they run restore FFTs 0 to 3, and paths 8..11
       run 4 to 7. A restore point enters sign-extended as ``4d`` with two
       fraction bits, and with ``|d| < 2^15`` no word of a forward job
       exceeds 1.42 x 2^17, under 2^18. The 19- and 20-bit cores thus give
       the same words, and restore streams 0 to 3 are bit-identical to
       streams 4 to 7. The sum limit still keeps the split output within
       the bound of R26. Captures (paths 12 and 13), the FFE tap FFT and the
       TX and error FFTs keep 19-bit cores. The latency table is unchanged, so the
       179-cycle turnaround of paths 4..7 at the pass and ``restore_abort``
       hold if the wider core adds no register. The shift and the level are
       not part of the snapshot, and a restore keeps the level (R56).
     - none
     - The specification answers them.
     - ``canceller_snap_*``, ``canceller_restore_s1``, ``xform_unit_s1``
       (restore column); not run for this review
   * - R66
     - Resolution against the 50 dB requirement. The resolution case gives
       60.6 and 59.6 dB against 59.4 and 58.9 dB. The lowest ceiling of the
       level sweep stays at 57.7 dB, and its mean rises by 0.39 dB. The
       shift never exceeds the 16-bit rule's (R64), so on the same sums the
       ceiling falls only through a saturated fine output (R62). The link's
       52.7 dB on the 100 m channel at 5G (R57) sits well under this
       ceiling.
     - none
     - The specification answers it. The README's cancellation and slicer
       SNR figures were measured with the change (README, Measured results).
     - ``canceller_resolution`` (R63), ``top_link_master_5g_s1`` and
       ``top_link_master_2g5_s1``; not run for this review
