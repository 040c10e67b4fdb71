Known issues
============

The list holds the tests that fail, the targets that are missed and the features that are not
built yet, a line and a reason each. A test named here is still run by ``make test``, and its
failure is reported without failing the target. Each line leaves the list once its cause is
fixed.

============================  ==========================================================================
Test or target                Reason
============================  ==========================================================================
coverage                      Every bench built under Verilator on the tree before the last merges of this landing, where the passing tests reached 96.45% of the RTL's line points (843 of 874) and 96.13% of its branch points (1,094 of 1,138) and every cover point but cover_access_after_wait_low was hit; that point has since been rewritten to the first access after CORE_WAIT_LOW and is hit in regs_s1 and regs_s2 under Verilator. On the final tree make coverage fails: the top-level bench, which now carries the trained-link, precode-phase and partition tests, did not finish its Verilator build within the runner's 30-minute limit on a machine loaded with other runs, so no top-level test ran under Verilator there and the totals were not measured. Splitting the top bench's test dispatch is the remedy we expect to need.
formal                        Two proofs do not decide, so the target fails. The induction step of thp_model (depth 2), which ties each precoder code to its feedback sums, is still open after 200 s. Its model and back-to-back link run as assertions in thp_props_s1 and thp_props_s2, which pass, and their arithmetic is proved by thp_algebra. The bounded proof snap_capture_crc (depth 40) does not get past step 28 in 240 s, and the same CRC check passes in snap_props_5g_s1 and snap_props_random_s4. The bound of snap_capture (depth 80) reaches no canceller record and no write of the mark.
model_dd_training             Trained on its own decisions with the specified equalizer (main tap 10) and gears, the model times out in EQ on the 100 m channel at 5G after 4,096 blocks, because pair 1 (the pair with the 0.5 precursor) stays near -12.6 dB MSE against the -14.1 dB exit threshold. The 2.5G and 10 m links pass.
model_link_specified          Trained on known levels with the specified equalizer (main tap 10), formats and gears, the model times out in EQ on the 100 m channel at 5G after 4,096 blocks with pair 1 near -12.3 dB MSE against the -14.1 dB exit threshold, and near -12.5 dB with the input range widened. The 2.5G and 10 m links pass.
rxeq_ref100m_5g_s4            In blind training on the 100 m channel at 5G pair 2, whose two largest cursors are nearly equal, does not converge on this seed (9,910 wrong decisions) while the reference does. Seeds 1, 2, 3 and 5 make no wrong decision, and seeds 1 and 5 miss the MSE tolerance on pair 3 by up to 0.7 dB. The FFE is still converging at the end of the test.
rxeq_ref100m_2g5_s5           Passes in the simulator but fails under Verilator (make coverage), where the bench draws another vector seed: pair 1 ends outside the 1.5 dB window around its floating-point reference. Seen first with the FFE main tap at 10, and the cause is not found.
rxeq_short10m_5g_s6           Passes in the simulator (mean -0.41 dB against the reference) but fails under Verilator, where the bench draws another vector seed and so trains on other noise and symbols. There pair 1 ends 1.80 dB below (better than) its floating-point reference, outside the 1.5 dB window, and the reference makes its last wrong decision at symbol 1,078. The hardware also came out 1.8 to 2.8 dB below the reference on the long 10 m runs of the receive equalizer note, and the cause of that gap is not found.
top_link_master_5g_s1         On the 100 m channel at 5G the link reaches 52.0 to 53.4 dB of cancellation at the end of NEXT but does not leave EQ with the FFE main tap at 10. At the end of the EQ state (4,096 blocks) the short-term MSE is -15.0, -12.0, -16.3 and -15.5 dB, so pair 1 (sampled beside a 0.5 precursor) misses the -14.1 dB threshold. Its LMS is held back by a mode of the joint FFE and DFE weights with a time constant of about 3 million symbols, and no step schedule, prefilter, decision delay, gradient weighting or decoupling of the FFE from the DFE that we studied gives pair 1 margin below the threshold within the state even in a linear bound (receive equalizer note, Start-up limit on the 100 m channel and Adaptation schemes against the EQ state). Cancellation and symbol errors in DATA are therefore not measured at 5G.
top_link_master_short_s2      EQ ends in its first block, when pair 1's short-term MSE is -14.4 dB against a long-term -9.0 dB, and pair 1 then makes one symbol error 42 symbols after the partner's first precoded symbol (code 0 for 15, at the edge of the modulo). The same error came before the DC change of the converter interface, which removed a second one and the fall of pair 1's cancellation in DATA. Cancellation in DATA is 51.5 to 53.4 dB per pair against 50.5 to 52.0 dB at the end of NEXT. The outcome of this seed changed before with only a diagnostic print in the testbench.
top_link_master_2g5_s1        On the 100 m channel at 2.5G the link reaches DATA with 54.6 to 56.6 dB at the end of NEXT, but pair 1 makes five symbol errors in DATA at 32.9 dB slicer SNR (under Verilator pair 0 makes 3 and pair 1 26, at 34.2 and 30.2 dB). No gear change, DC or AGC step, capture, tracking update or restart comes before them, and holding the DC estimate or the canceller tracking in DATA leaves the same five errors. The trained FFE and the exported precoder taps leave post-cursor ISI beyond the 24 precoder taps that alone limits the pairs to 32.4 to 34.1 dB, where the joint optimum of the same 32 FFE and 24 feedback taps reaches about 44 dB, so the equalizer training stops far from that optimum. EQ ends at the first block end at which every pair's short-term MSE is under the threshold, and the exported taps are then fixed. In the floating-point equalizer with the register defaults that came at EQ block 383 with pair 1 at -10.4 dB over the last 2,048 symbols, so faster loops alone move the exit and not the MSE at it (receive equalizer note, Adaptation schemes against the EQ state).
top_link_slave_p100_s1        The timing loop runs to its limit in LISTEN and never locks (FREQ 521,658 LSB after 262,400 symbols against -107,374), because at +100 ppm the proportional path alone cannot hold the phase on the narrow late side of the detector (slave_timing). Before the loop was kept from locking at its limit, the run went on and reached 51.9 to 53.4 dB at the end of NEXT.
top_link_slave_m100_s2        Frequency lock comes 0.5 ppm from the offset after 95,232 symbols of LISTEN, and cancellation at the end of NEXT is 51.0 to 52.9 dB. In TIMING the tracked offset stays between -109.5 and -95.3 ppm. EQ then times out with MSE -2.5, -5.4, -6.0 and -30.0 dB, which we have not separated from the EQ start-up fault of top_link_master_5g_s1.
top_link_slave_0ppm_s1        Frequency lock comes 1.0 ppm from the offset after 17,152 symbols of LISTEN, and cancellation at the end of NEXT is 50.6 to 53.2 dB. In TIMING the tracked offset wanders between -4.5 and 3.7 ppm, lock is held in 17 of 240 samples but not when the state's schedule ends, and TIMING times out (slave_timing).
top_link_slave_0ppm_s3        Frequency lock comes 0.4 ppm from the offset after 112,704 symbols of LISTEN. Cancellation at the end of NEXT is 51.5, 49.9, 53.5 and 52.6 dB, so pair B misses 50 dB by 0.1 dB with a DC estimate of -1.75 LSB held (dc_estimate_spread). TIMING tracks -4.3 to 2.8 ppm, and EQ times out with MSE -3.1, -0.4, -6.5 and -5.6 dB.
top_link_slave_2g5_p100_s4    At 2.5G the slave locks 0.8 ppm from the offset, reaches 55.0 to 56.5 dB at the end of NEXT, tracks 98.1 to 101.2 ppm in TIMING and reaches DATA. Pair A (the timing pair) makes no symbol error at 33.5 dB slicer SNR and pairs B and D none, but pair C makes 5,159 errors at 24.1 dB from the first DATA symbols, and the link falls back to LISTEN after 16,448 symbols of DATA. The cause on pair C is not found. The model SNR reads 24.1 dB on every pair. The canceller sum's estimate_in_time assertion fires once after the rate change, as in top_link_master_2g5_s1.
dc_estimate_spread            Both roles form the DC estimate in AGC on the local echo, whose low frequencies leave a spread of about 1 LSB (up to 1.75 LSB seen), and ECHO and NEXT hold it in the canceller error (about 2 dB at 1.75 LSB). Trimming the estimate on the mean of the cancelled signal in ECHO and NEXT removed the spread in the slave runs but cost top_link_master_5g_s1 1.7 and 2.8 dB on two pairs, so it was not kept (converter note, DC removal).
slave_timing                  Found and fixed in the link: the training detector sat behind the FFE and DFE, where it has no slope; the integrator wound up on the first phase error and the decisions then slipped; TIMING tracked on an equalizer that had just restarted; the 2.5G steps were half size once the code moved to clk_i cycles (timing note). Open: at +100 ppm the loop still slips in LISTEN, because the Mueller-Muller zero of the 100 m pulse lies about 0.2 symbol past its peak and the decisions slip about 0.5 symbol past it. Moving the zero with a share of y(n) a(n) or a weight of 3/4 on the postcursor product biased the loop while the decisions were still wrong, and doubling the detector gain made the 0 and -100 ppm runs fail. In TIMING the frequency wanders by about 4 ppm. Under Verilator only top_link_slave_0ppm_s1 was repeated, before the lock test at the frequency limit: it locks 0.6 ppm from the offset, reaches 52.0, 49.7, 53.6 and 51.5 dB at the end of NEXT (1.75 LSB of DC held on pair B, dc_estimate_spread), tracks -5.7 to 4.3 ppm in TIMING and times out in EQ.
timing_ring_m200ppm_s1        Passes in the simulator but fails under Verilator, whose noise differs: lock rises after 87,040 symbols and falls again before the end of acquisition with the ring gear (18 degrees of phase margin). It failed the same way before the changes to the loop (lock rose after 75,776 symbols and fell).
top_deskew_50ns_s1            Passes in the simulator but fails under Verilator (make coverage), where pair 1 makes 4 symbol errors in DATA on the 10 m channel. Its slicer SNR there is 31 to 33 dB in both simulators (seeds 1 to 4), low enough that errors come and go with the random stream, the limit of top_precode_skew_s1. Verilator seed 3 fails too, and top_precode_skew_s1 passes under Verilator.
top_random_init_s3            Passes in the simulator but fails under Verilator (make coverage), with pready_o high at the first pclk_i edge while presetn_i is low. When the random start leaves the output of the APB reset synchronizer low, the flops it clears see no falling edge and keep their random values until that edge, although the hardware clears them at once. The simulator fails the same way with seeds 4 and 7.
synth                         make synth meets 400 MHz (worst setup slack 84.7 ps, the update's capture stream) only with synthesis built for 85 % of the period and a fan-out limit of 16. At the default aim the same RTL missed by 25 to 40 ps in the single-cycle multipliers of the transform unit, filter bank and update, which cannot be split further without changing the canceller latency.
pnr                           Layout runs unit by unit with port delays in place of the neighbours. Every unit was laid out from the RTL of commit 58be066 and passes, but other branches are changing the RTL of u_rxeq, u_update, u_snap, u_xform, u_timing and u_seq, so their rows go stale when that lands. Hold slack after routing is thin in u_fbank (0.4 ps) and u_xform (2.3 ps), because detailed routing takes up to 14 ps back after the last hold repair and the flow repairs nothing after it. make eq proves every routed netlist equal to its RTL but that of u_ecsum, where the proof ended with no answer (no relation between the registers was found, with the reset left unnamed), and the proof of u_regs leaves its clock crossings unchecked. The gate-level test from an unknown start has not been run.
plant_through_tail            The through responses of the channel files stop at 256 taps (128 at 2.5G) and drop the transformer's slow undershoot, whose sum is -4.3 times the main cursor at 5G. The plant's far-end path therefore passes DC, and the baseline wander of the full response (-18.7 dB of the main cursor at 5G, -20.4 dB at 2.5G) never reaches the design. Fractional sampling phases are the band-limited interpolation of symbol-spaced taps, with no excess bandwidth.
adc_offset                    The ADC model has no offset, so no top-level test checks that DC removal settles before ECHO. With a time constant of 4,096 symbols, the 32 AGC blocks would remove only about 40 % of a real offset.
data_tracking_gain            In DATA the canceller adapts each bin at the tracking step times the FFE's gain in that bin, so bins where that gain is small track slowly and a bin with zero gain not at all. With taps -0.6, 1, -0.6 and step shift 3 the bins below the zero crossing rose only from 19.6 to 29.2 dB in 1,000 blocks (canceller_chain_data_dc_5g_s5). The 100 m link in DATA has not been measured with the rotation, because the 5G link does not reach DATA.
data_tracking_step            With the reset value of SHIFT_TRACK (18) the canceller tracking in DATA changes nothing that the link tests measure. On copies of the RTL, stopping the canceller updates in DATA moved the DATA cancellation of top_deskew_50ns_s1 by at most 0.3 dB. Written through the gear registers, a tracking shift of 12 took that test from 51.4 to 52.3 dB at the end of NEXT to 39.6 to 45.1 dB in DATA, and 10 to 27.2 to 35.2 dB, as the gradient noise of the slicer error would. At shift 12 a slicer error taken one symbol late gave within 0.9 dB of the same figures, so these runs cannot show that the slicer error is aligned to its block.
capture_length                A full 5G capture ends 2,170 cycles (33.9 blocks) after its boundary (canceller_snap_full_5g_s3, 2,172 cycles in top_snap_window_busy_s1), not within the planned 28 blocks, with every loop frozen for that time. Capture now uses both constraint paths, but the constraint FFT path can join only when the last constraint launched before the boundary has left it (184 + 115 + 64 cycles after its launch), which is the sixth job block, and the last records leave the transform unit about three blocks after their sweep. 56 partitions at two per block and that tail alone take about 31 blocks.
top_model_short_5g_s1         Passes under the simulator. Under Verilator, which draws other noise, pair 1 of the 10 m link at 5G ends at 32.3 dB slicer SNR (the model gives 32.25 dB on the same samples) and makes one symbol error in DATA, 747 symbols after the partner's first precoded symbol (code 15 for 0, at the edge of the modulo). Its cancellation in DATA is 51.9 to 52.4 dB per pair against 50.9 to 52.7 dB at the end of NEXT. This entry gave 30.0 dB and 7 symbol errors before the DC change of the converter interface, and that RTL was not run again under Verilator.
agc_gear                      The AGC adapts only in its first gear (2^-6), because LIMIT.AGC_BLOCKS (32) equals the first gear's length of GEAR_AGC, so its final gain is one sample of a noisy loop. Replaying top_link_master_2g5_s1, the model's gain over TIMING has a standard deviation of 53 to 84 codes around 435 to 463, and the block ended at 311, 292, 253 and 502. A slave's pair A, whose main tap is pinned, takes that error into its main cursor.
dfe_self_lock                 In the model's decision-directed training on the 100 m channel at 5G with the main tap at 14 and seed 1, pair 2 ended EQ with every FFE tap at zero and a DFE that reproduces its own decisions, at -58 dB MSE (-96 dB with the first gear held through EQ). Such a pair passes the EQ exit check while it ignores the partner. Seen in two of thirteen runs on that channel (main taps 10, 12 and 14, seeds 1 to 4). In the equalizer study, with a DFE step of 2^-8 from the blind start (GEAR_DFE SHIFT0 of 8), three of the four pairs of the floating-point equalizer at 5G locked onto their own decisions, with an error below -200 dB and so below the EQ exit threshold. Nothing in the design detects such a lock. The register defaults (2^-11) did not lock on the same input (receive equalizer note, Adaptation schemes against the EQ state).
top_parts_10m_5g_s1           On the 10 m channel at 5G with ECHO_PARTS 7 the link reaches DATA, and the snapshot holds exactly the active records. In the simulator pair 3 reaches 49.0 dB in DATA, where the echo beyond 448 taps alone allows 53.6 dB in that window (echo_parts_10m), and pair 1 makes 15 symbol errors at 31.9 dB slicer SNR, as pair 1 of the 10 m link does in top_model_short_5g_s1. Under Verilator every pair reaches 50.7 to 52.7 dB with no symbol error. Both enter DATA 1,249 cycles after the retrain request and then fail as in restore_cancellation.
top_parts_10m_2g5_s2          On the 10 m channel at 2.5G with ECHO_PARTS 7 (all four 2.5G partitions) one pair drops from about 55 dB at the end of NEXT to 45 dB in DATA, with the DATA-mode drop of top_link_master_2g5_s1 (pair 3 and 4 symbol errors on pair 2 in the simulator, pair 2 and 33 symbol errors on pair 1 under Verilator). The fast retrain takes 2,200 to 2,230 cycles to DATA and fails as in restore_cancellation.
top_parts_2g5_below_s4        Two partitions at 2.5G (ECHO_PARTS 4), below what the cable needs, so the 50 dB target is not checked (echo_parts_10m). In the simulator cancellation in DATA is 54.2, 50.5, 50.4 and 41.7 dB against 58.8, 51.9, 51.9 and 41.7 dB that the echo beyond 128 taps allows in that window, with no symbol error. Under Verilator it is 52.1, 48.1, 42.9 and 38.3 dB against 55.2, 50.9, 48.9 and 38.8 dB, and pair 2 makes 7 symbol errors at 29.8 dB. Both fail on the fast retrain (restore_cancellation).
restore_cancellation          After a fast retrain of the 10 m link with register defaults, the restore loads its set and DATA is entered in time, but every pair then makes symbol errors with pcs_rx_valid_o high from the first DATA symbol on (129 to 2,098 per pair in top_parts_10m_5g_s1 in the simulator), and cancellation 4,096 symbols later is 20 to 26 dB, where DATA had 50 to 53 dB before the request. The restore itself now writes every pair's coefficients within 48.9 to 53.8 dB of those at the capture (41.5 to 42.4 dB before the records were normalized), and over DATA symbols 288 to 800 after the restore cancellation is 47.5, 39.6, 50.1 and 46.4 dB. About 12 blocks into DATA the coefficients start to drift, and 8 blocks later they match the captured set only to 26 to 30 dB, so the update that resumes after the restore drives them away. A copy of the design whose loops run at shift_track instead of shift1 after a restore keeps them within 48.8 to 54.4 dB and reaches 50.6, 51.5, 51.0 and 47.7 dB after the restore, with the MSE of pairs 0 and 3 still 3.5 and 3.8 dB above its value before the request and the same 129 to 163 symbol errors per pair. The symbol errors start before that drift, so their cause lies outside the canceller coefficients. The FFE taps, AGC gains and DC offsets at DATA entry equal those at the capture, and the frequency term is zero on this master link. Seen in the simulator and under Verilator, with 7 and 8 echo partitions at 5G and with 2 and 4 at 2.5G. The retrain corner tests open the MSE thresholds and check neither symbol errors nor cancellation after a restore.
echo_parts_10m                The echo of the 10 m channel files does not end with the cable. The slow undershoot of the hybrid leakage fills the whole span, so the echo beyond 7, 6 and 5 partitions lies only 52.6, 47.4 and 44.7 dB under pair 3's echo and NEXT at 5G, and beyond 3 of 4 partitions 44.6 dB at 2.5G (white TX, whole response). ECHO_PARTS 7 is the fewest counts that leaves every pair above 50 dB before adaptation, and at 2.5G it still gives all four partitions, so no reduced 2.5G count can meet the target on this channel.
inactive_partitions           No port shows the coefficients of an inactive partition. The partition tests see them only through the snapshot, whose inactive records must keep what was written before, and through cancellation that must stay within 2 dB of what the echo beyond the active taps allows in the same window. That bound is below the floor of the active partitions, and so catches an inactive partition that adapts, only for pair 3 at 2.5G with two partitions (top_parts_2g5_below_s4).
model_link_wide_input         With the equalizer input widened to +-64 levels, the model times out in EQ on the 100 m channel at 5G as in model_link_specified (pair 1 near -12.5 dB MSE). The test passed while the model kept EQ at a fixed 960 blocks and had no MSE jump freeze.
top_precode_phase_2g5_c0_s1   Passes under the simulator. Under Verilator pair 0 decides the symbols 58 and 59 strobes after the precode switch wrong, each one code below the sent one, at 33.8 dB (slicer_error_wander). No phase test, under either simulator, has an error less than 8 strobes from the switch.
top_precode_phase_2g5_c1_s1   Passes under the simulator. Under Verilator pair 0 errs 25 strobes and pair 1 52 and 57 strobes after the precode switch, one code off each (slicer_error_wander).
top_precode_phase_2g5_c2_s1   Passes under Verilator. Under the simulator pair 1 decides the symbols 50 and 51 strobes after the precode switch wrong (13 symbol errors in DATA), because its slicer error is already in a slow excursion of about +0.5 levels that began in EXCHANGE, while it still sliced PAM2, about 90 strobes before the switch (slicer_error_wander). Both failing 2.5G runs of the simulator err first at the same strobe, 160192, as the runs are equal up to the switch. Copies of the design with the switch one advance late at 5G or early at 2.5G fail at the switch symbol itself.
top_precode_phase_2g5_c3_s1   Passes under Verilator. Under the simulator, as top_precode_phase_2g5_c2_s1 with the switch 21 strobes later, pair 1 makes 8 errors within 64 strobes after it and 100 in DATA, at 32.2 dB. With the earlier MSE_THRESH.JUMP of 0x0800 the same run froze pair 1 for the rest of DATA and ended at 24.5 dB with 738 errors.
top_precode_phase_5g_c2_s1    Passes under the simulator. Under Verilator pair 1 of the 10 m link errs 8 and 36 strobes after the precode switch, one code below the sent one each, at 33.2 dB (slicer_error_wander).
slicer_error_wander           In DATA the slicer error is dominated by a slow component. Its mean over 128 symbols carries 35 to 42 % of its power on the 100 m channel at 2.5G and 43 to 75 % on the 10 m channel at 5G (top_link_master_2g5_s1, top_model_short_5g_s1), and excursions of about 0.5 levels over some 64 symbols give the bursts of errors one code off in those tests and the precode phase tests. A least-squares fit of the error on the partner's precoded symbols, rebuilt from the decisions and the exported taps of the recorded runs (a one-off script, not in the suite), explains 68 to 83 % of its power on the 100 m channel and 86 to 88 % on the 10 m channel by the symbols 25 to 300 back, and 1 to 7 % by the 24 symbols that the precoder covers. Pair 1 of the 10 m link, which has precursor ISI, reaches 87 % only with the 8 symbols ahead included. The wander is therefore post-cursor ISI beyond the precoder's span that the trained FFE leaves (top_link_master_2g5_s1).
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
top_retrain_trained_10m_5g_s1                      The restore reaches DATA in about 1,270 cycles (limit 1,536), but over symbols 3,072 to 4,095 after the first DATA cycle the PAIR_MSE of pairs 0 to 3 is 2.0, 9.9, 2.4 and 1.2 dB above the 4,096 symbols before the request, against 1 dB, and pair 1 then makes 944 symbol errors in 8,192 (restore_mse, restore_cancellation). Before the records were normalized pairs 1 and 2 came back 4.5 and 6.5 dB worse. Under Verilator, whose random streams differ, the restore took 1,257 cycles and pairs 1 to 3 came back 2.8 to 5.5 dB worse; it has not been run there since.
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
