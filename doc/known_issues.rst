Known issues
============

The list holds the tests that fail, the targets that are missed and the features that are not
built yet, a line and a reason each. A test named here is still run by ``make test``, and its
failure is reported without failing the target. Each line leaves the list once its cause is
fixed.

============================  ==========================================================================
Test or target                Reason
============================  ==========================================================================
coverage                      Every bench builds under Verilator and every test that is not listed here passes (make coverage). The passing tests reach 96.45% of the RTL's line points (843 of 874) and 96.13% of its branch points (1,094 of 1,138), and every cover point but one is hit. The target fails on cover_access_after_wait_low, which cannot be reached as written: after a clk_i reset the APB side launches no request until the core has left CORE_WAIT_LOW and its live flag has crossed to pclk_i, so no request reaches the core in the cycle after that state. With JOBS=4 the target took 19 min 11 s and 36.5 min of CPU time on a machine with a load average of 18 to 35 on 8 cores, and the top-level bench's build (16 min there) is the longest path. top_precode_skew_s1 passes under Verilator (COVERAGE_ALL=1).
formal                        Five proofs pass (thp_swap, thp_bypass, snap_verify, snap_load, snap_owner, all unbounded). thp_model, which compares every precoder output with the wrap of the rounded feedback sum, times out at its bound of depth 40 after 150 s, so the target fails. The same property runs as an assertion in thp_props_s1 and thp_props_s2, which pass.
model_dd_training             Trained on its own decisions with the specified equalizer start-up and gears, the model leaves pair 1 of the 100 m channel at 5G (the pair with the 0.5 precursor) at 24.3 dB with 1,639 symbol errors in 8,192 in DATA. Its FFE has not converged at the end of EQ. The 2.5G and 10 m channels pass.
model_link_specified          With the specified formats and gears, trained on known levels, pair 1 of the 100 m channel at 5G ends at 24.8 dB with 968 symbol errors in 8,192 in DATA, and at 24.2 dB with the input range widened. Its FFE converges too slowly in EQ. The 2.5G and 10 m channels pass.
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
top_deskew_50ns_s1            Passes in the simulator but fails under Verilator (make coverage), where pair 1 makes 4 symbol errors in DATA on the 10 m channel. Its slicer SNR there is 31 to 33 dB in both simulators (seeds 1 to 4), low enough that errors come and go with the random stream, the limit of top_precode_skew_s1. Verilator seed 3 fails too, and top_precode_skew_s1 passes under Verilator.
top_random_init_s3            Passes in the simulator but fails under Verilator (make coverage), with pready_o high at the first pclk_i edge while presetn_i is low. When the random start leaves the output of the APB reset synchronizer low, the flops it clears see no falling edge and keep their random values until that edge, although the hardware clears them at once. The simulator fails the same way with seeds 4 and 7.
timing_ring_m200ppm_s1        Passes in the simulator but fails under Verilator (make coverage), whose random symbol stream differs: lock rises at 75,776 symbols and falls again before acquisition ends. The simulator fails the same way with seeds 8, 14 and 19 of 1 to 40, and Verilator with seeds 1, 36 and 40, so lock of the ringing loop at these gains is marginal.
synth                         The full design misses 400 MHz in synthesis: worst setup slack -420.7 ps in the snapshot CRC (a 204-bit row in one cycle), and -250 to -290 ps in the transform, filter bank and update multiply stages. Each unit meets timing after layout on its own (make pnr), but no full-chip layout was run.
pnr                           Layout runs unit by unit with port delays in place of the neighbours. The routed netlists are not yet proved equal to the RTL, and the gate-level test from an unknown start has not been run.
error_rotation                The rotation of the DATA-mode canceller error by the FFE phase (design review R11) is not built. The rule is in the coefficient update note.
capture_length                Capture takes one partition per block through one capture stream, so a full 5G capture lasts about 58 blocks instead of the planned 28, with every loop frozen for that time. A second capture stream needs a port between the update and the transform unit.
ffe_main_tap                  The FFE main cursor is at tap 6, which leaves the pair sampled beside a large precursor above the EQ exit threshold at 5G. Tap 10 fixes it in the bench but needs SLICER_LAG and the 5G update timing moved by four symbols.
============================  ==========================================================================
