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
top_link_master_5g_s1         With the least-squares start connected the link on the 100 m channel at 5G leaves EQ after 3,159 blocks (short-term and long-term MSE -18.5/-18.7, -15.3/-14.1, -19.7/-18.8 and -18.3/-18.4 dB) and reaches DATA with 53.5 to 53.8 dB of cancellation on pairs 0, 2 and 3 and no symbol error there, at 37.9 to 38.2 dB slicer SNR. Pair 1 fails: it ends NEXT at 48.3 dB of cancellation against the 50 dB target (link_draw_margin), reaches 51.6 dB in DATA and only 33.05 dB of slicer SNR (the model 32.98 dB on the same run), and makes 37 symbol errors, 5 of them in a row 236 symbols after the partner's first precoded symbol. The model's own link on seed 3 gives pair 1 35.2 dB and no error, so the start alone does not give pair 1 margin on every draw. Run by hand with test seeds 2 and 3 (not in the list), the link left EQ after 2,997 and 2,995 blocks, reached 50.9 to 54.1 dB of cancellation at the end of NEXT and in DATA and 34.7 to 38.3 dB of slicer SNR (the model within 0.23 dB), and still made symbol errors, in bursts of one to four symbols: 23 on pair 0 and 2 on pair 2 at 36.8 and 37.2 dB (seed 2), 9 on pair 0 and 11 on pair 3 at 36.8 and 37.1 dB (seed 3). The model's replay of the seed-2 samples has 12, 4 and 3 slicer errors of more than 0.9 levels on pairs 0, 2 and 3, so the bursts come with the signal and not from the block.
top_precode_skew_s1           Fails under the simulator since the equalizer start was connected, on the model comparison alone: slicer SNRs rose to 51.1, 47.5, 51.0 and 51.9 dB (from 38.1, 33.4, 34.9 and 38.9 dB) with no symbol error, but the block is 0.61 and 0.60 dB below the model on pairs 0 and 3 (51.10 against 51.71 dB and 51.93 against 52.53 dB), against the 0.5 dB tolerance, and 0.22 and 0.48 dB below on pairs 1 and 2. top_model_short_5g_s1, on the same channel, passes with the block 0.31 to 0.48 dB below the model. The cause of the gap is not found. Not run under Verilator since the change.
model_comparison_scope        The block and model comparison runs in every link test that reaches DATA but these. The 2.5G precode phase tests do not take it, because its capture freezes every loop about 140 symbols into DATA and pair 1 of c0 and c1 then makes 5 symbol errors during the freeze, where those runs pass without it. top_deskew_50ns_s1 does not take it, because top_model_short_5g_s1 is the same run with it. The trained-link and corner tests do not take it, because their package has no dump and capture for the model yet.
top_link_master_2g5_s1        With the least-squares start connected the link on the 100 m channel at 2.5G leaves EQ after 1,564 blocks (short-term and long-term MSE -23.5/-23.3, -21.9/-22.8, -24.2/-23.9 and -18.3/-23.2 dB) and reaches DATA at 41.8 to 43.5 dB slicer SNR (the model within 0.11 dB) with 54.1 to 56.8 dB of cancellation. Pair 0 makes one symbol error, one code off (code 2 for 1), 2,101 symbols after the partner's first precoded symbol at 42.3 dB, where errors are not expected. Its slicer error in DATA (rms about 0.07 levels) has three isolated one-symbol spikes of -0.98, -0.66 and -0.58 levels, the first being the error, with a mean under 0.02 levels over the 256 symbols before it, so it is not the slow wander of slicer_error_wander. The model's replay of the same samples has 6 slicer errors of more than 0.9 levels on pair 0 and none on the others, so the spikes come with the signal and not from the block. The cause is not found.
top_link_slave_p100_s1        The frequency search (timing note, Acquisition) loads the +100 ppm candidate after about 42,000 symbols of LISTEN, and the loop then holds 99 to 101 ppm, but lock needs eight 1024-symbol windows within 1 ppm of the run's start and comes only after 262,400 symbols, at the testbench's limit, 0.9 ppm from the offset (slave_timing). Cancellation at the end of NEXT is 50.9, 52.4, 53.9 and 53.0 dB and TIMING holds 99.2 ppm. EQ times out with short-term MSE -9.4, -6.2, -10.8 and -10.3 dB (slave_eq_tracking, and the EQ start-up fault of top_link_master_5g_s1). Under Verilator (the top bench built without coverage at -O0) lock comes 1.3 ppm from the offset after 92,608 symbols, cancellation at the end of NEXT is 52.0 to 53.7 dB, TIMING holds 100.2 ppm and EQ times out with short-term MSE -8.6, -0.5, -9.7 and -7.8 dB.
top_link_slave_m100_s2        Frequency lock comes 0.5 ppm from the offset after 57,344 symbols of LISTEN, cancellation at the end of NEXT is 52.4 to 53.3 dB and TIMING holds -99.9 ppm. EQ times out with short-term MSE -5.5, -19.6, -7.9 and -8.3 dB (slave_eq_tracking, and the EQ start-up fault of top_link_master_5g_s1). Under Verilator the frequency term ends LISTEN 0.4 ppm from the offset (107,813 LSB) but lock never rises within the testbench's 262,400 symbols, so the test fails there (slave_timing).
top_link_slave_0ppm_s1        Frequency lock comes 0.3 ppm from the offset after 70,976 symbols of LISTEN, cancellation at the end of NEXT is 50.7 to 53.5 dB and TIMING holds 0.3 ppm. EQ times out with short-term MSE -7.5, -8.7, -9.6 and -19.3 dB (slave_eq_tracking, and the EQ start-up fault of top_link_master_5g_s1). Under Verilator lock comes 1.6 ppm from the offset after 170,112 symbols, cancellation at the end of NEXT is 51.4 to 53.4 dB, TIMING holds 1.1 ppm and EQ times out with short-term MSE -7.2, -6.0, -9.9 and -7.5 dB.
top_link_slave_0ppm_s3        Frequency lock comes 0.5 ppm from the offset after 99,456 symbols of LISTEN, cancellation at the end of NEXT is 51.5, 52.3, 50.0 and 53.0 dB and TIMING holds 0.3 ppm. EQ times out with short-term MSE -8.4, -0.4, -11.5 and -6.8 dB (slave_eq_tracking, and the EQ start-up fault of top_link_master_5g_s1). Under Verilator lock rises after 229,312 symbols with the frequency term at 74,917 LSB, 69.8 ppm from the offset: a false lock, reached after the frequency search had restarted the acquisition from a candidate (slave_timing). The rest of that run was not looked at.
top_link_slave_2g5_p100_s4    The slave locks 0.5 ppm from the offset after 44,992 symbols of LISTEN, reaches 55.3 to 56.4 dB at the end of NEXT, holds 99.8 ppm in TIMING and reaches DATA, where pairs 0, 2 and 3 make no symbol error at 32.9 to 33.2 dB slicer SNR and 54.8 to 56.3 dB of cancellation. Pair 1 makes 21,717 errors at 20.7 dB from the first DATA symbols. It left EQ with a short-term MSE of -14.2 dB just under the threshold but a long-term MSE of -7.8 dB, where the other pairs had -12.2 dB, so its exported taps and FFE are far from trained: the EQ exit of top_link_master_2g5_s1, worse here. Holding the timing loop in EQ (a copy of the sequencer, not kept) gave the same exit block and the same errors, so the timing loop is not the cause. The model SNR reads 24.0 to 24.1 dB on every pair with every pair frozen over the whole SNR window, so the model's replay of a slave is not usable, and we have not looked into it. The canceller sum's estimate_in_time assertion fires once after the rate change, as in top_link_master_2g5_s1. Under Verilator lock comes 0.1 ppm from the offset after 44,288 symbols, cancellation is 54.9 to 56.2 dB at the end of NEXT and 55.2 to 56.6 dB in DATA, TIMING holds 100.1 ppm, and in DATA pair 0 makes 10 symbol errors at 30.3 dB and pair 1 one at 33.3 dB (pairs 2 and 3 none, 33.4 and 32.2 dB). There pair 1 left EQ with a long-term MSE of -13.0 dB and pair 0 with -10.9 dB.
dc_estimate_spread            Both roles form the DC estimate in AGC on the local echo, whose low frequencies leave a spread of about 1 LSB (up to 1.75 LSB seen), and ECHO and NEXT hold it in the canceller error (about 2 dB at 1.75 LSB). Trimming the estimate on the mean of the cancelled signal in ECHO and NEXT removed the spread in the slave runs but cost top_link_master_5g_s1 1.7 and 2.8 dB on two pairs, so it was not kept (converter note, DC removal).
slave_timing                  Found and fixed in the link: the training detector sat behind the FFE and DFE, where it has no slope; the integrator wound up on the first phase error and the decisions then slipped; the 2.5G steps were half size once the code moved to clk_i cycles; at 5G pair A's decisions need up to about 40,000 symbols in LISTEN, until then the detector leans towards a late sample, so a fast partner ran the frequency to its limit (now a search over three candidates, and a frequency estimate with twice the proportional gain in the phase-first period); TIMING tracked on the equalizer restarted at AGC entry and ran to the limit (now held through TIMING) (timing note). Open: the frequency wanders by 1 to 3 ppm around the offset with the training gears, which we put down to the ISI of the 100 m pulse in the detector sample (not verified), so lock within 1 ppm for eight windows can take most of LISTEN (262,400 symbols in top_link_slave_p100_s1 against 57,344 at -100 ppm), and under Verilator top_link_slave_m100_s2 does not lock within LISTEN with its frequency 0.4 ppm from the offset. The search acts only once the frequency has sat near its limit for four windows. Before it was added, offsets of +50, -200 and -250 ppm (one seed each, 5G, set by plusarg) also ran away in LISTEN. The search can also lead to a false lock: under Verilator top_link_slave_0ppm_s3 locked 69.8 ppm from a partner at 0 ppm, where the decision-directed loop holds a wrong frequency with the phase slipping. The lock detect looks at the frequency alone and does not see that the phase runs, so a lock test on the phase (for example the mean detector output or pair A's MSE over the lock windows) is still needed.
timing_ring_margin            timing_ring_m200ppm_s1 passes, and both simulators print the same acquisition figures. With the ring gear (18 degrees of phase margin) lock rises 83,968 to 111,616 symbols into the 120,000 of acquisition on test seeds 1 to 12 under Verilator, all passing. On Verilator's own streams, before the bench drew from abt_rand_pkg, lock rose after 87,040 symbols and fell again before the end of acquisition, so the outcome can still turn on the noise draw.
deskew_margin                 top_deskew_50ns_s1 passes with slicer SNR 47.7 to 51.6 dB and no symbol error since the equalizer start was connected (34.4 to 36.0 dB before). Before the start, seeds 2 to 4 in the simulator passed with pair 1 at 30.7 to 34.8 dB, where bursts of errors one code off begin (slicer_error_wander). Those seeds and Verilator have not been run with the start.
link_draw_margin              Since the benches draw from abt_rand_pkg instead of the simulator's $urandom, top_link_master_5g_s1 ends NEXT at 50.8, 48.3, 53.3 and 53.1 dB, where the earlier draw gave 51.7 to 53.2 dB, so pair 1 misses the 50 dB target on this draw, and top_link_master_2g5_s1 made 16,636 symbol errors on pair 0 at 22.9 dB slicer SNR (1.1 dB below the model) before the equalizer start was connected, where the earlier draw gave five on pair 1. Both tests failed before. The 100 m cancellation at 5G and these error counts therefore depend on the draw, and the cause is not found. The other lines of these tables still give the figures of the earlier draw, and top_link_master_short_s2, top_model_short_5g_s1, top_precode_phase_5g_c2_s1 and rxeq_ref100m_5g_s4 pass in both simulators on the new one.
slave_eq_tracking             At 5G every slave run leaves EQ with MSEs far above the master's, pair A worst. On copies of the sequencer (not kept), holding the slave's frequency in EQ gave short-term MSEs of -14.0, -8.7, -13.3 and -23.7 dB at the end of EQ in top_link_slave_0ppm_s1 and -10.7, -18.9, -13.8 and -12.5 dB in top_link_slave_m100_s2, but pair A fell to -0.4 dB in top_link_slave_p100_s1, whose frequency, held 0.9 ppm off, moves the phase by about 0.2 UI over the state. Tracking in EQ with the DATA gear (kp 12, ki 26) gave -7.6, -13.5, -10.0 and -19.4 dB, and -7.1, -19.5, -10.0 and -9.8 dB. So the loop's tracking in EQ costs pair A 5 dB or more, and the cause is not found. The timing in EQ was left as it is, because EQ is being reworked for top_link_master_5g_s1. Not run since the equalizer start was connected.
timing_ring_m200ppm_s1        Passes in the simulator but fails under Verilator, whose noise differs: lock rises after 78,848 symbols and falls again before the end of acquisition with the ring gear (18 degrees of phase margin). It failed the same way before the frequency estimate (lock rose after 87,040 symbols and fell) and before the earlier changes to the loop (75,776).
synth                         make synth meets 400 MHz (worst setup slack 84.7 ps, the update's capture stream) only with synthesis built for 85 % of the period and a fan-out limit of 16. At the default aim the same RTL missed by 25 to 40 ps in the single-cycle multipliers of the transform unit, filter bank and update, which cannot be split further without changing the canceller latency.
pnr                           Layout runs unit by unit with port delays in place of the neighbours. Every unit was laid out from the RTL of commit 58be066 and passes, but other branches are changing the RTL of u_rxeq, u_update, u_snap, u_xform, u_timing and u_seq, so their rows go stale when that lands. Hold slack after routing is thin in u_fbank (0.4 ps) and u_xform (2.3 ps), because detailed routing takes up to 14 ps back after the last hold repair and the flow repairs nothing after it. make eq proves every routed netlist equal to its RTL but that of u_ecsum, where the proof ended with no answer (no relation between the registers was found, with the reset left unnamed), and the proof of u_regs leaves its clock crossings unchecked. The gate-level test from an unknown start has not been run.
plant_through_tail            The through responses of the channel files stop at 256 taps (128 at 2.5G) and drop the transformer's slow undershoot, whose sum is -4.3 times the main cursor at 5G. The plant's far-end path therefore passes DC, and the baseline wander of the full response (-18.7 dB of the main cursor at 5G, -20.4 dB at 2.5G) never reaches the design. Fractional sampling phases are the band-limited interpolation of symbol-spaced taps, with no excess bandwidth.
adc_offset                    The ADC model has no offset, so no top-level test checks that DC removal settles before ECHO. With a time constant of 4,096 symbols, the 32 AGC blocks would remove only about 40 % of a real offset.
data_tracking_gain            In DATA the canceller adapts each bin at the tracking step times the FFE's gain in that bin, so bins where that gain is small track slowly and a bin with zero gain not at all. With taps -0.6, 1, -0.6 and step shift 3 the bins below the zero crossing rose only from 19.6 to 29.2 dB in 1,000 blocks (canceller_chain_data_dc_5g_s5). The 100 m link in DATA has not been measured with the rotation, because the 5G link does not reach DATA.
data_tracking_step            With the reset value of SHIFT_TRACK (18) the canceller tracking in DATA changes nothing that the link tests measure. On copies of the RTL, stopping the canceller updates in DATA moved the DATA cancellation of top_deskew_50ns_s1 by at most 0.3 dB. Written through the gear registers, a tracking shift of 12 took that test from 51.4 to 52.3 dB at the end of NEXT to 39.6 to 45.1 dB in DATA, and 10 to 27.2 to 35.2 dB, as the gradient noise of the slicer error would. At shift 12 a slicer error taken one symbol late gave within 0.9 dB of the same figures, so these runs cannot show that the slicer error is aligned to its block.
capture_length                After its lead a full 5G capture freezes the loops for 28.0 blocks (1,792 cycles, canceller_snap_lead_full_5g_s5), as planned, but the store stays busy and the snapshot window refuses access until the header write 31.0 blocks after the boundary (1,985 cycles, 1,987 in top_snap_window_busy_s1), because the last records leave the transform unit about three blocks after their sweep. The lead holds the gradient constraint for five blocks before every boundary and delays a commanded capture by five blocks. A capture started without the lead, with constraints in flight, freezes the loops for 31 blocks and ends after 33.9 (canceller_snap_full_5g_s3).
agc_gear                      The AGC adapts only in its first gear (2^-6), because LIMIT.AGC_BLOCKS (32) equals the first gear's length of GEAR_AGC, so its final gain is one sample of a noisy loop. Replaying top_link_master_2g5_s1, the model's gain over TIMING has a standard deviation of 53 to 84 codes around 435 to 463, and the block ended at 311, 292, 253 and 502. A slave's pair A, whose main tap is pinned, takes that error into its main cursor.
dfe_self_lock                 In the model's decision-directed training on the 100 m channel at 5G with the main tap at 14 and seed 1, pair 2 ended EQ with every FFE tap at zero and a DFE that reproduces its own decisions, at -58 dB MSE (-96 dB with the first gear held through EQ). Such a pair passes the EQ exit check while it ignores the partner. Seen in two of thirteen runs on that channel (main taps 10, 12 and 14, seeds 1 to 4). In the equalizer study, with a DFE step of 2^-8 from the blind start (GEAR_DFE SHIFT0 of 8), three of the four pairs of the floating-point equalizer at 5G locked onto their own decisions, with an error below -200 dB and so below the EQ exit threshold. Nothing in the design detects such a lock. The register defaults (2^-11) did not lock on the same input (receive equalizer note, Adaptation schemes against the EQ state).
top_parts_10m_5g_s1           On the 10 m channel at 5G with ECHO_PARTS 7 the link reaches DATA with 52.6, 53.5, 52.1 and 50.5 dB in the simulator, the snapshot holds exactly the active records, and the inactive lags hold the plant's taps. Pair 1 makes 23 symbol errors at 33.1 dB slicer SNR, as pair 1 of the 10 m link does in top_model_short_5g_s1 (slicer_error_wander). The block and the model agree within 0.19 dB. The restore enters DATA 1,226 cycles after the request and then fails as in restore_cancellation: 134 to 2,904 symbol errors per pair, cancellation 20.1 to 24.3 dB some 10,000 symbols after it, and the MSE of pairs 1 to 3 3.0 to 9.4 dB worse. There the residual at the inactive lags and past the span is 35 to 45 dB under the echo and NEXT, and pair 2's fit misses by 1.3 dB more than allowed. About 310 blocks after the restore STATUS shows the link in RESTORE again, with every pair frozen. Under Verilator (19 minutes at -O0, past the test's 600 s) pair 3 reaches only 49.3 dB in DATA, no pair errs, the model agrees within 0.30 dB, and the restore (1,253 cycles) fails the same way.
top_parts_10m_2g5_s2          On the 10 m channel at 2.5G with ECHO_PARTS 7 (all four 2.5G partitions) DATA reaches 54.3 to 55.7 dB in the simulator, but pairs 1 and 2 make 1 and 13 symbol errors at 31.8 and 33.1 dB (slicer_error_wander). The block and the model agree within 0.11 dB. The fast retrain takes 2,223 cycles to DATA and fails as in restore_cancellation, with cancellation 18.7 to 29.9 dB after it. Under Verilator DATA has 54.8 to 56.1 dB and no symbol error, the model agrees within 0.11 dB, and the restore (2,245 cycles) fails the same way.
top_parts_2g5_below_s4        Two partitions at 2.5G (ECHO_PARTS 4), below what the cable needs, so the 50 dB target is not checked (echo_parts_10m). In the simulator cancellation in DATA is 54.7, 50.6, 48.4 and 39.6 dB against 60.3, 52.5, 48.7 and 40.1 dB that the echo beyond 128 taps allows in that window, with no symbol error, the inactive lags hold the plant's taps, and the block and the model agree within 0.30 dB. The fast retrain fails as in restore_cancellation (89 to 112 symbol errors per pair). Under Verilator cancellation in DATA is 52.3, 49.8, 50.8 and 39.4 dB against 55.2, 51.2, 52.7 and 40.1 dB, pairs 1 and 2 make 1 and 89 symbol errors (29.8 dB on pair 2), the model agrees within 0.05 dB, and after the restore (2,202 cycles) the post-restore MSE check fails and the link falls back to LISTEN (IRQ_STATUS 0x40d).
top_parts_change_5g_s3        The change from ECHO_PARTS 7 to 5 is refused after one block in RESTORE and the link trains again in the new count, with 52.7, 53.4, 50.7 and 45.1 dB in DATA (5 partitions do not suit the cable), the model within 0.21 dB and a clean snapshot. Pair 1 makes one symbol error in the new count at 35.8 dB (slicer_error_wander). The run passed before the model's capture at DATA entry was added to it, which moves the random stream. It passes under Verilator, with the model within 0.37 dB, but takes 24 minutes there at -O0, past its 600 s.
top_parts_change_up_5g_s5     The change from ECHO_PARTS 5 to 7 is refused and trained as specified, with no symbol error and the model within 0.14 dB, but pair 3 reaches 49.7 dB in DATA in the new count against the 50 dB target, where the echo beyond 448 taps allows 54.0 dB in that window. With 8 partitions the same pair reaches 52.6 dB (top_model_short_5g_s1), and the two limits add to about 50.2 dB, so 7 partitions leave pair 3 without margin (echo_parts_10m). Under Verilator pair 3 reaches 50.0 dB, pair 1 makes 62 symbol errors in the new count at 30.1 dB, and its slicer SNR is 0.73 dB above the model's 29.4 dB.
top_parts_change_2g5_s6       At 2.5G the change from ECHO_PARTS 4 to 7 is refused and trained as specified, with 55.0 to 55.5 dB in DATA in the new count, no symbol error there and the model within 0.11 dB. Pair 2 makes one symbol error in DATA in the old count of two partitions, which is below what the cable needs. Under Verilator pair 2 makes 4 symbol errors in the old count and pairs 1 and 3 make 2 and 1 in the new count, at 32.2 and 34.0 dB, with 55.0 to 55.9 dB in DATA and the model within 0.19 dB.
top_parts_change_cap_5g_s7    A request with ECHO_PARTS changed from 7 to 8, placed once a capture runs, is refused after one block in RESTORE with no CAPTURE_DONE and STATUS.SNAP_VALID clear, and the link trains in 8 partitions with 51.8 to 53.0 dB in DATA and no symbol error. It fails because pair 3's slicer SNR is 33.99 dB against the model's 33.44 dB, 0.55 dB apart, with the block ahead as on the other 10 m links at 5G (top_precode_skew_s1). It passes under Verilator, with the model within 0.12 dB.
restore_cancellation          Two causes are fixed: the output and error transform paths stayed with the restore through the refill blocks, so DATA began uncancelled and every pair made 129 to 163 symbol errors from the first DATA symbol, and the cancellers ran the training step of their second gear on the slicer error after a restore, which drove the restored set away (sequencer note, Gear schedules). What is left is the loss of the snapshot round trip: cancellation after a restore is 1 to 3.3 dB below that in DATA before it (top_parts_*), and the tracking step of 2^-18 does not win it back within 4,096 symbols. We expect the restore FFT's output to be the limit. A restored word has an LSB of 2^(w-8-s) coefficient LSB (update note), 8 bits below the spectral peak for a record without a normalizing shift, and on the 10 m link the restored coefficients matched the captured ones only to 48.9 to 53.8 dB. A numpy estimate of the round trip (a one-off script, not in the suite) gives 45 to 47 dB of agreement for a partition with a leading impulse (s of 0 or 1) and 61 dB for a smooth tail, and 53 to 55 dB for the first two with two more bits at the restore output. A finer restore output has not been built.
echo_parts_10m                The echo of the 10 m channel files does not end with the cable. The slow undershoot of the hybrid leakage fills the whole span, so the echo beyond 7, 6 and 5 partitions lies only 52.6, 47.4 and 44.7 dB under pair 3's echo and NEXT at 5G, and beyond 3 of 4 partitions 44.6 dB at 2.5G (white TX, whole response). ECHO_PARTS 7 is the fewest counts that leaves every pair above 50 dB before adaptation, and at 2.5G it still gives all four partitions, so no reduced 2.5G count can meet the target on this channel.
inactive_partitions           No port shows the coefficients of an inactive partition. The partition tests see them in the residual echo and NEXT, fitted on each TX pair's codes over 4,096 symbols, whose taps at the inactive lags must equal the plant's. The fit fails an inactive partition that holds more than half of its taps only where the plant's taps there stand above the fit noise, which on the 10 m link at 5G holds for pairs 1 to 3 but not for pair 0 (tail 69.4 dB, noise 71.6 dB under the echo and NEXT). Treating one active partition as inactive, on a copy of the bench, fails every pair, by 0.5 to 4.1 dB, where the cancellation bound of 2 dB slack does not fail. The model comparison cannot see the count either: the same run replayed with 8 partitions instead of 7 moved the model's SNR by at most 0.02 dB. After a restore that fails as in restore_cancellation the fit noise rises to 36 to 45 dB under the echo and NEXT.
top_precode_phase_2g5_c0_s1   Fails under the simulator since EQ waits for the long-term MSE: pair 1 decides the symbol 37 strobes after the precode switch wrong (code 10 for 11) at 34.3 dB, the first error of top_link_master_2g5_s1. Before the change it passed there, and under Verilator pair 0 erred 58 and 59 strobes after the switch at 33.8 dB (slicer_error_wander); not run under Verilator since. No phase test, under either simulator, had an error less than 8 strobes from the switch before the change.
top_precode_phase_2g5_c2_s1   Passed under Verilator before EQ waited for the long-term MSE (not run there since). Under the simulator pair 1 makes 10 wrong decisions within 64 strobes of the precode switch, the first 12 strobes after it, and 27 symbol errors in DATA at 34.2 dB. Before the change it erred 50 and 51 strobes after the switch (13 in DATA), in a slow excursion of the slicer error of about +0.5 levels that began in EXCHANGE (slicer_error_wander). Copies of the design with the switch one advance late at 5G or early at 2.5G fail at the switch symbol itself.
top_precode_phase_2g5_c3_s1   Passed under Verilator before EQ waited for the long-term MSE (not run there since). Under the simulator, with the switch 21 strobes later than in top_precode_phase_2g5_c2_s1, pair 1 errs at the switch symbol and the next (one code below each), makes 25 wrong decisions within 64 strobes of the switch and then 1,496 errors in DATA at 23.8 dB, so its decisions stop following the partner (data_pair_failure). Before the change it made 8 errors within 64 strobes and 100 in DATA at 32.2 dB.
slicer_error_wander           In DATA the slicer error is dominated by a slow component. Its mean over 128 symbols carries 35 to 42 % of its power on the 100 m channel at 2.5G and 43 to 75 % on the 10 m channel at 5G (top_link_master_2g5_s1, top_model_short_5g_s1), and excursions of about 0.5 levels over some 64 symbols give the bursts of errors one code off in those tests and the precode phase tests. A least-squares fit of the error on the partner's precoded symbols, rebuilt from the decisions and the exported taps of the recorded runs (a one-off script, not in the suite), explains 68 to 83 % of its power on the 100 m channel and 86 to 88 % on the 10 m channel by the symbols 25 to 300 back, and 1 to 7 % by the 24 symbols that the precoder covers. Pair 1 of the 10 m link, which has precursor ISI, reaches 87 % only with the 8 symbols ahead included. The wander is therefore post-cursor ISI beyond the precoder's span that the trained FFE leaves (top_link_master_2g5_s1).
============================  ==========================================================================

Trained-link tests
------------------

These tests train with every register at its reset value except the rate, so they check signal
quality as well as ordering. The 100 m channel at 5G does not leave EQ yet, so they run on the
10 m channel at 5G and the 100 m channel at 2.5G, where the seed-1 runs fail before their corner
case because EQ times out (top_retrain_trained_100m_2g5_s1).

=================================================  ===========================================================================
Test or target                                     Reason
=================================================  ===========================================================================
top_retrain_trained_100m_5g_s1                     The target case. With the equalizer start connected the link leaves EQ (short-term and long-term MSE -17.9/-18.1, -15.4/-15.8, -18.0/-18.4 and -15.3/-17.8 dB), captures in DATA, and the restore reaches DATA in 1,223 cycles (limit 1,536) with no symbol error in the first 3,071 symbols. Over the 4,096 symbols after the restore the PAIR_MSE of pairs 0 to 3 is 2.44, 0.77, 1.83 and 1.28 dB above the 4,096 symbols before the request (slicer MSE 2.33, 0.86, 1.89 and 1.26 dB), so three pairs miss the 1 dB (restore_mse), and after the restore window pair 0 makes 475 symbol errors in 8,192 at -10.2 dB slicer MSE. Before the start was connected the link did not leave EQ.
top_retrain_trained_10m_5g_s1                      The restore reaches DATA in 1,223 cycles (limit 1,536) with no symbol error from the first DATA cycle on. Over the 4,096 symbols after the restore the PAIR_MSE of pairs 0 to 3 is -0.18, 1.09, 0.41 and 0.84 dB above the 4,096 symbols before the request (slicer MSE 0.16, 1.16, 0.23 and 0.64 dB), so pair 1 misses the 1 dB by 0.09 dB (restore_mse). Without an event the two windows before the request differ by up to 0.56 dB. These are the figures since the equalizer start was connected (1.22 dB on pair 1 before). Under Verilator it has not been run since the restore fixes.
top_retrain_trained_100m_2g5_s1                    The link now stays in DATA and captures. The restore reaches DATA in 2,248 cycles, pair 0 makes 7 symbol errors in the first 4,096 symbols, and pairs 0, 1 and 3 come back 3.15, 2.31 and 3.45 dB above their PAIR_MSE before the request while pair 2 comes back 1.47 dB below (restore_mse). After the restore window pairs 0 to 2 make 5, 41 and 20 symbol errors in 8,192, with pair 1 at -7.0 dB. Under Verilator it has not been run since the restore fixes.
top_cable_swap_trained_10m_5g_s1                   The swap to the 100 m cable is caught (MSE check fails, fallback to LISTEN, no second restore), but the relink on the 100 m cable at 5G did not leave EQ (top_link_master_5g_s1). The relink waits out EQ, so the run takes about 6 minutes under Verilator. Not run since the equalizer start was connected.
top_cable_swap_trained_100m_2g5_s1                 Passes in the simulator since the capture lead moved the capture: the link stays in DATA, the swap is caught and the relink reaches DATA. Before that the link left DATA before the capture (freeze_lockup). Not run under Verilator since.
top_clip_burst_trained_10m_5g_s1                   Passes in the simulator since the restore fixes and the capture lead. Before that other pairs froze on their own in 58 STATUS reads (data_mse_swing), the link left DATA 250 blocks into the long burst instead of 256, and the capture after the bursts found no healthy boundary in 120 blocks. Under Verilator the clipped pair 0 also made 4 symbol errors in the 8,192 symbols from 512 after the short burst; not run there since.
top_clip_burst_trained_100m_2g5_s1                 Since EQ waits for the long-term MSE, the 100 m link at 2.5G of the trained-link tests does not leave EQ: after 4,096 blocks pair 1 reads -11.4 dB short-term and -12.8 dB long-term, and the link falls back to LISTEN before DATA. Before the change it left DATA 250 blocks after training (freeze_lockup). The burst is not reached.
top_mse_jump_trained_10m_5g_s1                     Passes in the simulator since the restore fixes and the capture lead. Before that other pairs froze on their own during the short jump (data_mse_swing) and the held pair was still frozen 20 blocks after it ended. Not run under Verilator since.
top_mse_jump_trained_100m_2g5_s1                   Since EQ waits for the long-term MSE, the 100 m link at 2.5G of the trained-link tests does not leave EQ: after 4,096 blocks pair 1 reads -11.4 dB short-term and -12.8 dB long-term, and the link falls back to LISTEN before DATA. Before the change it left DATA 250 blocks after training (freeze_lockup). The jump is not reached.
top_retrain_capture_trained_before_10m_5g_s1       Passes in the simulator since the restore fixes (restored in 1,217 cycles before them, with 70 symbol errors on pair 1 after the restore window). It passed under Verilator before the fixes and has not been run there since.
top_retrain_capture_trained_at_10m_5g_s2           Passes in the simulator since the capture lead moved the capture. Before that the link left DATA for LISTEN while it settled after training (freeze_lockup). It passed under Verilator before the fixes and has not been run there since.
top_retrain_capture_trained_after_10m_5g_s3        The request one cycle after the boundary that the bench expects (six blocks after the command) found no capture running, so that block end was probably not healthy (data_mse_swing), and the old snapshot was restored in 1,279 cycles. No symbol error followed the restore window.
top_retrain_capture_trained_at_100m_2g5_s2         Pair 0 leaves EQ with both averages under the threshold (long-term -14.1 dB) but reads 0x5F6A (-4.3 dB) 50 blocks into DATA and stays near there (data_pair_failure). The request in the boundary cycle restores the old snapshot in 2,304 cycles, and after the restore window pair 0 makes 6,897 and pair 1 126 symbol errors in 8,192. Before EQ waited for the long-term MSE, pair 0 left EQ on a short dip of its MSE with a long-term -4.4 dB. Under Verilator, on earlier RTL, the capture before the test found no healthy boundary in 120 blocks.
top_retrain_rate_down_trained_10m_s1               After the relink at 2.5G on the 10 m cable pair 2 makes 2 symbol errors in 8,191 at -11.7 dB in the simulator, and under Verilator, whose random streams differ, pair 1 made 2 at -11.7 dB (slicer_error_wander). It passed in the simulator before the capture lead moved the capture, and with it the relink, by five blocks.
top_retrain_capture_trained_rate_after_10m_5g_s3   The request with the new rate spends one block in RESTORE and falls back as specified, but STATUS.SNAP_VALID stays set afterwards, in the simulator since the capture lead and under Verilator before. That is the outcome when no capture was running, so the boundary was probably not healthy (data_mse_swing). The bench cannot see whether a capture started, and this was not confirmed.
top_snap_corrupt_trained_10m_5g_s1                 The corrupted record is refused and the link falls back, but after the full relink on the 10 m cable pair 1 makes 11 symbol errors in 8,192 at -12.4 dB in the simulator (slicer_error_wander). It passed before the capture lead moved the capture, and with it the relink, by five blocks. Nothing in the relink differs in function.
top_snap_corrupt_trained_100m_2g5_s1               Passes in the simulator since the capture lead moved the capture. Before that the link left DATA before the capture (freeze_lockup). Not run under Verilator since.
freeze_lockup                                      The long-term MSE holds while its pair is frozen (receive equalizer note, MSE), and the jump check compares the short-term MSE with it, so a pair whose MSE settles more than MSE_THRESH.JUMP above the held value never thaws, and the freeze limit then raises a retrain. On the 100 m channel at 2.5G (seeds 1 and 3) pair 0 froze on entry to DATA with its long-term MSE held at 0x1888 and 0x1D4E while its MSE stayed at 0x2944 to 0x4BFF, and after 256 blocks the link fell back to LISTEN, with no snapshot to restore. Those pairs had left EQ on a dip of their short-term MSE. EQ now also waits for the long-term MSE, so a pair enters DATA with a long-term MSE under 0x0A00 and freezes on a jump only above 0x3A00 (-6.4 dB), which a pair that still follows the partner should not reach (data_mse_swing saw up to 0x2D75). The seed-1 runs now time out in EQ instead. The mechanism itself is unchanged, and in the probe of data_pair_failure the link again left DATA after 16,448 symbols, the length of the freeze limit.
data_pair_failure                                  On seed 2 on the 100 m channel at 2.5G a pair that left EQ with both MSE averages under the threshold (long-term -14.1 dB) stopped following the partner in DATA. In top_retrain_capture_trained_at_100m_2g5_s2 pair 0 read 0x5F6A (-4.3 dB) 50 blocks into DATA. In a probe of top_link_master_2g5 on seed 2 (not in the list) EQ ended after about 3,150 blocks, pair 1 erred from 56 symbols after the partner's first precoded symbol, made 8,448 errors in 16,448 DATA symbols, and the link fell back to LISTEN after them (pair 2, which failed there with the earlier exit, made none). top_precode_phase_2g5_c3_s1 shows the same on pair 1 from the switch symbol. The cause is not found.
data_mse_swing                                     With no disturbance, the short-term MSE of a 10 m link at 5G in DATA moved between 0x021B and 0x0C7D on pair 0 and between 0x0691 and 0x2D75 on pair 1 in consecutive reads 50 blocks apart, far beyond the 12 % scatter that the MSE_THRESH.JUMP default assumes. Some pair was frozen by the jump check in 7 of 8 such reads, so other pairs freeze during a clip or jump on one pair and most capture boundaries are unhealthy. The cause is not found.
restore_mse                                        After a fast retrain on an unchanged channel some pairs come back above their MSE before the request, by up to 1.5 dB on the 10 m link at 5G and 2.3 to 3.5 dB on three pairs of the 100 m link at 2.5G. Part of it is the cancellation lost in the round trip (restore_cancellation). The FFE also runs its second gear (2^-12 against the tracking 2^-13) for the 640 blocks of GEAR_FFE.DUR1 after a restore, which raises its gradient noise: a copy of the design with every loop at SHIFT_TRACK after a restore brought the 10 m link back within 0.14 dB PAIR_MSE and 0.51 dB slicer MSE on every pair in top_retrain_trained_10m_5g_s1. That gear is the register default, which we have not changed. The 100 m link at 2.5G is still converging when it captures, so its snapshot is older than the state before the request.
=================================================  ===========================================================================
