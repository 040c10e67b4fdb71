Known issues
============

The list holds the tests that fail, the targets that are missed and the features that are not
built yet, a line and a reason each. A test named here is still run by ``make test``, and its
failure is reported without failing the target. Each line leaves the list once its cause is
fixed.

============================  ==========================================================================
Test or target                Reason
============================  ==========================================================================
coverage                      Under Verilator the passing tests reach 96.8% of the RTL's line points (826 of 853) and 96.1% of its branch points (1,069 of 1,112), but the target fails. tb_abt_ram does not build, because a localparam takes $bits of a hierarchical reference. 19 tests fail under Verilator, among them most top-level link, reset and retrain tests, both snap_props tests and the 5G scenarios of tb_canc_chain, whose rate string comes out as " 5g". The cover points cover_access_after_wait_low, c_startup_dfe and restore_dropped are never hit.
formal                        Five proofs pass (thp_swap, thp_bypass, snap_verify, snap_load, snap_owner, all unbounded). thp_model, which compares every precoder output with the wrap of the rounded feedback sum, times out at its bound of depth 40 after 150 s, so the target fails. The same property runs as an assertion in thp_props_s1 and thp_props_s2, which pass.
model_dd_training             Trained on its own decisions with the specified equalizer (main tap 10) and gears, the model times out in EQ on the 100 m channel at 5G after 4,096 blocks, because pair 1 (the pair with the 0.5 precursor) stays near -12.6 dB MSE against the -14.1 dB exit threshold. The 2.5G and 10 m links pass.
model_link_specified          Trained on known levels with the specified equalizer (main tap 10), formats and gears, the model times out in EQ on the 100 m channel at 5G after 4,096 blocks with pair 1 near -12.3 dB MSE against the -14.1 dB exit threshold, and near -12.5 dB with the input range widened. The 2.5G and 10 m links pass.
model_link_wide_input         With the equalizer input widened to +-64 levels, the model times out in EQ on the 100 m channel at 5G as in model_link_specified (pair 1 near -12.5 dB MSE). The test passed while the model kept EQ at a fixed 960 blocks and had no MSE jump freeze.
rxeq_ref100m_5g_s4            In blind training on the 100 m channel at 5G pair 2, whose two largest cursors are nearly equal, does not converge on this seed (9,910 wrong decisions) while the reference does. Seeds 1, 2, 3 and 5 make no wrong decision, and seeds 1 and 5 miss the MSE tolerance on pair 3 by up to 0.7 dB. The FFE is still converging at the end of the test.
rxeq_short10m_5g_s6           On the 10 m channel at 5G the hardware MSE over training is 0.51 dB below (better than) its floating-point reference in the mean of the four pairs, just outside the bench's 0.5 dB window, with the FFE main tap at 6. The cause of the difference is not found.
top_link_master_5g_s1         On the 100 m channel at 5G the link reaches 52.1 to 53.1 dB of cancellation at the end of NEXT but never leaves EQ, because pair 1 (sampled beside a 0.5 precursor) stays near -10.5 dB MSE against the -14.1 dB exit threshold with the FFE main tap at 6. The reference model shows the same pair limit (model_link_specified). Moving the main tap to 10 needs the canceller pipeline rebalanced first (receive equalizer note, Main tap position).
top_link_master_short_s2      On the 10 m channel at 5G the link reaches 50.8 to 52.6 dB at the end of NEXT but pair 1 stays near -12 dB MSE in EQ, for the same reason as top_link_master_5g_s1, and the state times out.
top_link_master_2g5_s1        On the 100 m channel at 2.5G the link reaches DATA with 54.6 to 56.6 dB at the end of NEXT, but pairs 1 and 3 make symbol errors in DATA, and the canceller sum's estimate_in_time assertion fires once after the time base changes rate.
top_link_slave_p100_s1        A slave at +100 ppm locks its frequency within 2.6 ppm, but its cancellation at the end of NEXT is 38.2 to 47.2 dB and the link does not leave EQ. The cause of the cancellation shortfall is not found.
top_link_slave_m100_s2        As top_link_slave_p100_s1, at -100 ppm.
top_precode_skew_s1           After the precode switch-over with skewed pairs, pair 1 makes symbol errors in DATA on the 10 m channel, where its MSE is limited as in top_link_master_short_s2.
top_retrain_rate_down_s1      The refusal, fallback and retraining at the new rate pass their checks, but the canceller sum's estimate_in_time assertion fires once after the rate change: the first estimate after the restart arrives while its block is being read back.
top_retrain_rate_up_s2        As top_retrain_rate_down_s1, from 2.5G to 5G.
top_thp_commit_race_2g5_s2    The commit checks pass, but at 2.5G the canceller sum's estimate_in_time assertion fires and r_o and eq_o are unknown for some cycles after a pipeline restart.
top_cable_swap_s1             With the reset gears and EQ threshold on the 10 m channel the link does not leave EQ (pair 1 MSE, as top_link_master_short_s2), so the swap is never reached.
synth                         The full design misses 400 MHz in synthesis: worst setup slack -420.7 ps in the snapshot CRC (a 204-bit row in one cycle), and -250 to -290 ps in the transform, filter bank and update multiply stages. Each unit meets timing after layout on its own (make pnr), but no full-chip layout was run.
pnr                           Layout runs unit by unit with port delays in place of the neighbours. The routed netlists are not yet proved equal to the RTL, and the gate-level test from an unknown start has not been run.
error_rotation                The rotation of the DATA-mode canceller error by the FFE phase (design review R11) is not built. The rule is in the coefficient update note.
capture_length                Capture takes one partition per block through one capture stream, so a full 5G capture lasts about 58 blocks instead of the planned 28, with every loop frozen for that time. A second capture stream needs a port between the update and the transform unit.
top_model_short_5g_s1         Passes under the simulator. Under Verilator, which draws other noise, pair 1 of the 10 m link at 5G ends at 30.0 dB (the model gives 30.2 dB on the same samples) and makes 7 symbol errors in DATA, the pair limit of top_link_master_short_s2.
agc_gear                      The AGC adapts only in its first gear (2^-6), because LIMIT.AGC_BLOCKS (32) equals the first gear's length of GEAR_AGC, so its final gain is one sample of a noisy loop. Replaying top_link_master_2g5_s1, the model's gain over TIMING has a standard deviation of 53 to 84 codes around 435 to 463, and the block ended at 311, 292, 253 and 502. A slave's pair A, whose main tap is pinned, takes that error into its main cursor.
mse_jump_freeze               With the reset value of MSE_THRESH.JUMP the MSE jump freeze holds the pairs of the 100 m link at 2.5G for 0.34, 0.50, 0.40 and 0.11 of the SNR window of top_link_master_2g5_s1 (STATUS.FREEZE sampled once a block, the model gives 0.36 to 0.53), and for up to 0.65 under Verilator. The short-term MSE of DATA jumps by more than the margin in bursts of large slicer errors. A pair frozen that often is not reproduced within 0.5 dB by the model: pair 1 of the 2.5G link under Verilator is 0.83 dB above it.
dfe_self_lock                 In the model's decision-directed training on the 100 m channel at 5G with the main tap at 14 and seed 1, pair 2 ended EQ with every FFE tap at zero and a DFE that reproduces its own decisions, at -58 dB MSE (-96 dB with the first gear held through EQ). Such a pair passes the EQ exit check while it ignores the partner. Seen in two of thirteen runs on that channel (main taps 10, 12 and 14, seeds 1 to 4).
precode_start_timing          With two register reads added before CMD.START in link_master_2g5 (training starts 30 ns later), pair 3 makes symbol errors from the first precoded symbols of DATA on, the first five each one code above the sent one, and ends at 26.0 dB with 762 errors in 16,448 symbols. The cause is not found.
ffe_main_tap                  The FFE main cursor is at tap 6, which leaves the pair sampled beside a large precursor above the EQ exit threshold at 5G. Tap 10 fixes it in the bench but needs SLICER_LAG and the 5G update timing moved by four symbols.
============================  ==========================================================================
