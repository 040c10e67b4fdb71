Known issues
============

The list holds the tests that fail, the targets that are missed and the features that are not
built yet, a line and a reason each. A test named here is still run by ``make test``, and its
failure is reported without failing the target. Each line leaves the list once its cause is
fixed.

============================  ==========================================================================
Test or target                Reason
============================  ==========================================================================
snap_capture                  The proofs give the two capture streams one after the other, while the transform unit interleaves their kept points in alternate cycles, so the second record buffer and the interleaving are checked in simulation only (snap_props_5g_s1, snap_props_random_s4 and the top-level retrain tests).
rxeq_ref100m_2g5_s5           Fails in the simulator and under Verilator alike, which now train on the same vectors (the vector seed is the test seed): pair 1's MSE over training ends 1.60 dB below (better than) its floating-point reference, outside the 1.5 dB window. Under Verilator test seeds 1 and 5 fail on this channel (pair 1 2.09 and 1.60 dB below) and seeds 2, 3, 4, 6, 7 and 8 pass (rxeq_reference_gap).
rxeq_reference_gap            The equalizer bench checks each pair's MSE within 1.5 dB of its floating-point reference, and pair 1 (the pair with precursor ISI) often comes out better than the reference by more than that. rxeq_short10m_5g_s6 passes in both simulators with pair 1 0.40 dB below, but under Verilator test seeds 2 to 5 of the same run fail with pair 1 1.50 to 2.26 dB below and seeds 1, 6, 7 and 8 pass, so the outcome depends on the draw. The long 10 m runs of the receive equalizer note came out 1.8 to 2.8 dB below as well. The cause of the gap is not found.
top_link_master_5g_s1         With the least-squares start the 100 m link at 5G leaves EQ after 3,159 blocks (short/long-term MSE -18.5/-18.7, -15.3/-14.1, -19.7/-18.8 and -18.3/-18.4 dB) and runs DATA at 53.5, 51.6, 53.8 and 53.8 dB of cancellation, with slicer SNR 37.9, 33.1, 38.2 and 38.1 dB, 0.07 to 0.14 dB from the model. It fails on two counts: pair 1 ends NEXT at 48.3 dB against 50 dB (link_draw_margin), and pair 1 makes 37 symbol errors in DATA in short bursts one to three codes off (the first at RX strobe 340,310). Seeds 2 and 3, run by hand, made 25 and 20 errors in bursts that the model's replay of the same samples shows too, so the bursts come with the signal on pair 1 and not from the RTL.
top_precode_skew_s1           With the least-squares start the 10 m link with skew reaches 51.1 to 53.3 dB slicer SNR and makes no symbol error, but the block is 0.61 and 0.60 dB below the model on pairs 0 and 3 (51.10 against 51.71 dB, 51.93 against 52.53 dB), against a 0.5 dB tolerance (model_high_snr).
model_comparison_scope        The block and model comparison runs in every link test that reaches DATA but these. The 2.5G precode phase tests do not take it, because its capture freezes every loop about 140 symbols into DATA and pair 1 of c0 and c1 then makes 5 symbol errors during the freeze, where those runs pass without it. top_deskew_50ns_s1 does not take it, because top_model_short_5g_s1 is the same run with it. The trained-link and corner tests do not take it, because their package has no dump and capture for the model yet.
top_link_master_2g5_s1        With the least-squares start the link at 2.5G leaves EQ after 1,564 blocks and runs DATA at 42 to 44 dB slicer SNR and 54.1 to 56.8 dB of cancellation, but pair 0 makes one symbol error (code 2 for 1 at RX strobe 239,161), an isolated spike that the model's replay of the same samples shows as well. The cause of the spike in the signal is not found.
top_link_slave_p100_s1        The slave locks in LISTEN (1.0 ppm from the offset after at most 200,256 symbols), reaches 50.8 to 53.4 dB at the end of NEXT and holds its frequency through TIMING, but with the least-squares start connected no pair converges in EQ: after 256 EQ blocks the short-term MSE is -0.4, -0.3, -0.7 and -9.5 dB (slave_eq_tracking). Verilator was not rerun on this tree.
top_link_slave_m100_s2        The slave locks in LISTEN (0.5 ppm from the offset after at most 57,664 symbols), reaches 52.2 to 53.2 dB at the end of NEXT and holds its frequency through TIMING, but with the least-squares start connected no pair converges in EQ: after 256 EQ blocks the short-term MSE is -3.6, -1.8, -5.1 and -1.2 dB (slave_eq_tracking). Verilator was not rerun on this tree.
top_link_slave_0ppm_s1        The slave locks in LISTEN (0.9 ppm from the offset after at most 117,632 symbols), reaches 51.3 to 53.4 dB at the end of NEXT and holds its frequency through TIMING, but with the least-squares start connected no pair converges in EQ: after 256 EQ blocks the short-term MSE is -2.6, -0.4, -2.1 and -0.9 dB (slave_eq_tracking). Verilator was not rerun on this tree.
top_link_slave_0ppm_s3        The slave locks in LISTEN (2.4 ppm from the offset after at most 90,368 symbols), reaches 52.0 to 53.4 dB at the end of NEXT and holds its frequency through TIMING, but with the least-squares start connected no pair converges in EQ: after 256 EQ blocks the short-term MSE is -2.3, -0.3, -1.6 and -2.2 dB (slave_eq_tracking). Verilator was not rerun on this tree.
dc_estimate_spread            Both roles form the DC estimate in AGC on the local echo, whose low frequencies leave a spread of about 1 LSB (up to 1.75 LSB seen), and ECHO and NEXT hold it in the canceller error (about 2 dB at 1.75 LSB). Trimming the estimate on the mean of the cancelled signal in ECHO and NEXT removed the spread in the slave runs but cost top_link_master_5g_s1 1.7 and 2.8 dB on two pairs, so it was not kept (converter note, DC removal).
slave_timing                  Found and fixed in the link: the training detector sat behind the FFE and DFE, where it has no slope; the integrator wound up on the first phase error and the decisions then slipped; the 2.5G steps were half size once the code moved to clk_i cycles; at 5G pair A's decisions need up to about 40,000 symbols in LISTEN, until then the detector leans towards a late sample, so a fast partner ran the frequency to its limit (now a search over three candidates, and a frequency estimate with twice the proportional gain in the phase-first period); TIMING tracked on the equalizer restarted at AGC entry and ran to the limit (now held through TIMING) (timing note). Open: the frequency wanders by 1 to 3 ppm around the offset with the training gears, which we put down to the ISI of the 100 m pulse in the detector sample (not verified), so lock within 1 ppm for eight windows can take most of LISTEN (262,400 symbols in top_link_slave_p100_s1 against 57,344 at -100 ppm), and under Verilator top_link_slave_m100_s2 does not lock within LISTEN with its frequency 0.4 ppm from the offset. The search acts only once the frequency has sat near its limit for four windows. Before it was added, offsets of +50, -200 and -250 ppm (one seed each, 5G, set by plusarg) also ran away in LISTEN. The search can also lead to a false lock: under Verilator top_link_slave_0ppm_s3 locked 69.8 ppm from a partner at 0 ppm, where the decision-directed loop holds a wrong frequency with the phase slipping. The lock detect looks at the frequency alone and does not see that the phase runs, so a lock test on the phase (for example the mean detector output or pair A's MSE over the lock windows) is still needed.
timing_ring_margin            timing_ring_m200ppm_s1 passes, and both simulators print the same acquisition figures. With the ring gear (18 degrees of phase margin) lock rises 83,968 to 111,616 symbols into the 120,000 of acquisition on test seeds 1 to 12 under Verilator, all passing. On Verilator's own streams, before the bench drew from abt_rand_pkg, lock rose after 87,040 symbols and fell again before the end of acquisition, so the outcome can still turn on the noise draw.
deskew_margin                 top_deskew_50ns_s1 passes with slicer SNR 47.7 to 51.6 dB and no symbol error since the equalizer start was connected (34.4 to 36.0 dB before). Before the start, seeds 2 to 4 in the simulator passed with pair 1 at 30.7 to 34.8 dB, where bursts of errors one code off begin (slicer_error_wander). Those seeds and Verilator have not been run with the start.
link_draw_margin              Since the benches draw from abt_rand_pkg instead of the simulator's $urandom, top_link_master_5g_s1 ends NEXT at 50.8, 48.3, 53.3 and 53.1 dB, where the earlier draw gave 51.7 to 53.2 dB, so pair 1 misses the 50 dB target on this draw, and top_link_master_2g5_s1 made 16,636 symbol errors on pair 0 at 22.9 dB slicer SNR (1.1 dB below the model) before the equalizer start was connected, where the earlier draw gave five on pair 1. Both tests failed before. The 100 m cancellation at 5G and these error counts therefore depend on the draw, and the cause is not found. The other lines of these tables still give the figures of the earlier draw, and top_link_master_short_s2, top_model_short_5g_s1, top_precode_phase_5g_c2_s1 and rxeq_ref100m_5g_s4 pass in both simulators on the new one.
slave_eq_tracking             At 5G every slave run leaves EQ with MSEs far above the master's, pair A worst. On copies of the sequencer (not kept), holding the slave's frequency in EQ gave short-term MSEs of -14.0, -8.7, -13.3 and -23.7 dB at the end of EQ in top_link_slave_0ppm_s1 and -10.7, -18.9, -13.8 and -12.5 dB in top_link_slave_m100_s2, but pair A fell to -0.4 dB in top_link_slave_p100_s1, whose frequency, held 0.9 ppm off, moves the phase by about 0.2 UI over the state. Tracking in EQ with the DATA gear (kp 12, ki 26) gave -7.6, -13.5, -10.0 and -19.4 dB, and -7.1, -19.5, -10.0 and -9.8 dB. So the loop's tracking in EQ costs pair A 5 dB or more, and the cause is not found. The timing in EQ was left as it is, because EQ is being reworked for top_link_master_5g_s1. Not run since the equalizer start was connected.
synth                         make synth meets 400 MHz (worst setup slack 53.2 ps, the precoder group sum) only with synthesis built for 85 % of the period and a fan-out limit of 16. At the default aim the same RTL missed by 25 to 40 ps in the single-cycle multipliers of the transform unit, filter bank and update, which cannot be split further without changing the canceller latency.
pnr                           Layout runs unit by unit with port delays in place of the neighbours. Every unit but u_fbank was laid out from the RTL of a55a4c4 and passes, and make eq proved each of those routed netlists but that of u_ecsum equal to that RTL. u_fbank rests on its layout of 58be066, whose port list predates the two fields added to the control word, so the layout condition is not shown for its current RTL, and its hold slack after routing is thin (0.4 ps), because detailed routing takes up to 14 ps back after the last hold repair and the flow repairs nothing after it. The proof of u_ecsum gives no answer (no relation between the registers was found, on the routed netlists of 58be066 and a55a4c4, and with the reset named it ran out of its budget on the synthesized netlist). The proof of u_regs leaves its clock crossings unchecked. The gate-level test from an unknown start has not been run.
plant_through_tail            The through responses of the channel files stop at 256 taps (128 at 2.5G) and drop the transformer's slow undershoot, whose sum is -4.3 times the main cursor at 5G. The plant's far-end path therefore passes DC, and the baseline wander of the full response (-18.7 dB of the main cursor at 5G, -20.4 dB at 2.5G) never reaches the design. Fractional sampling phases are the band-limited interpolation of symbol-spaced taps, with no excess bandwidth.
adc_offset                    The ADC model has no offset, so no top-level test checks that DC removal settles before ECHO. With a time constant of 4,096 symbols, the 32 AGC blocks would remove only about 40 % of a real offset.
data_tracking_gain            In DATA the canceller adapts each bin at the tracking step times the FFE's gain in that bin, so bins where that gain is small track slowly and a bin with zero gain not at all. With taps -0.6, 1, -0.6 and step shift 3 the bins below the zero crossing rose only from 19.6 to 29.2 dB in 1,000 blocks (canceller_chain_data_dc_5g_s5). The 100 m link in DATA has not been measured with the rotation, because the 5G link does not reach DATA.
data_tracking_step            With the reset value of SHIFT_TRACK (18) the canceller tracking in DATA changes nothing that the link tests measure. On copies of the RTL, stopping the canceller updates in DATA moved the DATA cancellation of top_deskew_50ns_s1 by at most 0.3 dB. Written through the gear registers, a tracking shift of 12 took that test from 51.4 to 52.3 dB at the end of NEXT to 39.6 to 45.1 dB in DATA, and 10 to 27.2 to 35.2 dB, as the gradient noise of the slicer error would. At shift 12 a slicer error taken one symbol late gave within 0.9 dB of the same figures, so these runs cannot show that the slicer error is aligned to its block.
capture_length                After its lead a full 5G capture freezes the loops for 28.0 blocks (1,792 cycles, canceller_snap_lead_full_5g_s5), as planned, but the store stays busy and the snapshot window refuses access until the header write 31.0 blocks after the boundary (1,985 cycles, 1,987 in top_snap_window_busy_s1), because the last records leave the transform unit about three blocks after their sweep. The lead holds the gradient constraint for five blocks before every boundary and delays a commanded capture by five blocks. A capture started without the lead, with constraints in flight, freezes the loops for 31 blocks and ends after 33.9 (canceller_snap_full_5g_s3).
agc_gear                      The AGC adapts only in its first gear (2^-6), because LIMIT.AGC_BLOCKS (32) equals the first gear's length of GEAR_AGC, so its final gain is one sample of a noisy loop. Replaying top_link_master_2g5_s1, the model's gain over TIMING has a standard deviation of 53 to 84 codes around 435 to 463, and the block ended at 311, 292, 253 and 502. A slave's pair A, whose main tap is pinned, takes that error into its main cursor.
dfe_self_lock                 In the model's decision-directed training on the 100 m channel at 5G with the main tap at 14 and seed 1, pair 2 ended EQ with every FFE tap at zero and a DFE that reproduces its own decisions, at -58 dB MSE (-96 dB with the first gear held through EQ). Such a pair passes the EQ exit check while it ignores the partner. Seen in two of thirteen runs on that channel (main taps 10, 12 and 14, seeds 1 to 4). In the equalizer study, with a DFE step of 2^-8 from the blind start (GEAR_DFE SHIFT0 of 8), three of the four pairs of the floating-point equalizer at 5G locked onto their own decisions, with an error below -200 dB and so below the EQ exit threshold. Nothing in the design detects such a lock. The register defaults (2^-11) did not lock on the same input (receive equalizer note, Adaptation schemes against the EQ state).
top_parts_10m_5g_s1           On the 10 m channel at 5G with ECHO_PARTS 7 the link reaches DATA with no symbol error, but pair 3 reaches 49.8 dB in DATA and 47.2 dB after the restore against 50 dB, where the echo beyond 448 taps alone allows about 52.5 dB (echo_parts_10m). Seven partitions leave no margin on this cable.
top_parts_change_up_5g_s5     The count change from 5 to 7 partitions is refused and full training follows in the new count, but in DATA in the new count pair 3 reads 52.58 dB slicer SNR against 53.13 dB from the model, 0.55 dB apart (model_high_snr).
restore_cancellation          Two causes are fixed: the output and error transform paths stayed with the restore through the refill blocks, so DATA began uncancelled and every pair made 129 to 163 symbol errors from the first DATA symbol, and the cancellers ran the training step of their second gear on the slicer error after a restore, which drove the restored set away (sequencer note, Gear schedules). What is left is the loss of the snapshot round trip: cancellation after a restore is 1 to 3.3 dB below that in DATA before it (top_parts_*), and the tracking step of 2^-18 does not win it back within 4,096 symbols. We expect the restore FFT's output to be the limit. A restored word has an LSB of 2^(w-8-s) coefficient LSB (update note), 8 bits below the spectral peak for a record without a normalizing shift, and on the 10 m link the restored coefficients matched the captured ones only to 48.9 to 53.8 dB. A numpy estimate of the round trip (a one-off script, not in the suite) gives 45 to 47 dB of agreement for a partition with a leading impulse (s of 0 or 1) and 61 dB for a smooth tail, and 53 to 55 dB for the first two with two more bits at the restore output. A finer restore output has not been built.
echo_parts_10m                The echo of the 10 m channel files does not end with the cable. The slow undershoot of the hybrid leakage fills the whole span, so the echo beyond 7, 6 and 5 partitions lies only 52.6, 47.4 and 44.7 dB under pair 3's echo and NEXT at 5G, and beyond 3 of 4 partitions 44.6 dB at 2.5G (white TX, whole response). ECHO_PARTS 7 is the fewest counts that leaves every pair above 50 dB before adaptation, and at 2.5G it still gives all four partitions, so no reduced 2.5G count can meet the target on this channel.
inactive_partitions           No port shows the coefficients of an inactive partition. The partition tests see them in the residual echo and NEXT, fitted on each TX pair's codes over 4,096 symbols, whose taps at the inactive lags must equal the plant's. The fit fails an inactive partition that holds more than half of its taps only where the plant's taps there stand above the fit noise, which on the 10 m link at 5G holds for pairs 1 to 3 but not for pair 0 (tail 69.4 dB, noise 71.6 dB under the echo and NEXT). Treating one active partition as inactive, on a copy of the bench, fails every pair, by 0.5 to 4.1 dB, where the cancellation bound of 2 dB slack does not fail. The model comparison cannot see the count either: the same run replayed with 8 partitions instead of 7 moved the model's SNR by at most 0.02 dB. After a restore that fails as in restore_cancellation the fit noise rises to 36 to 45 dB under the echo and NEXT.
top_precode_phase_2g5_c0_s1   Runs the same link as top_link_master_2g5_s1 up to the precode switch and fails on the same single error of pair 0 at RX strobe 239,161.
top_precode_phase_5g_c0_s1    With the least-squares start the 10 m link at 5G makes no symbol error around the precode switch or in DATA, at 47.6 to 51.8 dB slicer SNR, but the block is below the model by up to 0.73 dB on pair 3, against a 0.5 dB tolerance (model_high_snr).
top_precode_phase_5g_c1_s1    With the least-squares start the 10 m link at 5G makes no symbol error around the precode switch or in DATA, at 47.3 to 51.9 dB slicer SNR, but the block is below the model by up to 0.73 dB on pair 3, against a 0.5 dB tolerance (model_high_snr).
top_precode_phase_5g_c2_s1    With the least-squares start the 10 m link at 5G makes no symbol error around the precode switch or in DATA, at 47.5 to 51.7 dB slicer SNR, but the block is below the model by up to 0.56 and 0.93 dB on pairs 2 and 3, against a 0.5 dB tolerance (model_high_snr).
top_precode_phase_5g_c3_s1    With the least-squares start the 10 m link at 5G makes no symbol error around the precode switch or in DATA, at 47.1 to 51.7 dB slicer SNR, but the block is below the model by up to 0.52 and 0.82 dB on pairs 2 and 3, against a 0.5 dB tolerance (model_high_snr).
timing_search_s1              At +600 ppm, outside the range, the acquisition search restarts twice within the bench's window on the bench's own random stream, where the bench expects at least three restarts. The test was written on the simulator's earlier random stream, on which it passed, and the restart interval against the bench window has not been looked at.
model_high_snr                With the least-squares start the 10 m links reach 47 to 53 dB slicer SNR, and there the block falls up to 0.93 dB below the double-precision model (top_precode_phase_5g_c0_s1 to _c3_s1, top_precode_skew_s1, top_parts_change_up_5g_s5), while the 100 m links stay within 0.14 dB. The exported DFE taps are rounded to 2^-10 in the block, which alone cost the 10 m channel about 2 dB against unrounded taps in the start's bench, and the model's share of that rounding has not been checked, so the gap may lie in the model or in the block.
slicer_error_wander           In DATA the slicer error is dominated by a slow component. Its mean over 128 symbols carries 35 to 42 % of its power on the 100 m channel at 2.5G and 43 to 75 % on the 10 m channel at 5G (top_link_master_2g5_s1, top_model_short_5g_s1), and excursions of about 0.5 levels over some 64 symbols give the bursts of errors one code off in those tests and the precode phase tests. A least-squares fit of the error on the partner's precoded symbols, rebuilt from the decisions and the exported taps of the recorded runs (a one-off script, not in the suite), explains 68 to 83 % of its power on the 100 m channel and 86 to 88 % on the 10 m channel by the symbols 25 to 300 back, and 1 to 7 % by the 24 symbols that the precoder covers. Pair 1 of the 10 m link, which has precursor ISI, reaches 87 % only with the 8 symbols ahead included. The wander is therefore post-cursor ISI beyond the precoder's span that the trained FFE leaves (top_link_master_2g5_s1).
============================  ==========================================================================

Trained-link tests
------------------

These tests train with every register at its reset value except the rate, so they check signal
quality as well as ordering. They run on the 10 m channel at 5G and the 100 m channel at 2.5G,
and the target case also on the 100 m channel at 5G, which leaves EQ since the least-squares
start was connected.

=================================================  ===========================================================================
Test or target                                     Reason
=================================================  ===========================================================================
top_retrain_trained_100m_5g_s1                     The target case now reaches DATA with the start and restores in 1,223 cycles (limit 1,536) with no symbol error from the first DATA cycle, but 4,096 symbols later pairs 0, 2 and 3 are 2.44, 1.83 and 1.28 dB above their PAIR_MSE before the request (restore_mse), and pair 0 then makes 475 symbol errors in 8,192 at -10.2 dB.
top_retrain_trained_10m_5g_s1                      The restore reaches DATA in 1,223 cycles (limit 1,536) with no symbol error from the first DATA cycle and none after the restore window, but 4,096 symbols later pair 1 is 1.09 dB above its PAIR_MSE before the request (slicer MSE 1.16 dB), against 1 dB (restore_mse).
top_retrain_trained_100m_2g5_s1                    The restore reaches DATA in 2,262 cycles with no symbol error, but 4,096 symbols later pair 1 is 2.40 dB above its PAIR_MSE before the request (slicer MSE 2.14 dB), against 1 dB (restore_mse).
top_cable_swap_trained_10m_5g_s1                   The swap to the 100 m cable is caught and the link falls back to full training, and the relink on the 100 m cable at 5G now leaves EQ with the start (short-term MSE -18.4, -16.2, -18.3 and -16.7 dB), but DATA on the new cable makes 17 symbol errors, as pair 1 of top_link_master_5g_s1 does.
top_clip_burst_trained_100m_2g5_s1                 The clipped pair freezes and the bursts are handled, but after the restore that follows the long burst one symbol error comes after the restore window.
freeze_lockup                                      The long-term MSE holds while its pair is frozen (receive equalizer note, MSE), and the jump check compares the short-term MSE with it, so a pair whose MSE settles more than MSE_THRESH.JUMP above the held value never thaws, and the freeze limit then raises a retrain. On the 100 m channel at 2.5G (seeds 1 and 3) pair 0 froze on entry to DATA with its long-term MSE held at 0x1888 and 0x1D4E while its MSE stayed at 0x2944 to 0x4BFF, and after 256 blocks the link fell back to LISTEN, with no snapshot to restore. Those pairs had left EQ on a dip of their short-term MSE. EQ now also waits for the long-term MSE, so a pair enters DATA with a long-term MSE under 0x0A00 and freezes on a jump only above 0x3A00 (-6.4 dB), which a pair that still follows the partner should not reach (data_mse_swing saw up to 0x2D75). The seed-1 runs now time out in EQ instead. The mechanism itself is unchanged, and in the probe of data_pair_failure the link again left DATA after 16,448 symbols, the length of the freeze limit.
data_pair_failure                                  On seed 2 on the 100 m channel at 2.5G a pair that left EQ with both MSE averages under the threshold (long-term -14.1 dB) stopped following the partner in DATA. In top_retrain_capture_trained_at_100m_2g5_s2 pair 0 read 0x5F6A (-4.3 dB) 50 blocks into DATA. In a probe of top_link_master_2g5 on seed 2 (not in the list) EQ ended after about 3,150 blocks, pair 1 erred from 56 symbols after the partner's first precoded symbol, made 8,448 errors in 16,448 DATA symbols, and the link fell back to LISTEN after them (pair 2, which failed there with the earlier exit, made none). top_precode_phase_2g5_c3_s1 shows the same on pair 1 from the switch symbol. The cause is not found.
data_mse_swing                                     With no disturbance, the short-term MSE of a 10 m link at 5G in DATA moved between 0x021B and 0x0C7D on pair 0 and between 0x0691 and 0x2D75 on pair 1 in consecutive reads 50 blocks apart, far beyond the 12 % scatter that the MSE_THRESH.JUMP default assumes. Some pair was frozen by the jump check in 7 of 8 such reads, so other pairs freeze during a clip or jump on one pair and most capture boundaries are unhealthy. The cause is not found.
restore_mse                                        After a fast retrain on an unchanged channel some pairs come back above their MSE before the request, by up to 1.5 dB on the 10 m link at 5G and 2.3 to 3.5 dB on three pairs of the 100 m link at 2.5G. Part of it is the cancellation lost in the round trip (restore_cancellation). The FFE also runs its second gear (2^-12 against the tracking 2^-13) for the 640 blocks of GEAR_FFE.DUR1 after a restore, which raises its gradient noise: a copy of the design with every loop at SHIFT_TRACK after a restore brought the 10 m link back within 0.14 dB PAIR_MSE and 0.51 dB slicer MSE on every pair in top_retrain_trained_10m_5g_s1. That gear is the register default, which we have not changed. The 100 m link at 2.5G is still converging when it captures, so its snapshot is older than the state before the request.
=================================================  ===========================================================================
