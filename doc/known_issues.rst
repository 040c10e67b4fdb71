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
rxeq_reference_gap            The equalizer bench's reference now starts each pair where the hardware starts and takes its formats, and every plant test passes in both simulators with the same figures. On the 100 m channel decision-directed training still leaves the hardware and the reference up to 1.45 dB apart on a pair (rxeq_ref100m_5g_s4, pair 2, and 1.37 dB on seed 4 of the 2.5G run by hand), against the 1.5 dB window, so that check has little margin there.
model_comparison_scope        The block and model comparison runs in every link test that reaches DATA but these. The 2.5G precode phase tests do not take it, because its capture freezes every loop about 140 symbols into DATA and pair 1 of c0 and c1 then makes 5 symbol errors during the freeze, where those runs pass without it. top_deskew_50ns_s1 does not take it, because top_model_short_5g_s1 is the same run with it. Of the corner tests only the three trained retrain tests take it, over the window before the request (within 0.21 dB of the column each one checks), and the others have no dump for the model.
exchange_phase_step           In a 2.5G slave the sampling phase still moves in EXCHANGE, by 0.007 UI in top_link_slave_2g5_p100_s4 with the tracking gear of the timing loop there (0.015 UI with the acquisition gear before), and the data detector pulls it back in the first 500 symbols of DATA, where pair A's slicer error peaks at 0.26 level rms over 125 symbols against 0.15 to 0.19 on either side. That run now makes no symbol error, but pair A has the least margin of the four (35.7 dB slicer SNR, 35.7 dB in the model), so another seed may err there. The master at 2.5G shows no such step (top_link_master_2g5_s1, 0.06 level throughout). Why the phase drifts on the training detector's target in EXCHANGE is not known (sequencer note, Gear schedules).
slave_timing                  Found and fixed in the link: the training detector sat behind the FFE and DFE, where it has no slope; the integrator wound up on the first phase error and the decisions then slipped; the 2.5G steps were half size once the code moved to clk_i cycles; at 5G pair A's decisions need up to about 40,000 symbols in LISTEN, until then the detector leans towards a late sample, so a fast partner ran the frequency to its limit (now a search over three candidates, and a frequency estimate with twice the proportional gain in the phase-first period); TIMING tracked on the equalizer restarted at AGC entry and ran to the limit (now held through TIMING) (timing note). Open: the frequency wanders by 1 to 3 ppm around the offset with the training gears, which we put down to the ISI of the 100 m pulse in the detector sample (not verified), so lock within 1 ppm for eight windows can take most of LISTEN (262,400 symbols in top_link_slave_p100_s1 against 57,344 at -100 ppm), and under Verilator top_link_slave_m100_s2 does not lock within LISTEN with its frequency 0.4 ppm from the offset. The search acts only once the frequency has sat near its limit for four windows. Before it was added, offsets of +50, -200 and -250 ppm (one seed each, 5G, set by plusarg) also ran away in LISTEN. The search can also lead to a false lock: under Verilator top_link_slave_0ppm_s3 locked 69.8 ppm from a partner at 0 ppm, where the decision-directed loop holds a wrong frequency with the phase slipping. The lock detect now also needs the mean detector output of every lock window within a band of the target, which a slipping phase cannot meet (timing_slip_s1, timing_2g5_slip_s2), but that false lock has not been run again under Verilator. A loop whose decisions do not follow the partner at all, with a target of zero, gives a detector mean of zero and would still pass the phase test (found by reasoning, not seen); pair A's MSE would catch it, but the timing unit does not see it. With the phase test top_link_slave_p100_s1 passed and top_link_slave_2g5_p100_s4 made seven errors on pair 3 instead of two on pair 0, which shows how these outcomes in DATA turn on the lock time (timing note, Verification). A frequency taken as the mean of the phase advance over windows of 8,192 symbols and loaded when LISTEN ends (tried, not kept) held 100.0 ppm in top_link_slave_p100_s1 but 4.9 ppm in top_link_slave_0ppm_s3, where the integrator held 2.4 ppm, because the loop's phase moved against the partner over the windows. On the tree of the tracking guard all five slave runs give the simulator's figures under Verilator, lock included, so those two Verilator outcomes were not seen there. With the detector target at its reset value of 24, lock came after 83,456, 35,584, 27,136 and 36,416 symbols (top_link_slave_p100_s1, _m100_s2, _0ppm_s1 and _0ppm_s3), 0.5 to 1.4 ppm from the offset, and the frequency held through TIMING was 0.4 to 2.2 ppm off, so the phase drifted by up to 0.3 UI between LISTEN and TIMING.
timing_ring_margin            timing_ring_m200ppm_s1 passes, and both simulators print the same acquisition figures. With the ring gear (18 degrees of phase margin) lock rises 83,968 to 111,616 symbols into the 120,000 of acquisition on test seeds 1 to 12 under Verilator, all passing. On Verilator's own streams, before the bench drew from abt_rand_pkg, lock rose after 87,040 symbols and fell again before the end of acquisition, so the outcome can still turn on the noise draw.
deskew_margin                 top_deskew_50ns_s1 passes with slicer SNR 47.7 to 51.6 dB and no symbol error since the equalizer start was connected (34.4 to 36.0 dB before). Before the start, seeds 2 to 4 in the simulator passed with pair 1 at 30.7 to 34.8 dB, where bursts of errors one code off begin (slicer_error_wander). Those seeds and Verilator have not been run with the start.
link_draw_margin              Since the benches draw from abt_rand_pkg instead of the simulator's $urandom, top_link_master_2g5_s1 made 16,636 symbol errors on pair 0 at 22.9 dB slicer SNR (1.1 dB below the model) before the equalizer start was connected, where the earlier draw gave five on pair 1, so these error counts depend on the draw. The shortfall of pair 1 at the end of NEXT on the 100 m link at 5G (48.3 dB) on this draw came from the DC estimate of AGC, whose error depends on the draw as well, and the trim of ECHO and NEXT removed it (converter note, Trim in ECHO and NEXT). The symbol errors that pair 1 at 5G and pair 0 at 2.5G then still made followed saturated equalizer input samples of the pair with the highest AGC gain, and ended when the AGC ran both of its gears (LIMIT.AGC_BLOCKS 64). The gain is now held at its mean over the second gear (converter note, Held gain). Some other lines of these tables still give the figures of the earlier draw.
agc_headroom                  The AGC target (0x340) puts the s4.11 limit of the equalizer input at about four times the rms of the precoded DATA signal, and on the 100 m channel at 5G the largest DATA sample of 27,200 symbols lies 4 to 13 % under the limit at the gain of a long average (15.4 of 16 on pair 1 of top_link_slave_0ppm_s3). The held mean is 2.9 to 3.8 % rms from that gain (8 to 11 % at worst over 40 windows of a replay), so a pair can still saturate in DATA on another draw or a longer run (converter note, Equalizer input range). More room needs a lower AGC.TARGET reset value or a wider equalizer input, and the target also sets a slave's pinned pair A (slave_pair_a_gain).
agc_average_freeze            Found in review, not tested (design review R27): a clip in the last FREEZE.HOLD blocks of an AGC window keeps its pair frozen in the cycle where the average is taken, so that pair keeps its last gain, which can lie 23 to 34 % from a long average, and its DATA peaks may then pass the equalizer input limit (agc_headroom). Loading the mean on a frozen pair as well would avoid it. No test puts a clip, stop or fallback inside the averaging blocks.
slave_pair_a_gain             A slave's pair A keeps its FFE main tap at 1.0, so the AGC gain alone sets the scale of its output, and its slicer SNR follows the gain. Pair 0 of top_link_slave_p100_s1 gave 31.96 dB at a gain of 485 (model 32.02 dB) and 36.79 dB at 589 before the gain was averaged, and pair 0 of top_link_slave_0ppm_s3 34.42 dB at 516 against 34.04 dB at 461. The block stays within 0.2 dB of the model, which pins the same tap, but the target that gives pair A its best SNR on a cable is not known.
slave_eq_tracking             Found and fixed: at the start of EQ in top_link_slave_p100_s1 pair A's decisions were 24 % wrong after the equalizer's restart on AGC entry, the loop tracked on them and its frequency ran to the limit within 600 blocks and stayed there, the phase slipped by 152 UI over EQ, and the start identified every window on decisions 5 to 49 % wrong (the master's were all right); a tracking guard now sets the frequency back to its held value whenever it strays 10 ppm from it (timing note, Tracking guard). A hold of the loop in EQ until pair A's MSE fell under a level was tried first and given up, because it kept the frequency error of LISTEN through EQ (top_link_slave_0ppm_s3, 2.4 ppm off, then ended EQ at -3.7 to -7.4 dB). Since then the loop locks pair A where the detector mean meets TIMING.TED_TARGET, near the phase of the master tests, TIMING trims the phase on the held frequency, and a pinned pair A takes a least-squares start solved around its main tap (timing note, Detector target; receive equalizer note, Least-squares start). With them top_link_slave_m100_s2 passes, and every 5G slave run leaves EQ, with pair A at -14.1 to -17.7 dB long-term. Open: while pair A's decisions are wrong the guard bounds the frequency but not the proportional path, and the detector target then pushes the phase early. A probe that unwraps the phase code (not kept) showed TIMING of top_link_slave_0ppm_s1 and top_link_slave_m100_s2 moving the phase a whole symbol early before it settled, which the testbench's phase note, taken modulo a symbol, shows only as -0.069 to -0.116 and 0.045 to -0.153 UI. A bound on the sum of the proportional steps from the end of the hold, while the training detector runs, was tried on a copy of the unit and not kept: with 1/8 UI and 3/8 UI the walk stopped at the bound and top_link_slave_0ppm_s1 passed with 3/8 UI, but top_link_slave_m100_s2 made one symbol error on pair 2 at 37.7 dB slicer SNR with either bound, and at 2.5G the 3/8 UI bound held the phase 0.4 UI early, where pair A never converged and top_link_slave_2g5_p100_s4 timed out in EQ. A bound parks the phase where the wrong decisions push it, so the push itself has to go, for example with a target that scales with the part of the detector that the wrong decisions shrink, or with the proportional path held until pair A's MSE shows right decisions. Before these changes the loop locked at the Mueller-Muller zero, 0.37 to 0.40 UI after the master's phase, where pair 1 of the master did not train (top_link_master_5g_s1 with the partner's phase moved by +0.16 to +0.38 UI), and pinned pair A's LMS alone ended EQ at -5.3 to -9.3 dB.
synth                         make synth of 3037af9 meets 400 MHz with 152.8 ps of setup slack (the equalizer start solver's normalization), and of b99e09d with 160.2 ps, but only with synthesis built for 85 % of the period and a fan-out limit of 16, and the slack of a unit moves far between runs when the text of another unit changes. Today's runs gave -6.0 ps in the equalizer start solver (acc_q to rr_q) on aea4db1, +101.7 ps after that path's leading-bit search was registered beside the sum, and -92.0 ps on 9d436e3 in the solver's output conversion (out_q through the shift to wide_q), whose RTL had not changed, before its shift and width were registered with the tap read ahead. Both solver changes keep the result and the schedule. A path that has met once can therefore miss after an unrelated change, and the long combinational paths of the solver are the likeliest to. At the default aim the RTL missed by 25 to 40 ps in the single-cycle multipliers of the transform unit, filter bank and update, which cannot be split further without changing the canceller latency.
pnr                           Layout runs unit by unit with port delays in place of the neighbours. Every unit was laid out from the commit that carries its final RTL (u_xform and u_fbank from aea4db1, u_snap from 5e0c7f5, u_conv, u_seq and u_timing from 9d436e3, u_rxeq from 3037af9, whose RTL differs from this tree's only by a cover statement, the others from be2b180) and passes, with no router DRC or antenna fault and 7 to 17 ps of hold slack after routing. make eq proved each routed netlist equal to the RTL it was laid out from and to the RTL of 3037af9 (u_xform to that of b99e09d, which is the same for that unit). Detailed routing takes up to 13 ps of hold slack back after the last hold repair and the flow repairs nothing after it, so hold is repaired with 15 or 20 ps in hand in u_xform, u_rxeq, u_fbank and u_snap. The proof of u_ecsum takes an unknown value of the RTL as any value, because the unit reads its 20-word error delay line with a 5-bit index and with unknowns taken as free no relation between the registers was found. The proof of u_regs leaves its clock crossings unchecked. make gls ran the netlist of make synth of b99e09d (930,236 cells with 69 macros) in the top-level bench from unknown values, and gls_x_init_s1, gls_reg_smoke_s1, gls_reset_apb_s1 and gls_reset_clk_s1 pass in the simulator in 58 s to 253 s each (compile included), with every control output known after reset and on every clk_i cycle outside it. The last RTL change after it (a turn of an equalizer pair restarts its start) was not run at gate level. The gate-level bench does not run under Verilator: with its memory held to 6 GB on the shared machine, Verilator ran out of memory 32 s into reading the netlist (no larger build was tried), and x_init refuses a two-state start in any case. The routed netlists have not been simulated.
ci_time                       The CI run aims at half an hour. .ci/run on a clean clone of f4199b4 with an empty HOME took 2,649 s (test 1,018 s, coverage 1,464 s) on 8 cores shared with a layout run, and failed in coverage on one cover point that the next commit removed; make coverage alone then passed in 1,080 s on a quieter machine. It has not been timed on a quiet machine.
plant_through_tail            The through responses of the channel files stop at 256 taps (128 at 2.5G) and drop the transformer's slow undershoot, whose sum is -4.3 times the main cursor at 5G. The plant's far-end path therefore passes DC, and the baseline wander of the full response (-18.7 dB of the main cursor at 5G, -20.4 dB at 2.5G) never reaches the design. Fractional sampling phases are the band-limited interpolation of symbol-spaced taps, with no excess bandwidth.
adc_offset                    The ADC model has no offset, so no top-level test checks that DC removal settles a real offset. With a time constant of 4,096 symbols the 64 AGC blocks (4,096 symbols) remove only about 63 % of it, and the trim of ECHO and NEXT settles the rest (checked in conv_s1 and conv_s2), with that offset in the canceller error early in ECHO.
data_tracking_gain            In DATA the canceller adapts each bin at the tracking step times the FFE's gain in that bin, so bins where that gain is small track slowly and a bin with zero gain not at all. With taps -0.6, 1, -0.6 and step shift 3 the bins below the zero crossing rose only from 19.6 to 29.2 dB in 1,000 blocks (canceller_chain_data_dc_5g_s5). The 100 m link in DATA has not been measured with the rotation, because the 5G link does not reach DATA.
data_tracking_step            With the reset value of SHIFT_TRACK (18) the canceller tracking in DATA changes nothing that the link tests measure. On copies of the RTL, stopping the canceller updates in DATA moved the DATA cancellation of top_deskew_50ns_s1 by at most 0.3 dB. Written through the gear registers, a tracking shift of 12 took that test from 51.4 to 52.3 dB at the end of NEXT to 39.6 to 45.1 dB in DATA, and 10 to 27.2 to 35.2 dB, as the gradient noise of the slicer error would. At shift 12 a slicer error taken one symbol late gave within 0.9 dB of the same figures, so these runs cannot show that the slicer error is aligned to its block.
capture_length                After its lead a full 5G capture freezes the loops for 28.0 blocks (1,792 cycles, canceller_snap_lead_full_5g_s5), as planned, but the store stays busy and the snapshot window refuses access until the header write 31.0 blocks after the boundary (1,986 cycles, 1,988 in top_snap_window_busy_s1), because the last records leave the transform unit about three blocks after their sweep. The lead holds the gradient constraint for five blocks before every boundary and delays a commanded capture by five blocks. A capture started without the lead, with constraints in flight, freezes the loops for 31 blocks and ends after 33.9 (canceller_snap_full_5g_s3).
dfe_self_lock                 In the model's decision-directed training on the 100 m channel at 5G with the main tap at 14 and seed 1, pair 2 ended EQ with every FFE tap at zero and a DFE that reproduces its own decisions, at -58 dB MSE (-96 dB with the first gear held through EQ). Seen in two of thirteen runs on that channel (main taps 10, 12 and 14, seeds 1 to 4), and in the equalizer study with a DFE step of 2^-8 from the blind start on three of four pairs at 5G. The block now restarts such a pair in EQ when the mean of y a over a window of 8,192 decisions falls under 4.5 levels at a short-term MSE under -6 dB (receive equalizer note, Pairs that do not follow the partner). Only the unit bench forces the lock (rxeq_lock_forced_2g5_s2). No link test has fired the restart (the correlation ended EQ at 8.38 to 9.25 levels on every pair of the seven link tests run), so the restart of a pair's start (owed passes, the dropped window, the solve in flight that is not loaded) and its EQ time at the top level are checked by no test. The reference model has neither the restart nor the polarity check, so a model run that locks or inverts a pair still goes on with it. Pair 1 of top_link_slave_0ppm_s1, listed here before, was inverted and not locked. The restart's action inside the equalizer (the pair's taps back to the unit impulse, its start owed again, the EQ exit held in that cycle) has no test at all: the equalizer bench fails on any restart, the lock bench drives the detector alone (its cover point c_lock stands for the event), and the cover point that the equalizer had for it was taken out because no bench reaches it.
top_parts_10m_5g_s1           On the 10 m channel at 5G with ECHO_PARTS 7 the link reaches DATA with no symbol error in 71,684 symbols, but pair 3 misses the target before any restore: it ends NEXT at 51.1, 52.4, 51.7 and 49.6 dB and measures 52.3, 53.5, 52.2 and 48.6 dB in DATA, where the echo beyond 448 taps allows pair 3 only 51.3 dB in that window (echo_parts_10m) and the gradient noise of the last gears about 54 dB. After the restore the pairs reach 52.1, 53.1, 51.5 and 49.1 dB over the first 4,096 symbols and 52.6, 52.9, 51.5 and 49.8 dB in the later window (where the tail allows 54.3 dB), with no symbol error and the MSE back within 0.4 dB (restore_cancellation), so pair 3 fails both checks by the channel's echo tail rather than by the snapshot. Slower or longer NEXT gears did not help on this link. On copies of the register defaults (not kept) pair 3 ended NEXT at 49.8 dB with a NEXT SHIFT1 of 9, 47.2 dB with an echo SHIFT1 of 8, and 48.5 and 48.4 dB with the second or the first NEXT gear doubled to 1,024 blocks. The figures are those of make test on the merged tree.
restore_cancellation          The snapshot round trip still costs cancellation. Rows 1 to 3 of every canceller record now carry a shift of their own beyond the record exponent (snapshot store note, Round-trip loss), and on the 10 m channel with ECHO_PARTS 7 the link in the later window after the restore is 1.3 dB above (pair 3, whose window in DATA had a lower bound from the inactive echo) to 0.6 dB below its cancellation in DATA before the request at 5G (top_parts_10m_5g_s1), against 0.2 to 0.9 dB below with one exponent per record on the same tree, and 0.5 to 1.5 dB below at 2.5G (top_parts_10m_2g5_s2, 53.6 to 55.2 dB), against 0.9 to 2.1 dB below. The model study (dv/unit/canceller/snap_round_trip_study.py) puts what the round trip alone leaves on the 10 m channel at 5G at 60.6, 62.4, 60.7 and 56.6 dB under the echo and NEXT of pairs 0 to 3, nearly all of it in the first echo partition. The largest loss left is the power-of-two record exponent: pair 3's first partition peaks just above 1,024, and a full-scale peak would raise that pair to about 61 dB, but the trailer has no spare bit for a finer exponent step. The cancellation rises by up to 1.0 dB from the first 4,096 symbols after the restore to the later window, while the re-convergence gear of 1,024 symbols and then the tracking step adapt.
echo_parts_10m                The echo of the 10 m channel files does not end with the cable. The slow undershoot of the hybrid leakage fills the whole span, so the echo beyond 7, 6 and 5 partitions lies only 52.6, 47.4 and 44.7 dB under pair 3's echo and NEXT at 5G, and beyond 3 of 4 partitions 44.6 dB at 2.5G (white TX, whole response). ECHO_PARTS 7 is the fewest counts that leaves every pair above 50 dB before adaptation, and at 2.5G it still gives all four partitions, so no reduced 2.5G count can meet the target on this channel.
inactive_partitions           No port shows the coefficients of an inactive partition. The partition tests see them in the residual echo and NEXT, fitted on each TX pair's codes over 4,096 symbols, whose taps at the inactive lags must equal the plant's. The fit fails an inactive partition that holds more than half of its taps only where the plant's taps there stand above the fit noise, which on the 10 m link at 5G holds for pairs 1 to 3 but not for pair 0 (tail 69.4 dB, noise 71.6 dB under the echo and NEXT). Treating one active partition as inactive, on a copy of the bench, fails every pair, by 0.5 to 4.1 dB, where the cancellation bound of 2 dB slack does not fail. The model comparison cannot see the count either: the same run replayed with 8 partitions instead of 7 moved the model's SNR by at most 0.02 dB. After a restore that fails as in restore_cancellation the fit noise rises to 36 to 45 dB under the echo and NEXT.
model_high_snr                The requirement's reference is the double-precision model on the 100 m reference channel, and there every pair of the link tests is within 0.21 dB of it (top_link_master_5g_s1, top_link_master_2g5_s1, top_link_slave_2g5_p100_s4, top_retrain_trained_100m_5g_s1 and _2g5_s1). On the 10 m links at 47 to 53 dB the block is up to 0.93 dB below the double-precision model (pair 3 of top_precode_phase_5g_c2_s1, and 9 of the 60 pairs of the 10 m link tests are more than 0.5 dB below), which is outside the requirement's channel, and these tests hold it within 0.5 dB of the model in the formats of the equalizer and converter notes instead, where it is within 0.42 dB. The cause of the gap is found: those formats, mostly the 14-bit FFE taps of the filter, cost 0.17 to 0.44 dB on these links and 0.17 to 0.51 dB all together (dv/model/formats_study.py on top_precode_skew_s1), and the rest is the block's own distance from the formats model. The margin of the formats check is 0.08 dB.
slicer_error_wander           In DATA the slicer error is dominated by a slow component. Its mean over 128 symbols carries 35 to 42 % of its power on the 100 m channel at 2.5G and 43 to 75 % on the 10 m channel at 5G (top_link_master_2g5_s1, top_model_short_5g_s1), and excursions of about 0.5 levels over some 64 symbols give the bursts of errors one code off in those tests and the precode phase tests. A least-squares fit of the error on the partner's precoded symbols, rebuilt from the decisions and the exported taps of the recorded runs (a one-off script, not in the suite), explains 68 to 83 % of its power on the 100 m channel and 86 to 88 % on the 10 m channel by the symbols 25 to 300 back, and 1 to 7 % by the 24 symbols that the precoder covers. Pair 1 of the 10 m link, which has precursor ISI, reaches 87 % only with the 8 symbols ahead included. The wander is therefore post-cursor ISI beyond the precoder's span that the trained FFE leaves (top_link_master_2g5_s1).
jump_margin_100m              The MSE jump check has little room on pair 1 of the 100 m link at 5G, whose long-term MSE (0x0701 to 0x07BD, -15.4 dB) lies 1.3 dB under the EQ exit level. In 200,000 undisturbed DATA symbols its block MSE came within 0.89 dB of its jump level (0x1013 against 0x13BB, top_link_master_5g_long_s1), while a pair that loses its signal reaches at most about 0x56A7 there, 6.2 dB over the level at that pair's highest long-term MSE. The two needs leave about 1.2 dB to share on that pair whatever the register values, so another draw or a longer run can freeze it for a hold without an event. On the 10 m link the lost pair's block MSE reached only 0x422D, 6.17 dB over the floor (top_mse_jump_trained_10m_5g_s1, pair 2), which bounds the floor from above. Only pair 2 of seed 1 was disturbed in the jump tests, and no other seed was run.
freeze_latency                Found by reasoning, not tested: a freeze starts in the cycle after a clip at the ADC and lasts at least FREEZE.HOLD - 1 blocks, while the cancelled value of the clipped sample reaches the DC trim and the AGC 297 cycles later at 5G (355 at 2.5G). The default hold of 8 blocks covers that, but a hold below 6 blocks at 5G (4 at 2.5G) lets the trim take the clipped samples, and the register note gives no minimum (design review R22).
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
top_cable_swap_trained_10m_5g_s1                   After the swap from the 10 m to the 100 m cable the restore's MSE check fails and the link falls back to full training as it must, but on the new cable EQ reaches its 4,096-block limit with pair 2 at -11.1/-9.9 dB (short/long term, the other pairs -15.7 to -18.3 dB, correlation 8.88 levels) and the link falls back again. The gains held after TIMING on the new cable were 545, 552, 533 and 506, as on a first training of that cable. Before the AGC held the mean of its gain the same seed passed, but seed 3 (run by hand) made 8 symbol errors in DATA on the new cable there and 4 with the mean, and seeds 2 and 4 pass with it, so full training after a cable swap on this channel is not yet robust. Not traced.
data_pair_failure                                  On seed 2 on the 100 m channel at 2.5G a pair that left EQ with both MSE averages under the threshold (long-term -14.1 dB) stopped following the partner in DATA. In top_retrain_capture_trained_at_100m_2g5_s2 pair 0 read 0x5F6A (-4.3 dB) 50 blocks into DATA. In a probe of top_link_master_2g5 on seed 2 (not in the list) EQ ended after about 3,150 blocks, pair 1 erred from 56 symbols after the partner's first precoded symbol, made 8,448 errors in 16,448 DATA symbols, and the link fell back to LISTEN after them (pair 2, which failed there with the earlier exit, made none). top_precode_phase_2g5_c3_s1 shows the same on pair 1 from the switch symbol. The cause is not found.
data_mse_swing                                     With no disturbance, the short-term MSE of a 10 m link at 5G in DATA once moved between 0x021B and 0x0C7D on pair 0 and between 0x0691 and 0x2D75 on pair 1 in consecutive reads 50 blocks apart, and the jump check of that tree froze some pair in 7 of 8 such reads. On the tree of the block MSE jump check it is not seen: over 120,000 undisturbed DATA symbols of top_link_master_10m_5g_long_s1 the short-term MSE stayed under 0x00C8 and the block MSE under 0x0116 (long-term 0x0022 to 0x006B), and the reads of top_mse_jump_trained_10m_5g_s1 lie between 0x001E and 0x0073. The cause of the earlier swing was not traced, so the line stays until a run shows what removed it.
=================================================  ===========================================================================
