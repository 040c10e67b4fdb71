Known issues
============

The list holds the tests that fail, the targets that are missed and the features that are not
built yet, a line and a reason each. A test named here is still run by ``make test``, and its
failure is reported without failing the target. Each line leaves the list once its cause is
fixed.

============================  ==========================================================================
Test or target                Reason
============================  ==========================================================================
coverage                      Every bench builds under Verilator and every test that is not listed here passes (make coverage). The passing tests reach 96.45% of the RTL's line points (843 of 874) and 96.13% of its branch points (1,094 of 1,138), and every cover point but one is hit. The one missed, cover_access_after_wait_low, asked for an access in the cycle after CORE_WAIT_LOW, which the APB side cannot launch that early. It now marks the first access after that state and is hit in regs_s1 and regs_s2 under Verilator, but the whole target has not been run again since. With JOBS=4 the target took 19 min 11 s and 36.5 min of CPU time on a machine with a load average of 18 to 35 on 8 cores, and the top-level bench's build (16 min there) is the longest path. top_precode_skew_s1 passes under Verilator (COVERAGE_ALL=1).
formal                        Two proofs do not decide, so the target fails. The induction step of thp_model (depth 2), which ties each precoder code to its feedback sums, is still open after 200 s. Its model and back-to-back link run as assertions in thp_props_s1 and thp_props_s2, which pass, and their arithmetic is proved by thp_algebra. The bounded proof snap_capture_crc (depth 40) does not get past step 28 in 240 s, and the same CRC check passes in snap_props_5g_s1 and snap_props_random_s4. The bound of snap_capture (depth 80) reaches no canceller record and no write of the mark.
model_dd_training             Trained on its own decisions with the specified equalizer (main tap 10) and gears, the model times out in EQ on the 100 m channel at 5G after 4,096 blocks, because pair 1 (the pair with the 0.5 precursor) stays near -12.6 dB MSE against the -14.1 dB exit threshold. The 2.5G and 10 m links pass.
model_link_specified          Trained on known levels with the specified equalizer (main tap 10), formats and gears, the model times out in EQ on the 100 m channel at 5G after 4,096 blocks with pair 1 near -12.3 dB MSE against the -14.1 dB exit threshold, and near -12.5 dB with the input range widened. The 2.5G and 10 m links pass.
rxeq_ref100m_5g_s4            In blind training on the 100 m channel at 5G pair 2, whose two largest cursors are nearly equal, does not converge on this seed (9,910 wrong decisions) while the reference does. Seeds 1, 2, 3 and 5 make no wrong decision, and seeds 1 and 5 miss the MSE tolerance on pair 3 by up to 0.7 dB. The FFE is still converging at the end of the test.
rxeq_short10m_5g_s6           Passes in the simulator (mean -0.41 dB against the reference) but fails under Verilator, where the bench draws another vector seed and so trains on other noise and symbols. There pair 1 ends 1.80 dB below (better than) its floating-point reference, outside the 1.5 dB window, and the reference makes its last wrong decision at symbol 1,078. The hardware also came out 1.8 to 2.8 dB below the reference on the long 10 m runs of the receive equalizer note, and the cause of that gap is not found.
top_link_master_5g_s1         On the 100 m channel at 5G the link reaches 52.0 to 53.4 dB of cancellation at the end of NEXT but does not leave EQ with the FFE main tap at 10. At the end of the EQ state (4,096 blocks) the short-term MSE is -15.0, -12.0, -16.3 and -15.5 dB, so pair 1 (sampled beside a 0.5 precursor) misses the -14.1 dB threshold. Its LMS is held back by a mode of the joint FFE and DFE weights with a time constant of about 3 million symbols, and no step schedule or prefilter that we studied reaches the threshold within the state even in a linear bound (receive equalizer note, Start-up limit on the 100 m channel). Cancellation and symbol errors in DATA are therefore not measured at 5G.
top_link_master_short_s2      The outcome changed between two runs of the same seed that differed only by a diagnostic print in the testbench. In the failing run EQ ended in its first block, when pair 1's short-term MSE was -14.4 dB against a long-term -9.0 dB, and in DATA pair 1's cancellation fell to 45.1 dB from 52.0 dB at the end of NEXT (no symbol error in 22,299, the other pairs 52.2 to 52.7 dB). The least-squares FFE of that pair turns 12 of 65 bins beyond 90 degrees (3 for the other pairs), and without the error rotation (error_rotation) the DATA update points away from the solution in those bins. The earlier run passed with 52.7 dB on pair 1.
top_link_master_2g5_s1        On the 100 m channel at 2.5G the link reaches DATA with 54.6 to 56.6 dB at the end of NEXT, but pairs 1 and 3 make five symbol errors in DATA at 31.8 to 33.2 dB slicer SNR. No gear change, DC or AGC step, capture, tracking update or restart comes before them, and holding the DC estimate or the canceller tracking in DATA leaves the same five errors. The trained FFE and the exported precoder taps leave post-cursor ISI beyond the 24 precoder taps that alone limits the pairs to 32.4 to 34.1 dB, where the joint optimum of the same 32 FFE and 24 feedback taps reaches about 44 dB, so the equalizer training stops far from that optimum.
top_link_slave_p100_s1        Frequency lock comes 21.1 ppm from the offset. The DC estimates held in ECHO are -10.3 to -4.4 ADC LSB and cancellation at the end of NEXT is 38.2 to 47.2 dB (slave_dc_estimate). In TIMING the tracked offset moves from 103 to 191 ppm (slave_timing), and EQ then times out with every pair's MSE between -2.8 and -0.3 dB.
top_link_slave_m100_s2        Frequency lock comes 0.6 ppm from the offset. The DC estimates held in ECHO are -4.4 to -0.6 LSB and cancellation at the end of NEXT is 45.1 to 53.0 dB (slave_dc_estimate). In TIMING the tracked offset runs from -91 ppm to the loop's limit of +488 ppm and the state times out (slave_timing).
top_cable_swap_s1             The link now trains to DATA on the 10 m channel, but its short-term MSE at the capture is already near 1/3 on every pair (0x54FD to 0x5984, a slicer error spread over the whole decision interval), so after the swap to the 100 m cable the restore passes its MSE check and no fallback follows. By our reading of the corner bench, it starts the partner's precoding and the announcement both 64 symbols ahead without the RX lag (about 339 symbols) that the link test adds, so the slicer switches about 170 strobes after the first precoded symbol arrives. This was not confirmed in a run.
top_deskew_50ns_s1            Passes in the simulator but fails under Verilator (make coverage), where pair 1 makes 4 symbol errors in DATA on the 10 m channel. Its slicer SNR there is 31 to 33 dB in both simulators (seeds 1 to 4), low enough that errors come and go with the random stream, the limit of top_precode_skew_s1. Verilator seed 3 fails too, and top_precode_skew_s1 passes under Verilator.
top_random_init_s3            Passes in the simulator but fails under Verilator (make coverage), with pready_o high at the first pclk_i edge while presetn_i is low. When the random start leaves the output of the APB reset synchronizer low, the flops it clears see no falling edge and keep their random values until that edge, although the hardware clears them at once. The simulator fails the same way with seeds 4 and 7.
timing_ring_m200ppm_s1        Passes in the simulator but fails under Verilator (make coverage), whose random symbol stream differs: lock rises at 75,776 symbols and falls again before acquisition ends. The simulator fails the same way with seeds 8, 14 and 19 of 1 to 40, and Verilator with seeds 1, 36 and 40, so lock of the ringing loop at these gains is marginal.
synth                         make synth meets 400 MHz (worst setup slack 184.2 ps) only with synthesis built for 85 % of the period and a fan-out limit of 16. At the default aim the same RTL misses by 25 to 40 ps in the single-cycle multipliers of the transform unit, filter bank and update, which cannot be split further without changing the canceller latency.
pnr                           Layout runs unit by unit with port delays in place of the neighbours. The routed netlists are not yet proved equal to the RTL, and the gate-level test from an unknown start has not been run. Only u_timing and u_snap were laid out again after the timing changes and the new synthesis settings. The layout rows of the other units, among them the changed u_xform, u_fbank, u_update and u_rxeq, come from the earlier RTL and settings.
capture_result_tag            The capture engine stores a result for any lane that its tag names and does not check the tag's epoch, so a result still in flight when a capture is aborted would be stored by a capture started before it arrives. This was found by reasoning and no test shows it.
model_link_wide_input         With the equalizer input widened to +-64 levels, the model times out in EQ on the 100 m channel at 5G as in model_link_specified (pair 1 near -12.5 dB MSE). The test passed while the model kept EQ at a fixed 960 blocks and had no MSE jump freeze.
top_link_slave_0ppm_s1        With the partner at 0 ppm the timing loop runs to its negative limit in LISTEN (FREQ -524,287) and never locks (slave_timing).
top_link_slave_0ppm_s3        Frequency lock comes 3.8 ppm from the offset. DC estimates of 1.3, 7.4, -0.7 and -2.3 LSB held in ECHO give 52.0, 42.4, 52.8 and 49.9 dB at the end of NEXT, so the shortfall needs no frequency offset (slave_dc_estimate). In TIMING the tracked offset runs from 17 ppm to the +488 ppm limit and the state times out (slave_timing).
top_link_slave_2g5_p100_s4    At 2.5G the slave locks 1.0 ppm from the offset, holds DC estimates of -4.3 to 2.8 LSB in ECHO and reaches 45.4 to 49.9 dB at the end of NEXT (slave_dc_estimate). It reaches DATA, but pair A (the timing pair) makes 377 symbol errors at 21.8 dB slicer SNR, 2.3 dB under the model, pairs B and C make 2 and 1, and the link falls back to LISTEN after 16,448 symbols of DATA. The canceller sum's estimate_in_time assertion fires once after the rate change, as in top_link_master_2g5_s1.
slave_dc_estimate             The slave's cancellation shortfall comes from the DC estimate, not from the frequency offset or the clocking of the bench. A slave forms the estimate in LISTEN on the partner's signal, whose low frequencies (plant_through_tail) make the 4,096-symbol average wander by several LSB. The 32 AGC blocks remove only about 40 % of that, ECHO and NEXT hold the rest, and the canceller's floor follows the offset left in its error. On a copy of the bench, removing the partner's low frequencies raised top_link_slave_p100_s1 to 48.9 to 53.4 dB, and 8 LSB of offset added in ECHO and NEXT dropped top_link_master_5g_s1 from 52.1 to 53.1 dB to 39.7 to 43.6 dB.
slave_timing                  In the link the slave's timing loop runs to its limit in TIMING in every 5G run that gets there, and in LISTEN on seed 1 at 0 ppm (on a copy of the bench also at +30 and +200 ppm), while the timing bench locks within 0.3 ppm at 0 and +-200 ppm. The loop adapts together with the FFE and DFE in both states. On a copy of the bench, neither removing the partner's low frequencies nor sampling its true pulse at 32 phases per symbol (in place of the band-limited interpolation) cured the timing failures. At 0 ppm on seed 1 the phase code falls steadily from the start of LISTEN (-1 UI after 15,000 symbols, -7.8 UI after 45,000). The cause is not found. Under Verilator, whose random streams differ, the five slave runs show the same faults on other seeds (the loop at its limit in LISTEN or TIMING, DC estimates up to 9.6 LSB in ECHO with 33.5 dB on that pair), and the 2.5G run stops at the first estimate_in_time assertion.
plant_through_tail            The through responses of the channel files stop at 256 taps (128 at 2.5G) and drop the transformer's slow undershoot, whose sum is -4.3 times the main cursor at 5G. The plant's far-end path therefore passes DC, and the baseline wander of the full response (-18.7 dB of the main cursor at 5G, -20.4 dB at 2.5G) never reaches the design. Fractional sampling phases are the band-limited interpolation of symbol-spaced taps, with no excess bandwidth.
adc_offset                    The ADC model has no offset, so no top-level test checks that DC removal settles before ECHO. With a time constant of 4,096 symbols, the 32 AGC blocks would remove only about 40 % of a real offset.
data_tracking_gain            In DATA the canceller adapts each bin at the tracking step times the FFE's gain in that bin, so bins where that gain is small track slowly and a bin with zero gain not at all. With taps -0.6, 1, -0.6 and step shift 3 the bins below the zero crossing rose only from 19.6 to 29.2 dB in 1,000 blocks (canceller_chain_data_dc_5g_s5). The 100 m link in DATA has not been measured with the rotation, because the 5G link does not reach DATA.
capture_length                Capture takes one partition per block through one capture stream, so a full 5G capture lasts about 58 blocks instead of the planned 28, with every loop frozen for that time. A second capture stream needs a port between the update and the transform unit.
top_model_short_5g_s1         Passes under the simulator. Under Verilator, which draws other noise, pair 1 of the 10 m link at 5G ends at 30.0 dB (the model gives 30.2 dB on the same samples) and makes 7 symbol errors in DATA, the pair limit of top_link_master_short_s2.
agc_gear                      The AGC adapts only in its first gear (2^-6), because LIMIT.AGC_BLOCKS (32) equals the first gear's length of GEAR_AGC, so its final gain is one sample of a noisy loop. Replaying top_link_master_2g5_s1, the model's gain over TIMING has a standard deviation of 53 to 84 codes around 435 to 463, and the block ended at 311, 292, 253 and 502. A slave's pair A, whose main tap is pinned, takes that error into its main cursor.
mse_jump_freeze               With the reset value of MSE_THRESH.JUMP the MSE jump freeze holds the pairs of the 100 m link at 2.5G for 0.34, 0.50, 0.40 and 0.11 of the SNR window of top_link_master_2g5_s1 (STATUS.FREEZE sampled once a block, the model gives 0.36 to 0.53), and for up to 0.65 under Verilator. The short-term MSE of DATA jumps by more than the margin in bursts of large slicer errors. A pair frozen that often is not reproduced within 0.5 dB by the model: pair 1 of the 2.5G link under Verilator is 0.83 dB above it.
dfe_self_lock                 In the model's decision-directed training on the 100 m channel at 5G with the main tap at 14 and seed 1, pair 2 ended EQ with every FFE tap at zero and a DFE that reproduces its own decisions, at -58 dB MSE (-96 dB with the first gear held through EQ). Such a pair passes the EQ exit check while it ignores the partner. Seen in two of thirteen runs on that channel (main taps 10, 12 and 14, seeds 1 to 4).
precode_start_timing          With two register reads added before CMD.START in link_master_2g5 (training starts 30 ns later), pair 3 makes symbol errors from the first precoded symbols of DATA on, the first five each one code above the sent one, and ends at 26.0 dB with 762 errors in 16,448 symbols. The cause is not found.
dc_removal_data               In DATA the DC estimate averages the raw ADC stream over 65,536 symbols and wanders within about one ADC LSB (seen from -0.9 to +0.9 LSB), so the whole-LSB offset it removes steps every few blocks. On the 100 m channel at 2.5G this takes pair 1 from 55.5 dB (estimate held in DATA) to 51.4 dB of cancellation in DATA. It causes no symbol error.
============================  ==========================================================================
