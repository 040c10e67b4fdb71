Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added cases R11 to
R15. Each row gives the failing case, its severity, the fix, and the test or
run that covers it. Where that test does not exist yet, the row says so.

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
       ``top_retrain_capture_trained_at_100m_2g5_s2``, which fail, see the
       known issues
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
       phases); two of the 2.5G phase tests fail, see the known issues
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
       lock at the frequency limit), ``timing_search_s1`` and
       ``timing_guard_s1``. In the simulator the four 5G slave runs at +100,
       -100 and 0 ppm lock in LISTEN and reach 50 dB at the end of NEXT on
       every pair, and ``top_link_slave_2g5_p100_s4`` 50.5 dB and DATA.
       Under Verilator, on an earlier tree, the -100 ppm run did not lock
       and one 0 ppm run locked falsely. The four 5G slave runs fail in EQ,
       see the known issues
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
       full training.
     - ``top_restore_recheck_s1``, ``top_cable_swap_s1``; with the register
       defaults and a relink on the new cable
       ``top_cable_swap_trained_10m_5g_s1`` and
       ``top_cable_swap_trained_100m_2g5_s1``, which fail, see the known issues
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
       band edge), ``canceller_chain_data_dc_2g5_s7``; the 100 m link in
       DATA is not measured yet
   * - R12
     - A fallback sent the sequencer to AGC and ECHO on a block count while the
       partner still transmitted, so the far-end signal became noise in the
       echo error.
     - high
     - Every fallback silences TX and sends a slave to LISTEN and a master to
       IDLE. Training starts again only on a command given once the partner is
       silent. Rate changes apply on entry to LISTEN too.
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
