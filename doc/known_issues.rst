Known issues
============

The list holds the tests that fail, the targets that are missed, the features that are not
built yet and the weaknesses that a probe or reasoning found, a line and a reason each. A
test named here is still run by ``make test``, and its failure is reported without failing
the target. Each line leaves the list once its cause is fixed.

============================  ==========================================================================
Test or target                Reason
============================  ==========================================================================
rxeq_reference_gap            On the 100 m channel decision-directed training leaves the hardware and the equalizer bench's reference up to 1.45 dB apart on a pair (rxeq_ref100m_5g_s4, pair 2, and 1.37 dB on seed 4 of the 2.5G run by hand), against the 1.5 dB window, so that check has little margin there.
model_comparison_scope        The block and model comparison runs in every link test that reaches DATA but these. The 2.5G precode phase tests do not take it, because its capture freezes every loop about 140 symbols into DATA and pair 1 of c0 and c1 then makes 5 symbol errors during the freeze, where those runs pass without it. Of the corner tests only the three trained retrain tests take it, over the window before the request (within 0.17 dB of the column each one checks in make test of this tree), and the others have no dump for the model. top_link_swapped_5g_s1, which reaches DATA with the wires of pair 1 swapped and its polarity bit set, runs with +model=0, so it does not take the comparison either, and no reason is recorded for that setting.
exchange_phase_step           In a 2.5G slave the sampling phase moves in EXCHANGE, by 0.004 UI in top_link_slave_2g5_p100_s4 in make test of this tree (from -0.068 to -0.064 UI against the partner), and the data detector pulls it back in DATA. The move is the wander of the training detector, whose sample carries the whole ISI of the channel, and not a step of EXCHANGE: a probe that unwraps the phase code (not kept) saw the phase wander over 0.033 UI in the last 80,000 symbols of EQ and move by -0.008 UI over EXCHANGE in top_link_slave_2g5_p100_s6 on 1ab80ab and 738a55b. Pair A has the least margin of the four pairs (slave_pair_a_gain), so a draw with a larger wander at the switch may still err. No 2.5G run has been probed since the slave keeps its LISTEN taps.
slave_timing                  With the training gears the frequency of a slave wanders by 1 to 3 ppm around the offset, which we put down to the ISI of the 100 m pulse in the detector sample (not verified), so lock within 1 ppm for eight windows can take most of LISTEN (262,400 symbols in top_link_slave_p100_s1 on an earlier tree). In make regress of 822601f, with the detector target at its reset value of 24, lock came after 57,856, 65,408, 27,136 and 36,416 symbols (top_link_slave_p100_s1, _m100_s2, _0ppm_s1 and _0ppm_s3), 0.9 to 1.2 ppm from the offset, and the frequency held through TIMING was 0.5 to 1.5 ppm off. The lock detect needs the mean detector output of every lock window within a band of the target, so a decision-directed loop that holds a wrong frequency while its phase slips does not lock (timing_slip_s1, timing_2g5_slip_s2). A loop whose decisions do not follow the partner at all, with a target of zero, gives a detector mean of zero and would still pass that phase test (found by reasoning, not seen). Pair A's MSE would catch it, but the timing unit does not see it.
timing_ring_margin            timing_ring_m200ppm_s1 passes, and both simulators print the same acquisition figures. With the ring gear (18 degrees of phase margin) lock rises 83,968 to 111,616 symbols into the 120,000 of acquisition on test seeds 1 to 12 under Verilator, all passing. On Verilator's own random stream, which the bench no longer uses, lock rose after 87,040 symbols and fell again before the end of acquisition, so the outcome can still turn on the noise draw.
deskew_margin                 The deskew test (top_model_short_5g_s1, skew of 50 ns) passed with slicer SNR 47.7 to 51.6 dB and no symbol error with the equalizer start connected. Seeds 2 to 4 have not been run with the start. Before it, those seeds passed in the simulator with pair 1 at 30.7 to 34.8 dB.
slave_pair_a_gain             A slave's pair A keeps its FFE main tap at 1.0, so the AGC gain alone sets the scale of its output, and its slicer SNR follows the gain (on earlier trees pair 0 of top_link_slave_p100_s1 gave 31.96 dB at a gain of 485 and 36.79 dB at 589). In make test of this tree pair 0 reads 37.63 dB in top_link_slave_p100_s1 (model 37.78 dB) and 35.29 dB in top_link_slave_0ppm_s3 (model 35.37 dB), and the logs give no gain. The block stays within 0.2 dB of the model, which pins the same tap, but the target that gives pair A its best SNR on a cable is not known.
slave_eq_tracking             Until the partner's signal reaches the detector at the start of TIMING the Mueller-Muller part is zero, and the target alone moves the phase early, by about 0.2 UI in the first 1,000 symbols at 5G. The trim of TIMING takes it back within about 6,000 symbols (timing note, The phase trim of TIMING).
synth                         make synth of 264f6d4 (this tree's RTL), with clock gates inferred in synthesis, meets 400 MHz with 45.6 ps of setup slack (the exponent alignment of the filter bank), but only with synthesis built for 85 % of the period and a fan-out limit of 16. At the default aim the RTL missed by 25 to 40 ps in the single-cycle multipliers of the transform unit, filter bank and update, which cannot be split further without changing the canceller latency. The slack of a unit moves far between runs when the text of another unit changes: the filter bank's path met with 105.8 ps on fa26cfb with the same RTL, and the equalizer solver's output conversion (out_q through the shift to wide_q) missed by 92.0 ps on 9d436e3 with its RTL unchanged. A path that has met once can therefore miss after an unrelated change, and the long combinational paths of the solver are the likeliest to.
pnr                           Layout runs unit by unit with port delays in place of the neighbours (README, Layout), so no run times a path between two units or the reset net from the synchronizer to the units (reset_tree_timing). Every unit was laid out from this tree's RTL and passes with no router DRC or antenna fault and positive recovery and removal slack at both corners, with 2.4 to 16.0 ps of hold slack, of which the deskew keeps only 2.4 ps, the precoder 5.7 ps and the sequencer 6.5 ps. u_update keeps 94.4 ps of setup slack, from its snap_job_i port (30 % of the period outside the unit) into its store interface. make eq proved every routed netlist equal to the RTL of this tree, with unknowns of the reference taken as free, and the proof of u_regs leaves its clock crossings unchecked. The reference tool warns that the error delay line read of u_ecsum and the tap read of the equalizer's identification (abt_rxeq_ident.sv) can pass the end of their arrays. make gls runs the netlist of make synth of 264f6d4 in the simulator only, because under Verilator, with its memory held to 6 GB on the shared machine, the build ran out of memory 32 s into reading the netlist (no larger build was tried), and x_init refuses a two-state start in any case. The routed netlists have not been simulated.
ci_time                       The CI run aims at half an hour, and lint, test and elab at ten minutes. .ci/run on a clean clone of 85644b9 with an empty HOME passed in 6,647 s on 8 cores, bound by make coverage (6,646 s, of which 1,610 s the build of the top-level bench), with make test at 3,691 s at a load of up to about 55, so both aims are missed. A run of ad71271 on a quieter machine took 3,141 s, and a run of 1a88724 on this machine failed when the top-level build reached the runner's earlier limit of 1,800 s.
plant_through_tail            The through responses of the channel files stop at 256 taps (128 at 2.5G) and drop the transformer's slow undershoot, whose sum is -4.3 times the main cursor at 5G. The plant's far-end path therefore passes DC, and the baseline wander of the full response (-18.7 dB of the main cursor at 5G, -20.4 dB at 2.5G) never reaches the design. Fractional sampling phases are the band-limited interpolation of symbol-spaced taps, with no excess bandwidth. The plant can add a slow disturbance to one pair's receive signal from a given symbol of DATA on (plusargs wander_pair, wander_kind of sine or lowpass, wander_lsb, wander_period and wander_from), and no test of the lists turns it on. Run by hand on this tree (+TEST=wander_lift, 100 m link at 5G, seed 1, wander on pair 1, slicer MSE over 4,096 symbols against the mean of two windows without it, which differed by up to 0.3 dB), a sine of 4 ADC LSB lifted pair 1 by -0.06, 0.22 and -0.11 dB at periods of 256, 1,024 and 4,096 symbols and one of 128 LSB by 7.12, 2.72 and 0.70 dB, one-pole low-pass noise of 8 LSB rms lifted it by 5.29, 2.19 and 0.65 dB at wander_period of 256, 1,024 and 4,096 symbols (three symbol errors at 256 symbols), and a sine of 256 LSB at periods of 512 to 2,048 symbols made 191 to 345 symbol errors per window and the link left DATA.
adc_offset                    The ADC model has no offset, so no top-level test checks that DC removal settles a real offset. With a time constant of 4,096 symbols the 64 AGC blocks (4,096 symbols) remove only about 63 % of it, and the trim of ECHO and NEXT settles the rest (checked in conv_s1 and conv_s2), with that offset in the canceller error early in ECHO.
data_tracking_gain            In DATA the canceller adapts each bin at the tracking step times the FFE's gain in that bin, so bins where that gain is small track slowly and a bin with zero gain not at all. With taps -0.6, 1, -0.6 and step shift 3 the bins below the zero crossing rose only from 19.4 to 29.1 dB in 1,000 blocks (canceller_chain_data_dc_5g_s5, make test of 22914e4). How much the rotation gives the 100 m link in DATA has not been measured, because no run of that link without it was made.
data_tracking_step            With the reset value of SHIFT_TRACK (18) the canceller tracking in DATA changes nothing that the link tests measure. On copies of the RTL of a378f39, run by hand, stopping the canceller updates in DATA moved the DATA cancellation of top_deskew_50ns_s1 (whose stimulus top_model_short_5g_s1 now runs) by at most 0.3 dB. Written through the gear registers, a tracking shift of 12 took that test from 51.4 to 52.3 dB at the end of NEXT to 39.6 to 45.1 dB in DATA, and 10 to 27.2 to 35.2 dB, as the gradient noise of the slicer error would. At shift 12 a slicer error taken one symbol late gave within 0.9 dB of the same figures, so these runs cannot show that the slicer error is aligned to its block.
capture_length                After its lead a full 5G capture freezes the loops for 28.0 blocks (1,792 cycles, canceller_snap_lead_full_5g_s5), as planned, but the store stays busy and the snapshot window refuses access until the header write 31.0 blocks after the boundary (1,986 cycles, 1,988 in top_snap_window_busy_s1, make test of d1b34a5), because the last records leave the transform unit about three blocks after their sweep. The lead holds the gradient constraint for five blocks before every boundary and delays a commanded capture by five blocks. A capture started without the lead, with constraints in flight, freezes the loops for 31 blocks and ends after 33.9 (canceller_snap_full_5g_s3).
dfe_self_lock                 In the model's decision-directed training a pair can lock onto its own decisions: on the 100 m channel at 5G with the main tap at 14 and seed 1, pair 2 ended EQ with every FFE tap at zero and a DFE that reproduces its own decisions, seen in two of thirteen runs on that channel (main taps 10, 12 and 14, seeds 1 to 4). The block restarts such a pair in EQ when the mean of y a over a window of 8,192 decisions falls under 4.5 levels at a short-term MSE under -6 dB (receive equalizer note, Pairs that do not follow the partner), and the unit tests rxeq_restart_self_lock_s1, rxeq_restart_solve_void_s2 and rxeq_turn_open_window_s3 check the restart and the turn at the equalizer's ports. No test checks the restart and its EQ time at the top level, the restart at 2.5G, or the EQ exit held in the cycle of a turn, because start_done_o is low at the only turn tested. In make test of this tree top_link_slave_0ppm_s1 restarted pair 1 between its EQ block reads 0 and 256, at a window correlation of 0.00 levels and a short-term MSE of -9.5 dB, which is the own-decisions condition. The pair trained again and the test passed, but the bench prints the restart and checks neither it nor its timing, and its cause was not traced.
top_parts_10m_5g_s1           On the 10 m channel at 5G with ECHO_PARTS 7 the link reaches DATA with no symbol error in 71,686 symbols, but pair 3 misses the target before any restore. Pairs 0 to 3 end NEXT at 51.2, 52.4, 51.1 and 49.6 dB and measure 52.4, 53.5, 52.0 and 48.7 dB in DATA, where the echo beyond 448 taps allows pair 3 only 51.3 dB in that window (echo_parts_10m) and the gradient noise of the last gears about 54 dB. After the restore the pairs reach 52.2, 53.3, 51.4 and 49.0 dB over the first 4,096 symbols and 52.5, 53.1, 51.3 and 49.8 dB in the later window (where the tail allows 54.2 dB), with no symbol error and the MSE back within 0.5 dB (restore_cancellation), so pair 3 fails both checks by the channel's echo tail rather than by the snapshot. The figures are those of make test of this tree.
restore_cancellation          The snapshot round trip costs cancellation, though rows 1 to 3 of every canceller record carry a shift of their own beyond the record exponent (snapshot store note, Round-trip loss). On the 10 m channel with ECHO_PARTS 7 the link in the later window after the restore is 1.1 dB above (pair 3, whose window in DATA had a lower bound from the inactive echo) to 0.7 dB below its cancellation in DATA before the request at 5G (top_parts_10m_5g_s1), and 0.1 to 1.0 dB below at 2.5G (top_parts_10m_2g5_s2, 53.8 to 55.3 dB), both in make test of this tree. The model study (dv/unit/canceller/snap_round_trip_study.py) puts what the round trip alone leaves on the 10 m channel at 5G at 60.6, 62.4, 60.7 and 56.6 dB under the echo and NEXT of pairs 0 to 3, nearly all of it in the first echo partition. The largest loss left is the power-of-two record exponent: pair 3's first partition peaks just above 1,024, and a full-scale peak would raise that pair to about 61 dB, but the trailer has no spare bit for a finer exponent step. The cancellation rises by up to 0.8 dB from the first 4,096 symbols after the restore to the later window, while the re-convergence gear of 1,024 symbols and then the tracking step adapt.
echo_parts_10m                The echo of the 10 m channel files does not end with the cable. The slow undershoot of the hybrid leakage fills the whole span, so the echo beyond 7, 6 and 5 partitions lies only 52.6, 47.4 and 44.7 dB under pair 3's echo and NEXT at 5G, and beyond 3 of 4 partitions 44.6 dB at 2.5G (white TX, whole response). ECHO_PARTS 7 is the fewest counts that leaves every pair above 50 dB before adaptation, and at 2.5G it still gives all four partitions, so no reduced 2.5G count can meet the target on this channel.
inactive_partitions           No port shows the coefficients of an inactive partition. The partition tests see them in the residual echo and NEXT, fitted on each TX pair's codes over 4,096 symbols, whose taps at the inactive lags must equal the plant's. The fit fails an inactive partition that holds more than half of its taps only where the plant's taps there stand above the fit noise, which on the 10 m link at 5G holds for pairs 1 to 3 but not for pair 0 (tail 69.4 dB and noise 69.4 dB under the echo and NEXT in DATA of top_parts_10m_5g_s1, make test of this tree). Treating one active partition as inactive, on a copy of the bench, fails every pair, by 0.5 to 4.1 dB, where the cancellation bound of 2 dB slack does not fail. The model comparison cannot see the count either: the same run replayed with 8 partitions instead of 7 moved the model's SNR by at most 0.02 dB. After a restore that fails as in restore_cancellation the fit noise rises to 36 to 45 dB under the echo and NEXT.
model_high_snr                The requirement's reference is the double-precision model on the 100 m reference channel, and there every pair of the link tests is within 0.19 dB of it in make test of this tree (top_link_master_5g_s1, top_link_master_2g5_s1 and _s2, the 5G slaves top_link_slave_p100_s1, _m100_s2, _0ppm_s1 and _0ppm_s3, top_link_slave_2g5_p100_s4, top_retrain_trained_100m_5g_s1 and _2g5_s1). On the 10 m links at 47 to 53 dB the block is up to 0.88 dB below the double-precision model (pair 3 of top_precode_phase_5g_c0_s1, and 13 of the 60 pairs of the 15 10 m link tests are more than 0.5 dB below), which is outside the requirement's channel. These tests hold it within 0.5 dB of the model in the formats of the equalizer and converter notes instead, where it is within 0.33 dB (pair 0 of top_precode_phase_5g_c3_s1), so the margin of that check is 0.17 dB (make test of this tree). The gap comes from those formats, mostly the 14-bit FFE taps of the filter, which cost 0.17 to 0.44 dB on these links and 0.17 to 0.51 dB all together (dv/model/formats_study.py on top_precode_skew_s1 of an earlier tree), and the rest is the block's own distance from the formats model.
reset_tree_timing             The clk_i reset leaves the synchronizer u_rst_sync of abt_top from one flop and resets every register of the twelve units. The layout of each unit times its release from the unit's rst_ni port with 750 ps outside the unit (recovery and removal at every register), but the net from the synchronizer to the units' ports is timed only by make synth, with ideal clocks and wire loads and recovery alone, because the top is not laid out. Its 2,108.7 ps of recovery slack (build/synth/recovery.rpt) rests on one inverter driving 28,884 set pins, whose buffer tree synthesis leaves to layout, and synthesis times no removal at all. Likewise the path from the transform unit's output registers, through the few gates of first and idx on tx_spec_o, into the update's stage 0 and its constraint launch (u_launch.con_o) is timed in each of the two units against the 30 % port delays and not across them, as every other path between units is.
snapshot_write_back           Found by reasoning, not tested: a set that software writes back through the window and validates with its mark is restored in the training it is written in, whichever training it was captured in, because the block cannot tell where a set came from (interface specification, Snapshot and fast retrain). A set of an earlier training written back that way would give wrong decisions in DATA until the post-restore check fails after RESTORE.WINDOW blocks. Every other path by which a set could outlive its training ends at the invalidation on entry to LISTEN or AGC.
jump_margin_100m              The MSE jump check and the capture margin have little room on pair 1 of the 100 m link at 5G. In the 200,000 undisturbed DATA symbols of top_link_master_5g_long_s1 (make test of this tree) pair 1's highest block MSE was 0x0CE7 against its jump level of 0x1277, 1.56 dB under it, with a long-term MSE of 0x06B7 (-15.8 dB, 1.7 dB under the EQ exit level), and all 3,143 block ends were healthy capture boundaries. Pair 1's short-term MSE rose at most 0x0354 over its long-term MSE against the MSE_MARGIN.CAPTURE of 0x0400, and the freeze monitor gives that rise a standard deviation of 159 (0x009F) on pair 1 and 82 to 85 on the other pairs, so the capture margin is about 6.4 deviations on pair 1. make regress of this tree keeps pair 1 1.87 and 1.81 dB under its jump level on seeds 2 and 3 with every block end healthy. The rise is the short-term MSE's own noise (an exponential 128-symbol average of a Gaussian error squared scatters by sqrt(2/255) of its mean) and the wander of the FFE taps under the gradient noise of the tracking step, with the slow slicer error of the through response's tail beyond the FFE's reach on top (receive equalizer note, Slow slicer error). A pair that loses its signal reaches about 0x5AD4 there (top_mse_jump_trained_100m_5g_s1, pair 2, make test of this tree), 8.5 dB over pair 1's highest healthy block MSE in the long run. The 6 dB that such an event needs therefore leaves about 2.5 dB to share with the healthy scatter on seed 1, whatever the register values, so another draw or a longer run can still freeze it for a hold without an event or move a capture. On the 10 m link the lost pair's block MSE reached 0x58F1, 7.45 dB over the floor (top_mse_jump_trained_10m_5g_s1, pair 2, make test of this tree), which bounds the floor from above. Only pair 2 of seed 1 was disturbed in the jump tests, and no other seed was run. The other long runs of make test of this tree keep every block end healthy, with the closest pair 12.92 dB under its jump level on the 10 m link at 5G (top_link_master_10m_5g_long_s1, 1,893 of 1,893) and 8.18 dB at 2.5G (top_link_master_2g5_long_s1, 1,892 of 1,892).
restart_replay                Found by a probe, not seen to fail: the canceller sum reads the blocks written before a pipeline restart back at the new rate without their estimates (canceller sum note, Pipeline restart), four 2.5G blocks after a change to 5G and two 5G blocks after a change to 2.5G, and the same number of blocks at an unchanged rate. A slave adapts its AGC gain, FFE, DFE and timing loop in LISTEN, so after a fallback its LISTEN training starts on 256 symbols at 5G (128 at 2.5G) taken before the fallback, with its own transmitter on and its echo uncancelled, and after a rate change taken at the other rate. In top_freeze_rate_up_s1, a master on the 10 m channel, the four replayed blocks of r had a mean square of 107,000 to 111,000 LSB^2 against 94,000 to 102,000 in the three whole blocks after them, and in top_freeze_rate_down_s2 the two replayed blocks 99,000 and 110,000 against 94,000 to 115,000, so on that channel the level of r hardly changes at the restart. No slave was run through a fallback or a rate change to see whether this moves its LISTEN training.
untrained_restart_margin      Found by reasoning, not seen to fail: a slave keeps a pair's LISTEN taps over its entry to AGC only while its short-term MSE is under 0xC000 (-1.25 dB), and over the 24 slave draws of make regress pairs 1 to 3 read -1.6 dB at the highest where they had trained and -0.9 dB at the lowest where they were restarted, so the level has about 0.35 dB on either side, and a pair still training can fall on either side of it on the 128-symbol average and lose its LISTEN training to a restart. Pair A is kept whatever its MSE (-0.7 dB in top_link_slave_p100_s5), so an untrained pair A is left to TIMING and to the restart in EQ. The restart in EQ acts after four window ends at or above 0xC000 and gives the pair 32,768 symbols before the next, so a pair that is restarted late in EQ may not finish its start before the limit, and a slow pair that sits above -1.25 dB for four windows is restarted though it would have trained (pair 1 of top_link_slave_p100_s4 read -1.2 dB at EQ block 256 and followed the partner by block 512). No master draw was probed for pairs above -1.25 dB in EQ (receive equalizer note, Pairs that do not follow the partner).
model_rxeq_lock               test_an_untrained_pair_is_restarted_after_four_windows fails because the formats model truncates the FFE's pair sums as the RTL does (reference model note, Formats). The noise-only pair is restarted by the MSE rule after 4 and 8 windows, as the test expects, and its short-term MSE lies at 0.90 to 0.95 at every window end, so the correlation rule cannot act on it. The test also asserts that every window mean of that pair lies at or above the correlation level of 4.5 levels, to show that only the MSE finds the pair, and the means of windows 3, 4 and 8 of its one noise draw are 4.125, 4.312 and 3.812 levels (make test, and the test's draw replayed by hand with a record of the means). That premise rests on one draw, which has no margin.
mutants                       The equivalence check of the planted-fault table (mutation testing note, Running) reads a module with its default parameters only. Its reader makes a write past the end of an unpacked array a write of an unknown word into the array (a loop to 5 over four words writes word 0), which the language and both simulators ignore. The proof from reset starts registers without a reset from independent values on the two sides (m05 failed so on snap_wdata_o of abt_regs_file in the reset cycle), and it refuses modules with clock gates. Two fault operators of the drawing script can write a line that does not build (m56 and m66).
m08                           Planted fault m08 sets capture_auto_q of abt_seq after every state change, and survives every test. The flag is recomputed at every block end in DATA before any capture lead ends, so its value is never used (mutation testing note, Survivors of the first draw). The equivalence check fails only on the partition of capture_auto_q, whose value differs, and the proof from reset gave no answer within 1,500 s.
m31                           Planted fault m31 runs the reset loop of the job descriptors of abt_xform_path to i <= Jobs, which by the language only adds a write to index Jobs of count_q and desc_q, past the end of both arrays, and survives every test. The recorded equivalence call does not run, because the reader refuses abt_xform_core and abt_xform_pair as black boxes since they take type parameters, a run without them did not finish, and the proof from reset refuses the path, whose pairs hold clock gates. The reader would also make the extra write one into index 0 (mutation testing note, Running).
m41                           Planted fault m41 casts the first operand of a subtraction in abt_fbank to COEF_W + 2 bits instead of COEF_W + 1, which by the language keeps every bit of coef_diff_q, and survives every test. The equivalence check was not run on the 11,822 partitions of abt_fbank, and the proof from reset refuses the module, which holds clock gates.
m47                           Planted fault m47 runs the adder-tree loop of abt_rxeq_ffe (line 134) to i < 17, so it writes sum1_q[16] and reads pair_sum[16], both past the end of their arrays, which the language defines as an ignored write and a default read. rxeq_ffe_lms_s1 gives the same trace byte for byte with and without it in the simulator and under Verilator, and no test can see it. The equivalence check cannot prove it, because the reader makes the extra write one of an unknown word into sum1_q[0], and both waivers of the target are taken (m03 and m05).
m51                           Planted fault m51 tests the curvature of the equalizer solver with acc_q > 1 instead of > 0, which differs only for a dot sum of exactly 1, and survives the solver and start tests. A probe of the solver bench (not kept) saw sums of 1.15e11 and more in rxeq_solve_5g_s1 and no magnitude under 2.3e7 on identified channels written by hand to be ill-conditioned, and the bench's floating-point reference cannot tell where the solver's integer sum is 1, so no directed case was written (mutation testing note, Second draw).
m64                           Planted fault m64 sets the reset value of flip_d_q in abt_xform_pair to 1. The only words that use that value are formed from registers that no element after reset has loaded, so they belong to no job, and the fault survives the path, unit and canceller tests, a mid-traffic reset included. The partition proof never accepts a reset value, the proof from reset refuses the pair, which holds clock gates, and both waivers are taken (m03 and m05).
============================  ==========================================================================

Trained-link tests
------------------

The trained-link tests train with every register at its reset value except the rate, so they
check signal quality as well as ordering. They run on the 10 m channel at 5G and the 100 m
channel at 2.5G, and the target case also on the 100 m channel at 5G. The rows below concern
them and the other link tests.

=================================================  ===========================================================================
Test or target                                     Reason
=================================================  ===========================================================================
slave_2g5_data_cancellation                        make regress of this tree passes the 2.5G slave on seeds 1 to 6 (55.4 to 57.2 dB in DATA), but the drop check has little margin there. The 1,024-symbol windows of the 2.5G slave vary by up to about 1 dB within a run, and pair A, whose slicer error drives its canceller's tracking, has the largest error of the four (slave_pair_a_gain). On 738a55b top_link_slave_2g5_p100_s6 failed with pair 0 at 55.3 dB of cancellation in DATA against 56.3 dB at the end of NEXT, more than the 1 dB drop that the link test allows. These runs do not show that the converter's limit of one fine offset step per 1,024 DATA symbols (converter note, Held offset and fine offset) removed that fall, because seeds 2 and 6 also passed without it.
fbank_output_saturation                            The filter bank takes each block's output shift from the previous block's peak and from a slow level of the block peaks, with an 18-bit output word at a margin of 3.25 bits over the level, into 20-bit cores of the output IFFTs (filter bank note, Sudden peaks). In 8,355,840 pair blocks of model runs in DATA (dv/model/fbank_wide_study.py --rates) no block saturated, which bounds the rate below 3.6e-7 per pair block, 2.2 a second on each pair at 5G, at 95 %, and the largest block peak was 0.29 of full scale. The tone bursts of dv/model/tx_peak_study.py saturated no block phase on the 100 m and 10 m channels at either rate with the coefficients scaled over the level's octave (fbank_wide_study.py --burst-scales), but came to 0.999 of full scale on the 10 m channel at 5G and 0.998 at 2.5G at the worst place, so such a tone on a short cable has almost no headroom. The tone after random levels without quiet blocks was not run at this margin. In make test of eeb46f9 no output slot saturated in DATA in any of the link tests, and over all 104 top-level tests of its test list only ECHO saturated (82 slots in all), which bounds the RTL's rate only below 1.3e-5 per pair block at 95 %. In the same run the tone bursts of top_tx_peak_100m_5g_s1 and top_tx_peak_100m_2g5_s1 saturated no slot and came to 0.54 and 0.39 of the limit, and in top_tx_peak_100m_2g5_s1 the windows 2,048 symbols after the bursts lay at most 0.8 dB under the window before them (pair 3, 56.0 against 56.8 dB, where 1.0 dB is allowed). The first block of ECHO whose sums carry coefficients (the third block of ECHO at 5G, the second at 2.5G) can still saturate, because the blocks before it have zero sums and the level is not set, so its shift is 0. In those runs it saturated 1 to 3 slots on one to three pairs in every run on the 100 m channel at 5G (peaks up to 1.68 of the limit), 1 or 2 slots on two pairs of top_link_slave_2g5_p100_s4 and top_link_master_2g5_s2 at 2.5G (peaks up to 1.53 of the limit), and no slot on the 10 m channel at 5G. These slots fall in the first blocks of echo training, whose error the next updates take, and what they cost the training was not measured. The first six blocks of TIMING came to at most 0.67 of the limit in these runs.
swap_training_draws                                Full training after a cable swap from 10 m to 100 m at 5G (top_cable_swap_trained_10m_5g) has turned on the draw of TIMING, where the equalizer trains from the unit impulse. make regress passed seeds 1 to 6 of this swap on 738a55b, where runs by hand on earlier trees had failed seeds 3 and 4 (4 symbol errors on pair 3, and a pair 1 that left TIMING with its decisions wrong and held EQ to its limit, so that the link fell back again). Which change turned those draws was not traced, so the outcome may still turn on the draw.
data_pair_failure                                  With MODE.LMS_ONLY (+lms_only=1, not in the test list) a probe of top_link_master_2g5 on seed 2 of this tree made no symbol error and stayed within 0.1 dB of the model on every pair, but pair 0's cancellation in the first DATA window fell to 54.7 dB against 56.2 dB at the end of NEXT, which the link test fails on. The cause was not traced.
data_mse_swing                                     With no disturbance, the short-term MSE of a 10 m link at 5G in DATA once moved between 0x021B and 0x0C7D on pair 0 and between 0x0691 and 0x2D75 on pair 1 in consecutive reads 50 blocks apart, and the jump check of that earlier tree froze some pair in 7 of 8 such reads. make test of this tree does not show it: the highest block MSE of top_link_master_10m_5g_long_s1 is 0x00D1 (pair 1), its long-term MSE at the end 0x0025 to 0x005B, no pair froze (its log gives no short-term MSE), and the eight short-term reads of top_mse_jump_trained_10m_5g_s1 before its jump lie between 0x001F and 0x006F. The cause of the swing was not traced. The likeliest is the slow slicer error, (receive equalizer note, Slow slicer error), but no run of the old tree was repeated to show it.
top_retrain_trained_10m_5g_s4                      Fails in make regress of this tree over symbols 3,072 to 4,095 after the restore, with pair 0's PAIR_MSE 1.08 dB and pair 2's slicer MSE 0.94 dB above the 4,096 symbols before the request and no symbol error. The restore does not cause it. A copy of the bench (not kept) traced the same run on 2a4fe09, which gave 1.07 and 0.94 dB: the restored FFE taps and AGC gains equal those captured, the DC trims differ by at most 1/16 LSB, the master's timing does not move, and the cancellation in r of pairs 0 and 2 is 51.3 to 52.5 dB in the four windows of 1,024 samples after the restore against 51.6 to 52.3 dB before. The same draw with the request left out reads pair 0 0.97 dB and pair 2 0.94 dB above the window before (pair 2's slicer MSE 1.14 dB, a failure of its own), and over that window and ten more of 1,024 symbols the run with the restore stays within 0.3 dB of the one without on every pair. The check compares 1,024 symbols with one draw of 4,096 on a link whose error power moves by up to 1 dB between such windows with no event, so it fails on an undisturbed link too. In both runs a reference over the 8,192 symbols before the request and four windows of 1,024 symbols from about symbol 5,300 after the event differ by at most 0.27 dB.
=================================================  ===========================================================================
