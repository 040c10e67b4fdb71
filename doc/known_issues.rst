Known issues
============

The list holds the tests that fail, the targets that are missed and the features that are not
built yet, a line and a reason each. A test named here is still run by ``make test``, and its
failure is reported without failing the target. Each line leaves the list once its cause is
fixed.

============================  ==========================================================================
Test or target                Reason
============================  ==========================================================================
rxeq_reference_gap            The equalizer bench's reference now starts each pair where the hardware starts and takes its formats, and every plant test passes in both simulators with the same figures. On the 100 m channel decision-directed training still leaves the hardware and the reference up to 1.45 dB apart on a pair (rxeq_ref100m_5g_s4, pair 2, and 1.37 dB on seed 4 of the 2.5G run by hand), against the 1.5 dB window, so that check has little margin there.
model_comparison_scope        The block and model comparison runs in every link test that reaches DATA but these. The 2.5G precode phase tests do not take it, because its capture freezes every loop about 140 symbols into DATA and pair 1 of c0 and c1 then makes 5 symbol errors during the freeze, where those runs pass without it. The deskew test runs only as top_model_short_5g_s1, which takes it, because the run without it (top_deskew_50ns_s1) repeated the same stimulus and left the list. Of the corner tests only the three trained retrain tests take it, over the window before the request (within 0.17 dB of the column each one checks in make test of this tree), and the others have no dump for the model.
exchange_phase_step           In a 2.5G slave the sampling phase moves in EXCHANGE, by 0.004 UI in top_link_slave_2g5_p100_s4 in make test of this tree (from -0.068 to -0.064 UI against the partner) and by 0.007 UI on an earlier tree with the tracking gear of the timing loop there (0.015 UI with the acquisition gear before), and the data detector pulls it back in DATA, where pair A's slicer error peaked at 0.26 level rms over 125 symbols against 0.15 to 0.19 on either side in that earlier run. Traced with a probe that unwraps the phase code against the partner (not kept) on top_link_slave_2g5_p100_s6, which gives the same phase to 0.0005 UI on 1ab80ab and on 738a55b: the phase moved by -0.008 UI over the 3,100 symbols of EXCHANGE, while over the last 80,000 symbols of EQ it wandered over 0.033 UI in reads 1,024 symbols apart, and over the 23,500 symbols of DATA the data detector took it to -0.329 UI against -0.327 UI at the entry to EXCHANGE. So EXCHANGE sets off no step of its own: the move is the wander of the training detector, whose sample carries the whole ISI of the channel, and DATA's detector behind the FFE has its own lock point and far less noise. Pair A has the least margin of the four pairs (slave_pair_a_gain), so a draw with a larger wander at the switch may still err. The run after the slave kept its LISTEN taps was not probed at 2.5G. The master at 2.5G shows no such move (top_link_master_2g5_s1, 0.06 level throughout).
slave_timing                  Found and fixed in the link: the training detector sat behind the FFE and DFE, where it has no slope; the integrator wound up on the first phase error and the decisions then slipped; the 2.5G steps were half size once the code moved to clk_i cycles; at 5G pair A's decisions need up to about 40,000 symbols in LISTEN, until then the detector leans towards a late sample, so a fast partner ran the frequency to its limit (now a search over three candidates, and a frequency estimate with twice the proportional gain in the phase-first period); TIMING tracked on the equalizer restarted at AGC entry and ran to the limit (now held through TIMING, and a slave keeps there the equalizer taps of every pair that trained in LISTEN) (timing note). Open: the frequency wanders by 1 to 3 ppm around the offset with the training gears, which we put down to the ISI of the 100 m pulse in the detector sample (not verified), so lock within 1 ppm for eight windows can take most of LISTEN (262,400 symbols in top_link_slave_p100_s1 against 57,344 at -100 ppm), and under Verilator top_link_slave_m100_s2 does not lock within LISTEN with its frequency 0.4 ppm from the offset. The search acts only once the frequency has sat near its limit for four windows. Before it was added, offsets of +50, -200 and -250 ppm (one seed each, 5G, set by plusarg) also ran away in LISTEN. The search can also lead to a false lock: under Verilator top_link_slave_0ppm_s3 locked 69.8 ppm from a partner at 0 ppm, where the decision-directed loop holds a wrong frequency with the phase slipping. The lock detect now also needs the mean detector output of every lock window within a band of the target, which a slipping phase cannot meet (timing_slip_s1, timing_2g5_slip_s2), but that false lock has not been run again under Verilator. A loop whose decisions do not follow the partner at all, with a target of zero, gives a detector mean of zero and would still pass the phase test (found by reasoning, not seen); pair A's MSE would catch it, but the timing unit does not see it. With the phase test top_link_slave_p100_s1 passed and top_link_slave_2g5_p100_s4 made seven errors on pair 3 instead of two on pair 0, which shows how these outcomes in DATA turn on the lock time (timing note, Verification). A frequency taken as the mean of the phase advance over windows of 8,192 symbols and loaded when LISTEN ends (tried, not kept) held 100.0 ppm in top_link_slave_p100_s1 but 4.9 ppm in top_link_slave_0ppm_s3, where the integrator held 2.4 ppm, because the loop's phase moved against the partner over the windows. On the tree of the tracking guard all five slave runs give the simulator's figures under Verilator, lock included, so those two Verilator outcomes were not seen there. With the detector target at its reset value of 24, lock came after 57,856, 65,408, 27,136 and 36,416 symbols (top_link_slave_p100_s1, _m100_s2, _0ppm_s1 and _0ppm_s3, make test of this tree), 0.9 to 1.2 ppm from the offset, and the frequency held through TIMING was 0.5 to 1.5 ppm off. On an earlier tree lock came after 83,456, 35,584, 27,136 and 36,416 symbols with the frequency held 0.4 to 2.2 ppm off, and the phase drifted by up to 0.3 UI between LISTEN and TIMING.
timing_ring_margin            timing_ring_m200ppm_s1 passes, and both simulators print the same acquisition figures. With the ring gear (18 degrees of phase margin) lock rises 83,968 to 111,616 symbols into the 120,000 of acquisition on test seeds 1 to 12 under Verilator, all passing. On Verilator's own streams, before the bench drew from abt_rand_pkg, lock rose after 87,040 symbols and fell again before the end of acquisition, so the outcome can still turn on the noise draw.
deskew_margin                 top_deskew_50ns_s1 (now run only as top_model_short_5g_s1) passed with slicer SNR 47.7 to 51.6 dB and no symbol error since the equalizer start was connected (34.4 to 36.0 dB before). Before the start, seeds 2 to 4 in the simulator passed with pair 1 at 30.7 to 34.8 dB, where bursts of errors one code off began (receive equalizer note, Slow slicer error). Those seeds and Verilator have not been run with the start.
link_draw_margin              Since the benches draw from abt_rand_pkg instead of the simulator's $urandom, top_link_master_2g5_s1 made 16,636 symbol errors on pair 0 at 22.9 dB slicer SNR (1.1 dB below the model) before the equalizer start was connected, where the earlier draw gave five on pair 1, so these error counts depend on the draw. The shortfall of pair 1 at the end of NEXT on the 100 m link at 5G (48.3 dB) on this draw came from the DC estimate of AGC, whose error depends on the draw as well, and the trim of ECHO and NEXT removed it (converter note, Trim in ECHO and NEXT). The symbol errors that pair 1 at 5G and pair 0 at 2.5G then still made followed saturated equalizer input samples of the pair with the highest AGC gain, and ended when the AGC ran both of its gears (LIMIT.AGC_BLOCKS 64). The gain is now held at its mean over the second gear (converter note, Held gain). Some other lines of these tables still give the figures of the earlier draw.
slave_pair_a_gain             A slave's pair A keeps its FFE main tap at 1.0, so the AGC gain alone sets the scale of its output, and its slicer SNR follows the gain. Pair 0 of top_link_slave_p100_s1 gave 31.96 dB at a gain of 485 (model 32.02 dB) and 36.79 dB at 589 before the gain was averaged, and pair 0 of top_link_slave_0ppm_s3 34.42 dB at 516 against 34.04 dB at 461, all on earlier trees. In make test of this tree pair 0 reads 37.63 dB in top_link_slave_p100_s1 (model 37.78 dB) and 35.29 dB in top_link_slave_0ppm_s3 (model 35.37 dB), and the logs give no gain. The block stays within 0.2 dB of the model, which pins the same tap, but the target that gives pair A its best SNR on a cable is not known.
slave_eq_tracking             Found and fixed: at the start of EQ in top_link_slave_p100_s1 pair A's decisions were 24 % wrong after the equalizer's restart on AGC entry, the loop tracked on them and its frequency ran to the limit within 600 blocks and stayed there, the phase slipped by 152 UI over EQ, and the start identified every window on decisions 5 to 49 % wrong (the master's were all right); a tracking guard now sets the frequency back to its held value whenever it strays 10 ppm from it (timing note, Tracking guard). The loop locks pair A where the detector mean meets TIMING.TED_TARGET, near the phase of the master tests, TIMING trims the phase on the held frequency, and a pinned pair A takes a least-squares start solved around its main tap (timing note, Detector target; receive equalizer note, Least-squares start). The push of the target in TIMING came from the same restart: at 5G pair A decided wrongly through most of TIMING, the target stood alone against a Mueller-Muller part that the wrong decisions shrink, and the phase walked a whole symbol early (-0.43 to -1.40 UI in TIMING of top_link_slave_0ppm_s6, read with a probe that unwraps the phase code, not kept). A slave now keeps its LISTEN taps over its entry to AGC (receive equalizer note, Start-up), and the same run went from -0.43 to -0.63 UI and back to -0.39 UI (timing note, The phase trim of TIMING). Tried and not kept: a hold of the loop in EQ until pair A's MSE fell under a level (it kept the frequency error of LISTEN through EQ, top_link_slave_0ppm_s3 2.4 ppm off, then ended EQ at -3.7 to -7.4 dB), and a bound on the sum of the proportional steps from the end of the hold (with 1/8 and 3/8 UI top_link_slave_m100_s2 made one symbol error on pair 2, and at 2.5G the 3/8 UI bound held the phase 0.4 UI early, where pair A never converged). A hold of the proportional path until pair A's MSE shows right decisions was not built, because with the taps kept pair A's short-term MSE stayed at -0.3 to -2.8 dB through TIMING while its decisions pulled the phase back, so the hold would have kept the drift since LISTEN through TIMING. Open: until the partner's signal reaches the detector at the start of TIMING the Mueller-Muller part is zero and the target alone moves the phase early, by about 0.2 UI in the first 1,000 symbols at 5G, which the trim takes back within about 6,000 symbols.
synth                         make synth of 264f6d4 (this tree's RTL), with clock gates inferred in synthesis, meets 400 MHz with 45.6 ps (the exponent alignment of the filter bank, whose RTL did not change and which met with 105.8 ps on fa26cfb). make synth of fa26cfb, on the RTL before the registered precode inputs and the narrower equalizer and canceller sum, met with 100.0 ps (the capture record sum of the snapshot store). With gates at the equalizer solver's span registers as well it missed by 93.7 ps at ap_q and span_q, whose shared data word the report times with 57 loads and no buffer, so those registers keep their multiplexers (tools/README.rst). make synth of 391e208, without inferred gates, met with 154.2 ps (a MAC product of the filter bank), of ce1bf4f with 164.4 ps, of 276f96d with 123.4 ps, of 738a55b with 132.1 ps, of 3037af9 with 152.8 ps of setup slack (the equalizer start solver's normalization), and of b99e09d with 160.2 ps, but only with synthesis built for 85 % of the period and a fan-out limit of 16, and the slack of a unit moves far between runs when the text of another unit changes. Today's runs gave -6.0 ps in the equalizer start solver (acc_q to rr_q) on aea4db1, +101.7 ps after that path's leading-bit search was registered beside the sum, and -92.0 ps on 9d436e3 in the solver's output conversion (out_q through the shift to wide_q), whose RTL had not changed, before its shift and width were registered with the tap read ahead. Both solver changes keep the result and the schedule. A path that has met once can therefore miss after an unrelated change, and the long combinational paths of the solver are the likeliest to. At the default aim the RTL missed by 25 to 40 ps in the single-cycle multipliers of the transform unit, filter bank and update, which cannot be split further without changing the canceller latency. make synth of be12725, with the s5.11 equalizer input, met with 149.8 ps on the same solver path. On the merged tree the solver gave 84.4 ps (rem_q, from acc_lead_q) on 917a5b3 and 132.1 ps (wide_q) on 738a55b, whose solver RTL differs only by the pin sign.
pnr                           Layout runs unit by unit with port delays in place of the neighbours (README, Layout), so no run times a path between two units or the reset net from the synchronizer to the units (reset_tree_timing). Every unit was laid out from this tree's RTL and passes with no router DRC or antenna fault, 2.4 to 16.0 ps of hold slack and positive recovery and removal slack at both corners. With clock gates the deskew kept only 2.4 ps and the sequencer 6.5 ps of hold slack, and the precoder 1.7 ps on the RTL before its registered precode flag (5.7 ps on this tree's). The filter bank with its 31 inferred gates (188 bits) missed hold by 2.0 ps at the slow corner, from port coef_wr_slot_i to a register-file write address, and left one hold buffer 4.2 ps past the slew limit, so it gets no inferred gates. The filter bank needed 35 % utilization instead of 40 % once its output spectra were 18 bits wide, because global routing found 1,531 nets to cross one edge of the core beside its ports with 1,101 tracks there. u_update keeps 94.4 ps of setup slack, from its snap_job_i port (30 % of the period outside the unit) into its store interface. make eq proved every routed netlist equal to the RTL of this tree, with unknowns of the reference taken as free, and the proof of u_regs leaves its clock crossings unchecked. The reference tool still warns that the error delay line read of u_ecsum and the tap read of the equalizer's identification (abt_rxeq_ident.sv) can pass the end of their arrays. make gls ran the netlist of make synth of 264f6d4 (this tree's RTL, with the clock gates inferred in synthesis) from unknown values, and gls_x_init_s1, gls_reg_smoke_s1, gls_reset_apb_s1 and gls_reset_clk_s1 pass in the simulator (31 s to 108 s each, compile included), with every control output known after reset and on every clk_i cycle outside it. The gate-level bench does not run under Verilator: with its memory held to 6 GB on the shared machine, Verilator ran out of memory 32 s into reading the netlist (no larger build was tried), and x_init refuses a two-state start in any case. The routed netlists have not been simulated.
ci_time                       The CI run aims at half an hour, and lint, test and elab at ten minutes. .ci/run on a clean clone of ad71271 with an empty HOME passed in 3,141 s on 8 cores with nothing else running for most of it, bound by make coverage (3,140 s, of which 902 s the build of the top-level bench) with make test at 1,560 s. The run of e526d62 took 2,947 s. The run of 391e208 took 3,476 s beside make regress and two layouts, and that of 97d838b 5,134 s beside six other runs at a load of up to 69.
plant_through_tail            The through responses of the channel files stop at 256 taps (128 at 2.5G) and drop the transformer's slow undershoot, whose sum is -4.3 times the main cursor at 5G. The plant's far-end path therefore passes DC, and the baseline wander of the full response (-18.7 dB of the main cursor at 5G, -20.4 dB at 2.5G) never reaches the design. Fractional sampling phases are the band-limited interpolation of symbol-spaced taps, with no excess bandwidth. The plant can add a slow disturbance to one pair's receive signal from a given symbol of DATA on (plusargs wander_pair, wander_kind of sine or lowpass, wander_lsb, wander_period and wander_from), and no test of the lists turns it on. We measured with it (+TEST=wander_lift, run by hand on the 100 m link at 5G, seed 1, wander on pair 1, slicer MSE over 4,096 symbols against the mean of two windows without it, which differed by up to 0.3 dB) how much slicer MSE a wander costs on this tree. A sine of 4 ADC LSB lifted pair 1 by -0.06, 0.22 and -0.11 dB at periods of 256, 1,024 and 4,096 symbols, one of 32 LSB by 0.95, 0.26 and -0.03 dB, and one of 128 LSB by 7.12, 2.72 and 0.70 dB (one symbol error at period 256). The equalized through response has little gain at these frequencies, so a wander of a few LSB does not show. One-pole low-pass noise reaches further through its high-frequency part. With rms values of 2, 4 and 8 LSB and wander_period of 256, 1,024 and 4,096 symbols (2 pi times the time constant) it lifted pair 1 by 0.74, 0.61 and -0.01 dB, 2.23, 0.89 and 0.29 dB, and 5.29, 2.19 and 0.65 dB, with three symbol errors at 8 LSB and 256 symbols. A sine of 256 LSB at periods of 512 to 2,048 symbols made 191 to 345 symbol errors per window, and the link left DATA.
adc_offset                    The ADC model has no offset, so no top-level test checks that DC removal settles a real offset. With a time constant of 4,096 symbols the 64 AGC blocks (4,096 symbols) remove only about 63 % of it, and the trim of ECHO and NEXT settles the rest (checked in conv_s1 and conv_s2), with that offset in the canceller error early in ECHO.
data_tracking_gain            In DATA the canceller adapts each bin at the tracking step times the FFE's gain in that bin, so bins where that gain is small track slowly and a bin with zero gain not at all. With taps -0.6, 1, -0.6 and step shift 3 the bins below the zero crossing rose only from 19.4 to 29.1 dB in 1,000 blocks (canceller_chain_data_dc_5g_s5, make test of this tree). The 100 m link in DATA has not been measured with the rotation, because the 5G link does not reach DATA.
data_tracking_step            With the reset value of SHIFT_TRACK (18) the canceller tracking in DATA changes nothing that the link tests measure. On copies of the RTL, stopping the canceller updates in DATA moved the DATA cancellation of top_deskew_50ns_s1 by at most 0.3 dB. Written through the gear registers, a tracking shift of 12 took that test from 51.4 to 52.3 dB at the end of NEXT to 39.6 to 45.1 dB in DATA, and 10 to 27.2 to 35.2 dB, as the gradient noise of the slicer error would. At shift 12 a slicer error taken one symbol late gave within 0.9 dB of the same figures, so these runs cannot show that the slicer error is aligned to its block.
capture_length                After its lead a full 5G capture freezes the loops for 28.0 blocks (1,792 cycles, canceller_snap_lead_full_5g_s5), as planned, but the store stays busy and the snapshot window refuses access until the header write 31.0 blocks after the boundary (1,986 cycles, 1,988 in top_snap_window_busy_s1), because the last records leave the transform unit about three blocks after their sweep. The lead holds the gradient constraint for five blocks before every boundary and delays a commanded capture by five blocks. A capture started without the lead, with constraints in flight, freezes the loops for 31 blocks and ends after 33.9 (canceller_snap_full_5g_s3).
dfe_self_lock                 In the model's decision-directed training on the 100 m channel at 5G with the main tap at 14 and seed 1, pair 2 ended EQ with every FFE tap at zero and a DFE that reproduces its own decisions, at -58 dB MSE (-96 dB with the first gear held through EQ). Seen in two of thirteen runs on that channel (main taps 10, 12 and 14, seeds 1 to 4), and in the equalizer study with a DFE step of 2^-8 from the blind start on three of four pairs at 5G. A run by hand of the present model with LMS alone on that channel (main tap 14, seed 1) did not lock, with every window mean between 8.69 and 9.06 levels, and timed out in EQ as LMS alone does. The block restarts such a pair in EQ when the mean of y a over a window of 8,192 decisions falls under 4.5 levels at a short-term MSE under -6 dB (receive equalizer note, Pairs that do not follow the partner). The reference model now has the restart and the polarity check as well, with an expected sign per pair for the receive polarity (model_rxeq_lock), so a model run restarts or turns such a pair instead of going on with it. rxeq_restart_self_lock_s1 and rxeq_restart_solve_void_s2 cut one pair's input in EQ, so that its DFE repeats its own decisions, after the start's last load and during the pair's first solve. At the ports the pair's taps return to the unit impulse and a zero DFE one advance after the model's window end, start_done_o is low from the restart cycle on and rises again within 3 advances of the model after two more loads of that pair (the solve in flight not loaded), and the other pairs keep their taps and decisions. rxeq_turn_open_window_s3 loads pair 0's FFE negated on entry to EQ and sees the turn at the first window end, with the DFE kept, the open window of the start dropped and the start done within 3 advances of the model. These tests reach the event that the equalizer's cover point of a restart stood for, which was taken out because no bench reached it. Still checked by no test: the restart and its EQ time at the top level, the restart at 2.5G, and the EQ exit held in the cycle of a turn, because start_done_o is low at the only turn tested. Pair 1 of top_link_slave_0ppm_s1, listed here before, was inverted and not locked. On earlier trees no link test fired the restart, and the correlation ended EQ at 8.38 to 9.25 levels on every pair of the seven link tests run. In make test of this tree top_link_slave_0ppm_s1 restarted pair 1 between its EQ block reads 0 and 256, at a window correlation of 0.00 levels and a short-term MSE of -9.5 dB, which is the own-decisions condition; the pair trained again, ended EQ at 8.50 levels and the test passed. The bench prints the restart but checks neither it nor its timing, and its cause was not traced. Every pair of the 16 link tests of that run ended EQ at 8.50 to 9.19 levels.
top_parts_10m_5g_s1           On the 10 m channel at 5G with ECHO_PARTS 7 the link reaches DATA with no symbol error in 71,686 symbols, but pair 3 misses the target before any restore: it ends NEXT at 51.2, 52.4, 51.1 and 49.6 dB and measures 52.4, 53.5, 52.0 and 48.7 dB in DATA, where the echo beyond 448 taps allows pair 3 only 51.3 dB in that window (echo_parts_10m) and the gradient noise of the last gears about 54 dB. After the restore the pairs reach 52.2, 53.3, 51.4 and 49.0 dB over the first 4,096 symbols and 52.5, 53.1, 51.3 and 49.8 dB in the later window (where the tail allows 54.2 dB), with no symbol error and the MSE back within 0.5 dB (restore_cancellation), so pair 3 fails both checks by the channel's echo tail rather than by the snapshot. Slower or longer NEXT gears did not help on this link. On copies of the register defaults (not kept, on an earlier tree with the 16-bit output word of the filter bank) pair 3 ended NEXT at 49.8 dB with a NEXT SHIFT1 of 9, 47.2 dB with an echo SHIFT1 of 8, and 48.5 and 48.4 dB with the second or the first NEXT gear doubled to 1,024 blocks. The other figures are those of make test of this tree, with the 18-bit output word and the FFE tracking DATA at 2^-14.
restore_cancellation          The snapshot round trip still costs cancellation. Rows 1 to 3 of every canceller record now carry a shift of their own beyond the record exponent (snapshot store note, Round-trip loss), and on the 10 m channel with ECHO_PARTS 7 the link in the later window after the restore is 1.1 dB above (pair 3, whose window in DATA had a lower bound from the inactive echo) to 0.7 dB below its cancellation in DATA before the request at 5G (top_parts_10m_5g_s1, make test of this tree), against 0.2 to 0.9 dB below with one exponent per record on an earlier tree, and 0.1 to 1.0 dB below at 2.5G (top_parts_10m_2g5_s2, 53.8 to 55.3 dB, make test of this tree), against 0.9 to 2.1 dB below with one exponent per record on an earlier tree. The model study (dv/unit/canceller/snap_round_trip_study.py) puts what the round trip alone leaves on the 10 m channel at 5G at 60.6, 62.4, 60.7 and 56.6 dB under the echo and NEXT of pairs 0 to 3, nearly all of it in the first echo partition. The largest loss left is the power-of-two record exponent: pair 3's first partition peaks just above 1,024, and a full-scale peak would raise that pair to about 61 dB, but the trailer has no spare bit for a finer exponent step. The cancellation rises by up to 0.8 dB from the first 4,096 symbols after the restore to the later window, while the re-convergence gear of 1,024 symbols and then the tracking step adapt.
echo_parts_10m                The echo of the 10 m channel files does not end with the cable. The slow undershoot of the hybrid leakage fills the whole span, so the echo beyond 7, 6 and 5 partitions lies only 52.6, 47.4 and 44.7 dB under pair 3's echo and NEXT at 5G, and beyond 3 of 4 partitions 44.6 dB at 2.5G (white TX, whole response). ECHO_PARTS 7 is the fewest counts that leaves every pair above 50 dB before adaptation, and at 2.5G it still gives all four partitions, so no reduced 2.5G count can meet the target on this channel.
inactive_partitions           No port shows the coefficients of an inactive partition. The partition tests see them in the residual echo and NEXT, fitted on each TX pair's codes over 4,096 symbols, whose taps at the inactive lags must equal the plant's. The fit fails an inactive partition that holds more than half of its taps only where the plant's taps there stand above the fit noise, which on the 10 m link at 5G holds for pairs 1 to 3 but not for pair 0 (tail 69.4 dB and noise 69.4 dB under the echo and NEXT in DATA of top_parts_10m_5g_s1, make test of this tree). Treating one active partition as inactive, on a copy of the bench, fails every pair, by 0.5 to 4.1 dB, where the cancellation bound of 2 dB slack does not fail. The model comparison cannot see the count either: the same run replayed with 8 partitions instead of 7 moved the model's SNR by at most 0.02 dB. After a restore that fails as in restore_cancellation the fit noise rises to 36 to 45 dB under the echo and NEXT.
model_high_snr                The requirement's reference is the double-precision model on the 100 m reference channel, and there every pair of the link tests is within 0.19 dB of it in make test of this tree (top_link_master_5g_s1, top_link_master_2g5_s1 and _s2, the 5G slaves top_link_slave_p100_s1, _m100_s2, _0ppm_s1 and _0ppm_s3, top_link_slave_2g5_p100_s4, top_retrain_trained_100m_5g_s1 and _2g5_s1). On the 10 m links at 47 to 53 dB the block is up to 0.88 dB below the double-precision model (pair 3 of top_precode_phase_5g_c0_s1, and 13 of the 60 pairs of the 15 10 m link tests are more than 0.5 dB below), which is outside the requirement's channel, and these tests hold it within 0.5 dB of the model in the formats of the equalizer and converter notes instead, where it is within 0.33 dB (pair 0 of top_precode_phase_5g_c3_s1), so the margin of that check is 0.17 dB (make test of this tree, with the FFE tracking DATA at 2^-14 and the FFE's pair sums truncated in the formats model, which moved the formats column of these tests by -0.14 to +0.17 dB per pair). The cause of the gap is found: those formats, mostly the 14-bit FFE taps of the filter, cost 0.17 to 0.44 dB on these links and 0.17 to 0.51 dB all together (dv/model/formats_study.py on top_precode_skew_s1 of an earlier tree, whose FFE tracked at 2^-13), and the rest is the block's own distance from the formats model. On earlier trees the margin of the formats check was 0.08 dB at the FFE tracking step of 2^-13, and at 2^-15 pair 2 of top_precode_phase_5g_c1_s1 was 0.56 dB above the formats model and failed the check (model note, Tracking step of 2^-15), which it passes at 2^-14 (+0.16 dB).
reset_tree_timing             The clk_i reset leaves the synchronizer u_rst_sync of abt_top from one flop and resets every register of the twelve units. The layout of each unit times its release from the unit's rst_ni port with 750 ps outside the unit (recovery and removal at every register), but the net from the synchronizer to the units' ports is timed only by make synth, with ideal clocks and wire loads and recovery alone, because the top is not laid out. Its 2,108.7 ps of recovery slack (build/synth/recovery.rpt) rests on one inverter driving 28,884 set pins, whose buffer tree synthesis leaves to layout, and synthesis times no removal at all. Likewise the path from the transform unit's output registers, through the few gates of first and idx on tx_spec_o, into the update's stage 0 and its constraint launch (u_launch.con_o) is timed in each of the two units against the 30 % port delays and not across them, as every other path between units is. Of the units, only u_regs has been laid out with the constraints of this tree (make pnr-regs).
snapshot_write_back           Found by reasoning, not tested: a set that software writes back through the window and validates with its mark is restored in the training it is written in, whichever training it was captured in, because the block cannot tell where a set came from (interface specification, Snapshot and fast retrain). A set of an earlier training written back that way would give wrong decisions in DATA until the post-restore check fails after RESTORE.WINDOW blocks. Every other path by which a set could outlive its training ends at the invalidation on entry to LISTEN or AGC.
jump_margin_100m              The MSE jump check and the capture margin have little room on pair 1 of the 100 m link at 5G. In the 200,000 undisturbed DATA symbols of top_link_master_5g_long_s1 (make test of this tree, with the FFE tracking DATA at 2^-14 and the 18-bit output word), pair 1's highest block MSE was 0x0CE7 against its jump level of 0x1277, 1.56 dB under it, with a long-term MSE of 0x06B7 (-15.8 dB, 1.7 dB under the EQ exit level). All 3,143 block ends were healthy capture boundaries. Pair 1's short-term MSE rose at most 0x0354 over its long-term MSE against the MSE_MARGIN.CAPTURE of 0x0400, and the freeze monitor gives that rise a standard deviation of 159 (0x009F) on pair 1 and 82 to 85 on the other pairs, so the capture margin is about 6.4 deviations on pair 1. On the earlier tree whose FFE tracked at 2^-15 the same run gave 1.47 dB, a highest rise of 0x0200 and a deviation of 149 (0x0095). On the tree before the filter bank's slow level of the block peaks, whose FFE tracked in DATA at 2^-13, the same run came within 1.06 dB of the jump level (0x0F6B against 0x13AB) with one unhealthy block end of 3,143, where pair 1 rose 0x0433 at a deviation of 0x00D5, and make regress came within 0.99 and 1.23 dB on seeds 2 and 3, with two unhealthy block ends on seed 2. make regress of this tree keeps pair 1 1.87 and 1.81 dB under its jump level on seeds 2 and 3 with every block end healthy. Probes of that run (copies of the testbench, not kept) cleared the filter bank and the canceller. About 60 % of the variance of the rise was the short-term MSE's own noise (an exponential 128-symbol average of a Gaussian error squared scatters by sqrt(2/255) of its mean), and the rest the wander of the FFE taps under the gradient noise of the tracking step, with the slow slicer error of the through response's tail beyond the FFE's reach on top (receive equalizer note, Slow slicer error). A decision-directed baseline-wander loop on a copy did not narrow the rise, and copies with the step of 2^-15 gave 1.68 to 1.76 dB under the jump level and no unhealthy block end on seeds 1 to 4. A pair that loses its signal reaches about 0x5AD4 there (top_mse_jump_trained_100m_5g_s1, pair 2, make test of this tree, against 0x56A7 on an earlier tree), 8.5 dB over pair 1's highest healthy block MSE in the long run of this tree. The 6 dB that such an event needs therefore leaves about 2.5 dB to share with the healthy scatter on seed 1 of this tree, against about 1.2 dB on seed 2 of the earlier tree at 2^-13 (0x104E against 0x56A7), whatever the register values, so another draw or a longer run can still freeze it for a hold without an event or move a capture. On the 10 m link the lost pair's block MSE reached 0x58F1, 7.45 dB over the floor (top_mse_jump_trained_10m_5g_s1, pair 2, make test of this tree, against 0x422D and 6.17 dB on an earlier tree), which bounds the floor from above. Only pair 2 of seed 1 was disturbed in the jump tests, and no other seed was run. The other long runs of make test of this tree keep every block end healthy, with the closest pair 12.92 dB under its jump level on the 10 m link at 5G (top_link_master_10m_5g_long_s1, 1,893 of 1,893) and 8.18 dB at 2.5G (top_link_master_2g5_long_s1, 1,892 of 1,892).
restart_replay                Found by a probe, not seen to fail: the canceller sum reads the blocks written before a pipeline restart back at the new rate without their estimates (canceller sum note, Pipeline restart), four 2.5G blocks after a change to 5G and two 5G blocks after a change to 2.5G, and the same number of blocks at an unchanged rate. A slave adapts its AGC gain, FFE, DFE and timing loop in LISTEN, so after a fallback its LISTEN training starts on 256 symbols at 5G (128 at 2.5G) taken before the fallback, with its own transmitter on and its echo uncancelled, and after a rate change taken at the other rate. Clipped samples among them are covered by the clip hold, which now restarts at a rate change (sequencer note, Freeze). In top_freeze_rate_up_s1, a master on the 10 m channel, the four replayed blocks of r had a mean square of 107,000 to 111,000 LSB^2 against 94,000 to 102,000 in the three whole blocks after them, and in top_freeze_rate_down_s2 the two replayed blocks 99,000 and 110,000 against 94,000 to 115,000, so on that channel the level of r hardly changes at the restart. No slave was run through a fallback or a rate change to see whether this moves its LISTEN training. Clearing the alignment buffer's slot flags on the restart would drop those blocks without a flop, but it changes r after every restart, and it was not tried.
untrained_restart_margin      Found by reasoning, not seen to fail: a slave keeps a pair's LISTEN taps over its entry to AGC only while its short-term MSE is under 0xC000 (-1.25 dB), and over the 24 slave draws of make regress pairs 1 to 3 read -1.6 dB at the highest where they had trained and -0.9 dB at the lowest where they were restarted, so the level has about 0.35 dB on either side, and a pair still training can fall on either side of it on the 128-symbol average and lose its LISTEN training to a restart. Pair A is kept whatever its MSE (-0.7 dB in top_link_slave_p100_s5), so an untrained pair A is left to TIMING and to the restart in EQ. The restart in EQ acts after four window ends at or above 0xC000 and gives the pair 32,768 symbols before the next, so a pair that is restarted late in EQ may not finish its start before the limit, and a slow pair that sits above -1.25 dB for four windows is restarted though it would have trained (pair 1 of top_link_slave_p100_s4 read -1.2 dB at EQ block 256 and followed the partner by block 512). No master draw was probed for pairs above -1.25 dB in EQ (receive equalizer note, Pairs that do not follow the partner).
model_rxeq_lock               test_an_untrained_pair_is_restarted_after_four_windows fails since the formats model truncates the FFE's pair sums as the RTL does (reference model note, Formats). The noise-only pair is still restarted by the MSE rule after 4 and 8 windows, as the test expects, and its short-term MSE lies at 0.90 to 0.95 at every window end, so the correlation rule cannot act on it. The test also asserts that every window mean of that pair lies at or above the correlation level of 4.5 levels, to show that only the MSE finds the pair. With the truncation the means of windows 3, 4 and 8 of its one noise draw are 4.125, 4.312 and 3.812 levels, where the lowest was 4.5 without it, exactly on the level (make test, and the test's draw replayed by hand with a record of the means). The premise rests on that draw, which has no margin, and the test was left as it is.
mutants                       The equivalence check of the planted-fault table (mutation testing note, Running) passed every partition that holds a register without checking it, and never checked arrays, until this tree, because eqy's sat strategy asks for a start that no register can meet and the reader keeps arrays as memory cells that eqy places in no partition, so every earlier PASS was void. Of the rows it had resolved, m57 is proved again, and m08, m31 and m41 are listed below. m63 is proved from reset. The check reads a module with its default parameters only, the reader makes a write past the end of an unpacked array a write of an unknown word into the array (a loop to 5 over four words writes word 0), which the language and both simulators ignore, and the proof from reset starts registers without a reset from independent values on the two sides (m05 failed so on snap_wdata_o of abt_regs_file in the reset cycle), and refuses modules with clock gates. Two fault operators of the drawing script can write a line that does not build (m56 and m66).
m08                           Planted fault m08 sets capture_auto_q of abt_seq after every state change, and survives every test. Since the capture lead the flag is recomputed at every block end in DATA before any lead ends, so it is never used (mutation testing note, Survivors of the first draw). Its PASS came from the earlier check, which passed every partition with a register unchecked (mutants), and is void. The corrected check fails only on the partition of capture_auto_q, whose value differs, and the proof from reset gave no answer within 1,500 s.
m31                           Planted fault m31 runs the reset loop of the job descriptors of abt_xform_path to i <= Jobs, which by the language only adds a write to index Jobs of count_q and desc_q, past the end of both arrays, and survives every test. Its equivalence proof came from the earlier check, which passed every partition with a register unchecked (mutants),, so it is void. The recorded call no longer runs, because the reader refuses abt_xform_core and abt_xform_pair as black boxes since they took type parameters, a run without them did not finish, and the proof from reset refuses the path, whose pairs hold clock gates. The reader would also make the extra write one into index 0 (mutation testing note, Running).
m41                           Planted fault m41 casts the first operand of a subtraction in abt_fbank to COEF_W + 2 bits instead of COEF_W + 1, which by the language keeps every bit of coef_diff_q, and survives every test. Its proof came from the earlier check, which passed every partition with a register unchecked (mutants), and is void. The corrected check was not run on the 11,822 partitions of abt_fbank, and the proof from reset refuses the module, which holds clock gates.
m47                           Planted fault m47 runs the adder-tree loop of abt_rxeq_ffe (line 112) to i < 17, so it writes sum1_q[16] and reads pair_sum[16], both past the end of their arrays, which the language defines as an ignored write and a default read. rxeq_ffe_lms_s1 gives the same trace byte for byte with and without it in the simulator and under Verilator, and no test can see it. The equivalence check cannot prove it, because the reader makes the extra write one of an unknown word into sum1_q[0], and both waivers of the target are taken (m03 and m05). The phase 3 instead of 4 that an earlier run reported was not seen on this tree.
m51                           Planted fault m51 tests the curvature of the equalizer solver with acc_q > 1 instead of > 0, which differs only for a dot sum of exactly 1, and survives the solver and start tests. A probe of the solver bench (not kept) saw sums of 1.15e11 and more in rxeq_solve_5g_s1 and no magnitude under 2.3e7 on identified channels written by hand to be ill-conditioned, and the bench's floating-point reference cannot tell where the solver's integer sum is 1, so no directed case was written (mutation testing note, Second draw).
m64                           Planted fault m64 sets the reset value of flip_d_q in abt_xform_pair to 1. The only words that use that value are formed from registers that no element after reset has loaded, so they belong to no job, and the fault survives the path, unit and canceller tests, a mid-traffic reset included. The partition proof never accepts a reset value, the proof from reset refuses the pair, which holds clock gates, and both waivers are taken (m03 and m05).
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
slave_2g5_data_cancellation                        top_link_slave_2g5_p100_s6 failed in make regress on 738a55b with pair 0 at 55.3 dB of cancellation in DATA against 56.3 dB at the end of NEXT, more than the 1 dB drop that the link test allows (the 50 dB target is met). Runs of fine DC offset steps in DATA were found to cause falls of this kind on the 2.5G master's long link, and the converter's fine offset now steps at most once per 1,024 DATA symbols (converter note, Held offset and fine offset). make regress of this tree passes the 2.5G slave on seeds 1 to 6 (55.4 to 57.2 dB in DATA), but seeds 2 and 6 also passed without that rule on the tree before it, so these runs do not show that the offset steps caused the fall on 738a55b, whose FFE step and filter bank word differed. The 1,024-symbol windows of the 2.5G slave still vary by up to about 1 dB within a run, and pair A, whose slicer error drives its canceller's tracking, has the largest error of the four (slave_pair_a_gain), so the drop check has little margin there.
fbank_output_saturation                            The filter bank takes each block's output shift from the previous block's peak and from a slow level of the block peaks, with an 18-bit output word at a margin of 3.25 bits over the level, into 20-bit cores of the output IFFTs (filter bank note, Sudden peaks). In 8,355,840 pair blocks of model runs in DATA (dv/model/fbank_wide_study.py --rates) no block saturated, which bounds the rate below 3.6e-7 per pair block, 2.2 a second on each pair at 5G, at 95 %, and the largest block peak was 0.29 of full scale. The tone bursts of dv/model/tx_peak_study.py saturated no block phase on the 100 m and 10 m channels at either rate with the coefficients scaled over the level's octave (fbank_wide_study.py --burst-scales), but came to 0.999 of full scale on the 10 m channel at 5G and 0.998 at 2.5G at the worst place, so such a tone on a short cable has almost no headroom. The tone after random levels without quiet blocks was not run at this margin. In the RTL top_tx_peak_100m_5g_s1 passes, and top_tx_peak_100m_2g5_s1 passes with no frozen pair and no symbol error since the converter's fine DC offset steps at most once per 1,024 DATA symbols. Its windows 2,048 symbols after the bursts lie at most 0.8 dB under the window before them (pair 3, 56.0 against 56.8 dB, where 1.0 dB is allowed), where the earlier rule left pair 3 at 55.1 dB after the second burst (make test of both trees). The top-level testbench takes the output rounding of every pair again from the bank's sum registers and shift, checks every output word against it, and prints the output slots and the saturated slots of each state at the end of every top-level test. Its counts and block traces of top_link_master_2g5_s1 and top_link_master_5g_s1 under Verilator (make coverage COVERAGE_ALL=1) equal the simulator's, the two saturated slots of ECHO on pairs 0 and 2 of the 5G run included. In make test of this tree no output slot saturated in DATA in any of the 26 link tests of the top-level test package, of which the two that end at the polarity check do not reach DATA: 202,309 slots a pair in top_link_master_5g_long_s1, 122,305 in top_link_master_10m_5g_long_s1, 122,176 in top_link_master_2g5_long_s1, and 4,224 to 27,292 in each of the others. The largest DATA output of these runs lay at 0.10 to 0.20 of the saturation limit. Over all 104 top-level tests of the test list only ECHO saturated (82 slots in all), and DATA carried 3,770,047 slots a pair (235,627 pair blocks) with none, which by itself bounds the RTL's rate only below 1.3e-5 per pair block at 95 %, far above the model's bound. The tone bursts of top_tx_peak_100m_5g_s1 and top_tx_peak_100m_2g5_s1 saturated no slot either and came to 0.54 and 0.39 of the limit. The model's bound makes no saturated slot the expected outcome of such runs, so the link tests now fail on any saturated output slot in DATA, and the tone-burst tests only report theirs. A copy of the RTL whose shift was lowered by 3 in DATA (dv/mutants/run.py with a one-row table of its own, not kept) failed that check in top_link_master_2g5_s1 with 2, 16, 1 and 15 saturated slots on pairs 0 to 3, and with 125 symbol errors on pair 1 and pair 3's cancellation at 45.2 dB. The first block of ECHO whose sums carry coefficients (the third block of ECHO at 5G, the second at 2.5G) can still saturate, because the blocks before it have zero sums and the level is not set, so its shift is 0. On the 100 m channel at 5G it saturated 1 to 3 slots on one to three pairs in every run, with a peak of up to 1.68 of the limit (pair 0 of top_link_master_5g_s1 and top_link_master_5g_long_s1, which train alike), and in top_link_slave_0ppm_s3 one slot of pair 2 saturated in the block after it, which still had no level. At 2.5G it saturated 1 or 2 slots on two pairs of top_link_slave_2g5_p100_s4 and top_link_master_2g5_s2 (peaks up to 1.53 of the limit), reached 0.99 of the limit on pair 1 of top_link_master_2g5_s1 without saturating, and in top_tx_peak_100m_2g5_s1 one slot of pair 1 saturated in the block after it. On the 10 m channel at 5G no slot of ECHO saturated (at most 0.99 of the limit, pair 1 of top_link_master_short_s2 in the block after). These slots fall in the first blocks of echo training, whose error the next updates take, and what they cost the training was not measured. The first six blocks of TIMING came to at most 0.67 of the limit in these runs.
swap_training_draws                                Passes since the AGC gain restarts at 1.0 where training starts (converter note, AGC). Before, a fallback trained the new cable from the gains held on the 10 m cable (310, 482, 343 and 310 against 512), and pair 2's FFE trained in TIMING into a wrong solution, so EQ reached its 4,096-block limit with pair 2 at -11.1/-9.9 dB. A probe of the state at the start of every state (not kept) then found the new training as a first training starts: gains of 512, DC estimates of -3 LSB at TIMING entry, unit-impulse FFEs and zero DFEs at AGC entry, and the cancellation at the end of NEXT of a first training on that cable (44.8 to 45.0 dB on seed 6 and 44.6 to 45.1 dB for a first training on seed 5, by the probe's own measure over about 1,000 symbols). Full training after the swap is not yet robust over seeds. Run by hand at 5G, seeds 1, 2, 5 and 6 pass with no symbol error in the first 8,192 DATA symbols on the new cable (slicer MSE -15.4 to -18.7 dB). Seed 3 made 4 symbol errors on pair 3 there at -18.1 dB slicer MSE (not traced). On seed 4 pair 1 left TIMING with its decisions wrong (short-term MSE -0.3 dB), the polarity check turned it about 2,300 blocks into EQ, and it ended EQ at -12.1/-11.9 dB at the limit, so the link fell back again. A first training of the 100 m cable in the same bench (the test with +channel=ref100m, seeds 2 to 6, with a temporary report of the first 8,192 DATA symbols) made no error on those seeds (slicer MSE -15.3 to -18.7 dB), but its noise draw differs from the draw of the training after the swap, and we found no state that still differs. With the gain carried over, seeds 2 and 4 had passed and seed 3 had made 4 errors (recorded here before, not run again), so these outcomes turn on the draw of TIMING, where the equalizer trains from the unit impulse. At 2.5G top_cable_swap_trained_100m_2g5_s1 swaps the other way (100 m to 10 m) and passes (slicer MSE -29.4 to -31.3 dB on the new cable), and the swap from 10 m to 100 m at 2.5G, run by hand on seed 1, passes as well (-22.9 to -24.2 dB). The test now checks that every pair's gain reads 1.0 in LISTEN after the fallback, which a copy of the converter without the restart failed with gains of 0x136, 0x1E2, 0x157 and 0x136 (seed 1, without +defaults). On the merged tree (738a55b) make regress passed seeds 1 to 6 of this swap, seeds 3 and 4 included, where 1ab80ab had failed seed 3 there. Which change of the merged tree turned those draws was not traced, so the outcome may still turn on the draw.
data_pair_failure                                  Found and fixed in the sequencer: the gear schedule restarted on entry to EXCHANGE, so an FFE trained by LMS ran its first gear of 2^-11 again up to the precode switch with the DFE frozen by the export, and on the 100 m channel at 2.5G the excursions of that gear carried a converged pair into DATA with wrong decisions. The FFE and DFE now run at their tracking shift in EXCHANGE (sequencer note, Gear schedules). On the RTL of ac3735f, where the failure was seen, top_link_master_2g5 on seed 2 left EQ with pair 1 at 0.15 to 0.19 levels rms of slicer error, which rose to 2.4 within 176 symbols of EXCHANGE. The pair met the switch with wrong decisions, froze on its MSE jump on entry to DATA and never thawed (freeze_lockup), made 8,448 errors in 16,448 DATA symbols, and the freeze limit ended DATA. A replay of that EXCHANGE in the model, from the block's FFE and DFE taps at its entry on the recorded equalizer input, rose to 2.3 levels rms at 2^-11 and stayed under 0.32 at the tracking step of 2^-13. The other suspects were cleared on the same run: on pairs 0, 2 and 3 the FFE output less the partner's sent precoder output through 1 + B(z) with the exported taps stayed at 0.09 to 0.27 levels rms from the switch on, against 0.15 to 0.21 at the end of EQ, so the partner precoded with exactly the exported taps from the named symbol, the receiver modulo and slicer were right, and the AGC gain (held), the DC estimate and the timing loop (off in a master) did not move the equalizer output at DATA entry. With the fix that run made 0, 1, 0 and 0 symbol errors in 22,203 DATA symbols per pair at 35.3, 34.9, 34.2 and 36.5 dB and stayed in DATA, and top_retrain_capture_trained_at_100m_2g5_s2 read pair 0 at 0x0560 50 blocks into DATA instead of 0x5F6A (its restore then failed on that older RTL with 2,780 and 145 errors on pairs 0 and 1 after the restore window, which this tree does not show, not traced), and top_precode_phase_2g5_c3_s1 passed there with no wrong decision at the switch or in DATA, pair 1 at 34.9 dB instead of 1,496 errors at 23.8 dB. Since the equalizer start a pair whose last start has loaded already tracks in EQ and EXCHANGE, so on this tree the three tests named here pass with and without the fix, and the change acts on links trained with MODE.LMS_ONLY. A probe of top_link_master_2g5 on seed 2 on this tree with MODE.LMS_ONLY (+lms_only=1, not in the list) made no symbol error with or without the fix, within 0.1 dB of the model on every pair, but pair 0's cancellation in the first DATA window fell to 53.7 dB without the fix and 54.7 dB with it, against 56.2 dB at the end of NEXT, which the link test fails on (not traced). The link tests now fail a pair with more than 128 wrong decisions in any 512 consecutive DATA symbols, and the trained-link tests with the register defaults one with more than a quarter of its symbols wrong in any 50-block window while they settle, which on the RTL of ac3735f failed top_retrain_capture_trained_at_100m_2g5_s2 on pair 0 (1,347 of 3,323 wrong 50 blocks into DATA) and top_precode_phase_2g5_c3_s1 on pair 1 (217 of 512 wrong), beside the 25 wrong decisions at its switch. Figures of make test of this tree (pairs 0 to 3): top_link_master_2g5_s2 cancellation in DATA 56.6, 56.3, 56.6 and 55.6 dB, slicer SNR 43.59, 42.54, 43.79 and 43.61 dB against 43.60, 42.63, 43.85 and 43.68 dB in the model, no symbol error in 24,696 per pair. top_precode_phase_2g5_c3_s1 cancellation in DATA 55.8, 56.0, 56.4 and 56.2 dB, slicer SNR 43.85, 42.49, 44.17 and 43.84 dB, no error in 4,255 per pair nor within 64 strobes of the switch. top_retrain_capture_trained_at_100m_2g5_s2 MSE 0x00F3, 0x0131, 0x00FE and 0x00C0 400 blocks into DATA, no symbol error in 8,192 symbols after the restore window, slicer MSE -24.2, -23.2, -24.4 and -24.6 dB there (this test measures neither cancellation nor the model). On an earlier tree, whose FFE tracked DATA at 2^-13, the first and last of these gave the simulator's figures under Verilator (make coverage), and top_precode_phase_2g5_c3_s1, which takes no model column, run by hand with +model=1, which adds the capture at DATA entry, gave 43.33, 41.61, 43.52 and 43.51 dB against 43.30, 41.76, 43.58 and 43.64 dB in the model, with no error.
data_mse_swing                                     With no disturbance, the short-term MSE of a 10 m link at 5G in DATA once moved between 0x021B and 0x0C7D on pair 0 and between 0x0691 and 0x2D75 on pair 1 in consecutive reads 50 blocks apart, and the jump check of that tree froze some pair in 7 of 8 such reads. On the tree of the block MSE jump check it is not seen: over 120,000 undisturbed DATA symbols of top_link_master_10m_5g_long_s1 the short-term MSE stayed under 0x00C8 and the block MSE under 0x0116 (long-term 0x0022 to 0x006B), and the reads of top_mse_jump_trained_10m_5g_s1 lay between 0x001E and 0x0073, both on an earlier tree whose FFE tracked DATA at 2^-13. In make test of this tree the long run's highest block MSE is 0x00D1 (pair 1), its long-term MSE at the end 0x0025 to 0x005B, and no pair froze (its log gives no short-term MSE), and the eight short-term reads of top_mse_jump_trained_10m_5g_s1 before its jump lie between 0x001F and 0x006F. The cause of the earlier swing was not traced, so the line stays until a run shows what removed it. The slow slicer error that it followed has shrunk since the least-squares start of the equalizer (the 128-symbol mean carries 2.3 to 19 % of the error power on the 10 m link at 5G, against 43 to 75 % before; receive equalizer note, Slow slicer error), which is the likeliest cause, but no run of the old tree was repeated to show it.
top_retrain_trained_10m_5g_s4                      Fails in make regress of this tree over symbols 3,072 to 4,095 after the restore, with pair 0's PAIR_MSE 1.08 dB and pair 2's slicer MSE 0.94 dB above the 4,096 symbols before the request and no symbol error (1.07 and 0.94 dB on 2a4fe09, where the traces below were taken). The restore does not cause it. A copy of the bench (not kept) read the same run. The restored FFE taps and AGC gains equal those captured, the DC trims differ by at most 1/16 LSB and the master's timing does not move. The cancellation in r of pairs 0 and 2 is 51.3 to 52.5 dB in the four windows of 1,024 samples after the restore against 51.6 to 52.3 dB before, and what the cancellers leave lies about 13 dB under the slicer error. The round trip leaves the restored coefficients 58.0, 58.0, 57.4 and 55.5 dB under each pair's own, nearly all in echo partition 0 (restore_cancellation), and the re-convergence gear of 16 blocks moves no canceller coefficient. The same draw with the request left out reads pair 0 0.97 dB and pair 2 0.94 dB above the window before (pair 2's slicer MSE 1.14 dB, a failure of its own), and over that window and ten more of 1,024 symbols the run with the restore stays within 0.3 dB of the one without on every pair. The check compares 1,024 symbols with one draw of 4,096 on a link whose error power moves by up to 1 dB between such windows with no event (pair 0's window before lay 0.59 dB under the one ahead of it), so it fails on an undisturbed link too. In both runs a reference over the 8,192 symbols before the request and four windows of 1,024 symbols from about symbol 5,300 after the event differ by at most 0.27 dB.
=================================================  ===========================================================================
