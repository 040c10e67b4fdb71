Known issues
============

The list holds the tests that fail, the targets that are missed and the features that are not
built yet, a line and a reason each. A test named here is still run by ``make test``, and its
failure is reported without failing the target. Each line leaves the list once its cause is
fixed.

============================  ==========================================================================
Test or target                Reason
============================  ==========================================================================
coverage                      Under Verilator the passing tests reach 96.8% of the RTL's line points (826 of 853) and 96.1% of its branch points (1,069 of 1,112), but the target fails. tb_abt_ram does not build, because a localparam takes $bits of a hierarchical reference. 15 tests fail under Verilator, among them most top-level link, reset and retrain tests and both snap_props tests. The four 5G scenarios of tb_canc_chain, which failed because their rate string came out as " 5g", now pass under Verilator, and the coverage figures above were not measured again since. The cover points cover_access_after_wait_low, c_startup_dfe and restore_dropped are never hit.
formal                        Five proofs pass (thp_swap, thp_bypass, snap_verify, snap_load, snap_owner, all unbounded). thp_model, which compares every precoder output with the wrap of the rounded feedback sum, times out at its bound of depth 40 after 150 s, so the target fails. The same property runs as an assertion in thp_props_s1 and thp_props_s2, which pass.
model_dd_training             Trained on its own decisions with the specified equalizer start-up and gears, the model leaves pair 1 of the 100 m channel at 5G (the pair with the 0.5 precursor) at 24.3 dB with 1,639 symbol errors in 8,192 in DATA. Its FFE has not converged at the end of EQ. The 2.5G and 10 m channels pass.
model_link_specified          With the specified formats and gears, trained on known levels, pair 1 of the 100 m channel at 5G ends at 24.8 dB with 968 symbol errors in 8,192 in DATA, and at 24.2 dB with the input range widened. Its FFE converges too slowly in EQ. The 2.5G and 10 m channels pass.
rxeq_ref100m_5g_s4            In blind training on the 100 m channel at 5G pair 2, whose two largest cursors are nearly equal, does not converge on this seed (9,910 wrong decisions) while the reference does. Seeds 1, 2, 3 and 5 make no wrong decision, and seeds 1 and 5 miss the MSE tolerance on pair 3 by up to 0.7 dB. The FFE is still converging at the end of the test.
rxeq_short10m_5g_s6           Passes in the simulator (mean -0.41 dB against the reference) but fails under Verilator, where the bench draws another vector seed and so trains on other noise and symbols. There pair 1 ends 1.80 dB below (better than) its floating-point reference, outside the 1.5 dB window, and the reference makes its last wrong decision at symbol 1,078. The hardware also came out 1.8 to 2.8 dB below the reference on the long 10 m runs of the receive equalizer note, and the cause of that gap is not found.
top_link_master_5g_s1         On the 100 m channel at 5G the link reaches 52.0 to 53.4 dB of cancellation at the end of NEXT but does not leave EQ with the FFE main tap at 10. At the end of the EQ state (4,096 blocks) the short-term MSE is -15.0, -12.0, -16.3 and -15.5 dB, so pair 1 (sampled beside a 0.5 precursor) misses the -14.1 dB threshold. Its LMS is held back by a mode of the joint FFE and DFE weights with a time constant of about 3 million symbols, and no step schedule or prefilter that we studied reaches the threshold within the state even in a linear bound (receive equalizer note, Start-up limit on the 100 m channel). Cancellation and symbol errors in DATA are therefore not measured at 5G.
top_link_master_short_s2      The outcome changed between two runs of the same seed that differed only by a diagnostic print in the testbench. In the failing run EQ ended in its first block, when pair 1's short-term MSE was -14.4 dB against a long-term -9.0 dB, and in DATA pair 1's cancellation fell to 45.1 dB from 52.0 dB at the end of NEXT (no symbol error in 22,299, the other pairs 52.2 to 52.7 dB). The least-squares FFE of that pair turns 12 of 65 bins beyond 90 degrees (3 for the other pairs), and without the error rotation (error_rotation) the DATA update points away from the solution in those bins. The earlier run passed with 52.7 dB on pair 1.
top_link_master_2g5_s1        On the 100 m channel at 2.5G the link reaches DATA with 54.6 to 56.6 dB at the end of NEXT, but pairs 1 and 3 make five symbol errors in DATA at 31.8 to 33.2 dB slicer SNR. No gear change, DC or AGC step, capture, tracking update or restart comes before them, and holding the DC estimate or the canceller tracking in DATA leaves the same five errors. The trained FFE and the exported precoder taps leave post-cursor ISI beyond the 24 precoder taps that alone limits the pairs to 32.4 to 34.1 dB, where the joint optimum of the same 32 FFE and 24 feedback taps reaches about 44 dB, so the equalizer training stops far from that optimum.
top_link_slave_p100_s1        Frequency lock comes 21.1 ppm from the offset. The DC estimates held in ECHO are -10.3 to -4.4 ADC LSB and cancellation at the end of NEXT is 38.2 to 47.2 dB (slave_dc_estimate). In TIMING the tracked offset moves from 103 to 191 ppm (slave_timing), and EQ then times out with every pair's MSE between -2.8 and -0.3 dB.
top_link_slave_m100_s2        Frequency lock comes 0.6 ppm from the offset. The DC estimates held in ECHO are -4.4 to -0.6 LSB and cancellation at the end of NEXT is 45.1 to 53.0 dB (slave_dc_estimate). In TIMING the tracked offset runs from -91 ppm to the loop's limit of +488 ppm and the state times out (slave_timing).
top_link_slave_0ppm_s1        With the partner at 0 ppm the timing loop runs to its negative limit in LISTEN (FREQ -524,287) and never locks (slave_timing).
top_link_slave_0ppm_s3        Frequency lock comes 3.8 ppm from the offset. DC estimates of 1.3, 7.4, -0.7 and -2.3 LSB held in ECHO give 52.0, 42.4, 52.8 and 49.9 dB at the end of NEXT, so the shortfall needs no frequency offset (slave_dc_estimate). In TIMING the tracked offset runs from 17 ppm to the +488 ppm limit and the state times out (slave_timing).
top_link_slave_2g5_p100_s4    At 2.5G the slave locks 1.0 ppm from the offset, holds DC estimates of -4.3 to 2.8 LSB in ECHO and reaches 45.4 to 49.9 dB at the end of NEXT (slave_dc_estimate). It reaches DATA, but pair A (the timing pair) makes 377 symbol errors at 21.8 dB slicer SNR, 2.3 dB under the model, pairs B and C make 2 and 1, and the link falls back to LISTEN after 16,448 symbols of DATA. The canceller sum's estimate_in_time assertion fires once after the rate change, as in top_link_master_2g5_s1.
slave_dc_estimate             The slave's cancellation shortfall comes from the DC estimate, not from the frequency offset or the clocking of the bench. A slave forms the estimate in LISTEN on the partner's signal, whose low frequencies (plant_through_tail) make the 4,096-symbol average wander by several LSB. The 32 AGC blocks remove only about 40 % of that, ECHO and NEXT hold the rest, and the canceller's floor follows the offset left in its error. On a copy of the bench, removing the partner's low frequencies raised top_link_slave_p100_s1 to 48.9 to 53.4 dB, and 8 LSB of offset added in ECHO and NEXT dropped top_link_master_5g_s1 from 52.1 to 53.1 dB to 39.7 to 43.6 dB.
slave_timing                  In the link the slave's timing loop runs to its limit in TIMING in every 5G run that gets there, and in LISTEN on seed 1 at 0 ppm (on a copy of the bench also at +30 and +200 ppm), while the timing bench locks within 0.3 ppm at 0 and +-200 ppm. The loop adapts together with the FFE and DFE in both states. On a copy of the bench, neither removing the partner's low frequencies nor sampling its true pulse at 32 phases per symbol (in place of the band-limited interpolation) cured the timing failures. At 0 ppm on seed 1 the phase code falls steadily from the start of LISTEN (-1 UI after 15,000 symbols, -7.8 UI after 45,000). The cause is not found. Under Verilator, whose random streams differ, the five slave runs show the same faults on other seeds (the loop at its limit in LISTEN or TIMING, DC estimates up to 9.6 LSB in ECHO with 33.5 dB on that pair), and the 2.5G run stops at the first estimate_in_time assertion.
plant_through_tail            The through responses of the channel files stop at 256 taps (128 at 2.5G) and drop the transformer's slow undershoot, whose sum is -4.3 times the main cursor at 5G. The plant's far-end path therefore passes DC, and the baseline wander of the full response (-18.7 dB of the main cursor at 5G, -20.4 dB at 2.5G) never reaches the design. Fractional sampling phases are the band-limited interpolation of symbol-spaced taps, with no excess bandwidth.
adc_offset                    The ADC model has no offset, so no top-level test checks that DC removal settles before ECHO. With a time constant of 4,096 symbols, the 32 AGC blocks would remove only about 40 % of a real offset.
synth                         The full design misses 400 MHz in synthesis: worst setup slack -420.7 ps in the snapshot CRC (a 204-bit row in one cycle), and -250 to -290 ps in the transform, filter bank and update multiply stages. Each unit meets timing after layout on its own (make pnr), but no full-chip layout was run.
pnr                           Layout runs unit by unit with port delays in place of the neighbours. The routed netlists are not yet proved equal to the RTL, and the gate-level test from an unknown start has not been run.
data_tracking_gain            In DATA the canceller adapts each bin at the tracking step times the FFE's gain in that bin, so bins where that gain is small track slowly and a bin with zero gain not at all. With taps -0.6, 1, -0.6 and step shift 3 the bins below the zero crossing rose only from 19.6 to 29.2 dB in 1,000 blocks (canceller_chain_data_dc_5g_s5). The 100 m link in DATA has not been measured with the rotation, because the 5G link does not reach DATA.
capture_length                Capture takes one partition per block through one capture stream, so a full 5G capture lasts about 58 blocks instead of the planned 28, with every loop frozen for that time. A second capture stream needs a port between the update and the transform unit.
ffe_main_tap                  The FFE main cursor is at tap 6, which leaves the pair sampled beside a large precursor above the EQ exit threshold at 5G. Tap 10 fixes it in the bench but needs SLICER_LAG and the 5G update timing moved by four symbols.
dc_removal_data               In DATA the DC estimate averages the raw ADC stream over 65,536 symbols and wanders within about one ADC LSB (seen from -0.9 to +0.9 LSB), so the whole-LSB offset it removes steps every few blocks. On the 100 m channel at 2.5G this takes pair 1 from 55.5 dB (estimate held in DATA) to 51.4 dB of cancellation in DATA. It causes no symbol error.
============================  ==========================================================================

Trained-link tests
------------------

These tests train with every register at its reset value except the rate, so they check signal
quality as well as ordering. The 100 m channel at 5G does not leave EQ yet, so they run on the
10 m channel at 5G and the 100 m channel at 2.5G, where the seed-1 runs fail before their corner
case because the link leaves DATA (freeze_lockup).

=================================================  ===========================================================================
Test or target                                     Reason
=================================================  ===========================================================================
top_retrain_trained_100m_5g_s1                     The target case. The 100 m link at 5G does not leave EQ (top_link_master_5g_s1), so no retrain is measured there. Pairs 0 and 1 ended EQ at -8.3 and -10.7 dB.
top_retrain_trained_10m_5g_s1                      The restore reaches DATA in 1,270 cycles (limit 1,536), but over symbols 3,072 to 4,095 after the first DATA cycle the MSE of pairs 1 and 2 is 4.5 and 6.5 dB above the 4,096 symbols before the request (slicer error 4.8 and 6.9 dB), against 1 dB, and pair 1 then makes 13 symbol errors in 8,192 (restore_mse). Under Verilator, whose random streams differ, the restore takes 1,257 cycles and pairs 1 to 3 come back 2.8 to 5.5 dB worse.
top_retrain_trained_100m_2g5_s1                    The link leaves DATA 250 blocks after training, before any capture (freeze_lockup). Seeds 2 and 3 of the same run were tried: seed 3 fails the same way, and seed 2 keeps pair 0 at -4.7 dB (eq_exit_dip) and restores in 2,296 cycles with pairs 1 and 3 1.7 to 1.8 dB worse, then fails its post-restore check.
top_cable_swap_trained_10m_5g_s1                   The swap to the 100 m cable is caught (MSE check fails, fallback to LISTEN, no second restore), but the relink on the 100 m cable at 5G does not leave EQ (top_link_master_5g_s1). The relink waits out EQ, so the run takes about 6 minutes under Verilator.
top_cable_swap_trained_100m_2g5_s1                 The 100 m link at 2.5G leaves DATA before the capture (freeze_lockup), so the swap is not reached.
top_clip_burst_trained_10m_5g_s1                   The clipped pair freezes, the link makes no symbol error after the short burst, and the long burst restores the link without an error after the restore window. It fails because other pairs freeze on their own in 58 STATUS reads (data_mse_swing), the link leaves DATA 250 blocks into the long burst instead of 256, and the capture after the bursts finds no healthy boundary in 120 blocks. Under Verilator the clipped pair 0 also makes 4 symbol errors in the 8,192 symbols from 512 after the short burst.
top_clip_burst_trained_100m_2g5_s1                 The 100 m link at 2.5G leaves DATA before the burst (freeze_lockup).
top_mse_jump_trained_10m_5g_s1                     The held pair freezes 322 cycles after its MSE jump starts, no symbol error follows, and the long jump retrains at 262 blocks and restores cleanly. It fails because other pairs freeze on their own during the short jump (data_mse_swing) and the held pair is still frozen 20 blocks after it ended.
top_mse_jump_trained_100m_2g5_s1                   The 100 m link at 2.5G leaves DATA before the jump (freeze_lockup).
top_retrain_capture_trained_before_10m_5g_s1       The old snapshot is restored in 1,217 cycles, but pair 1 then makes 70 symbol errors in 8,192 at -8.7 dB after the restore window (restore_mse). It passes under Verilator, whose random streams differ (1,217 cycles, no symbol error).
top_retrain_capture_trained_at_10m_5g_s2           The link leaves DATA for LISTEN while it settles after training, with the freeze-limit and fallback interrupts raised (freeze_lockup). It passes under Verilator, whose random streams differ (1,280 cycles, no symbol error).
top_retrain_capture_trained_after_10m_5g_s3        Pair 3 was frozen when the capture was commanded (data_mse_swing), so the boundary that the bench expects was not healthy and the request found no capture running. The old snapshot was then restored in 1,279 cycles, and pair 1 made 11 symbol errors after the restore window.
top_retrain_capture_trained_at_100m_2g5_s2         The request in the boundary cycle restores the old snapshot in 2,304 cycles, but pair 0 left EQ on a dip (eq_exit_dip) and makes 7,097 symbol errors in 8,192 after the restore window. Under Verilator the capture before the test finds no healthy boundary in 120 blocks.
top_retrain_rate_down_trained_10m_s1               It passes in the simulator. Under Verilator, whose random streams differ, pair 1 makes 2 symbol errors in 8,191 at -11.7 dB after the relink at 2.5G on the 10 m cable.
top_retrain_capture_trained_rate_after_10m_5g_s3   It passes in the simulator. Under Verilator the request with the new rate spends one block in RESTORE and falls back as specified, but STATUS.SNAP_VALID stays set afterwards. That is the outcome when no capture was running, so the boundary was probably not healthy (data_mse_swing). The bench cannot see whether a capture started, and this was not confirmed.
top_snap_corrupt_trained_100m_2g5_s1               The 100 m link at 2.5G leaves DATA before the capture (freeze_lockup).
freeze_lockup                                      The long-term MSE holds while its pair is frozen (receive equalizer note, MSE), and the jump check compares the short-term MSE with it, so a pair whose MSE settles more than MSE_THRESH.JUMP above the held value never thaws, and the freeze limit then raises a retrain. On the 100 m channel at 2.5G (seeds 1 and 3) pair 0 froze on entry to DATA with its long-term MSE held at 0x1888 and 0x1D4E while its MSE stayed at 0x2944 to 0x4BFF, and after 256 blocks the link fell back to LISTEN, with no snapshot to restore.
eq_exit_dip                                        EQ ends once every pair's 128-symbol MSE is below MSE_THRESH.EQ, so a pair can leave on a short dip while its long-term MSE is far higher. On seed 2 at 2.5G on the 100 m channel pair 0 left EQ at -14.8 dB with a long-term -4.4 dB and ran at -4.8 dB in DATA. A probe of top_link_master_2g5 on seed 2 (not in the list) left EQ with pairs 1 and 2 at -5.2 and -7.1 dB long-term, made 7,600 and 1,804 symbol errors and fell back after 16,448 symbols of DATA.
data_mse_swing                                     With no disturbance, the short-term MSE of a 10 m link at 5G in DATA moved between 0x021B and 0x0C7D on pair 0 and between 0x0691 and 0x2D75 on pair 1 in consecutive reads 50 blocks apart, far beyond the 12 % scatter that the MSE_THRESH.JUMP default assumes. Some pair was frozen by the jump check in 7 of 8 such reads, so other pairs freeze during a clip or jump on one pair and most capture boundaries are unhealthy. The cause is not found.
restore_mse                                        After a fast retrain on an unchanged 10 m channel at 5G, one or two pairs come back 4.5 to 6.9 dB worse than before the request, where the MSE moved by at most 2.7 dB over the 4,096 symbols before that without an event. The restored pair can then make symbol errors after the post-restore check has passed.
=================================================  ===========================================================================
