Known issues
============

The list holds the tests that fail, the targets that are missed and the features that are not
built yet, a line and a reason each. A test named here is still run by ``make test``, and its
failure is reported without failing the target. Each line leaves the list once its cause is
fixed.

============================  ==========================================================================
Test or target                Reason
============================  ==========================================================================
coverage                      Under Verilator the passing tests reach 96.8% of the RTL's line points (826 of 853) and 96.1% of its branch points (1,069 of 1,112), but the target fails. tb_abt_ram does not build, because a localparam takes $bits of a hierarchical reference. 19 tests failed under Verilator, among them most top-level link, reset and retrain tests, both snap_props tests and the 5G scenarios of tb_canc_chain, whose rate string came out as " 5g". That string is fixed, and canceller_chain_conv_5g_s1 and canceller_chain_train_5g_s3 pass under Verilator; the full count has not been taken again. The cover points cover_access_after_wait_low, c_startup_dfe and restore_dropped are never hit.
formal                        Five proofs pass (thp_swap, thp_bypass, snap_verify, snap_load, snap_owner, all unbounded). thp_model, which compares every precoder output with the wrap of the rounded feedback sum, times out at its bound of depth 40 after 150 s, so the target fails. The same property runs as an assertion in thp_props_s1 and thp_props_s2, which pass.
model_dd_training             Trained on its own decisions with the specified equalizer start-up and gears, the model leaves pair 1 of the 100 m channel at 5G (the pair with the 0.5 precursor) at 24.3 dB with 1,639 symbol errors in 8,192 in DATA. Its FFE has not converged at the end of EQ. The 2.5G and 10 m channels pass.
model_link_specified          With the specified formats and gears, trained on known levels, pair 1 of the 100 m channel at 5G ends at 24.8 dB with 968 symbol errors in 8,192 in DATA, and at 24.2 dB with the input range widened. Its FFE converges too slowly in EQ. The 2.5G and 10 m channels pass.
rxeq_ref100m_5g_s4            In blind training on the 100 m channel at 5G pair 2, whose two largest cursors are nearly equal, does not converge on this seed (9,910 wrong decisions) while the reference does. Seeds 1, 2, 3 and 5 make no wrong decision, and seeds 1 and 5 miss the MSE tolerance on pair 3 by up to 0.7 dB. The FFE is still converging at the end of the test.
rxeq_short10m_5g_s6           Passes in the simulator (mean -0.41 dB against the reference) but fails under Verilator, where the bench draws another vector seed and so trains on other noise and symbols. There pair 1 ends 1.80 dB below (better than) its floating-point reference, outside the 1.5 dB window, and the reference makes its last wrong decision at symbol 1,078. The hardware also came out 1.8 to 2.8 dB below the reference on the long 10 m runs of the receive equalizer note, and the cause of that gap is not found.
top_link_master_5g_s1         On the 100 m channel at 5G the link reaches 52.0 to 53.4 dB of cancellation at the end of NEXT but does not leave EQ with the FFE main tap at 10. At the end of the EQ state (4,096 blocks) the short-term MSE is -15.0, -12.0, -16.3 and -15.5 dB, so pair 1 (sampled beside a 0.5 precursor) misses the -14.1 dB threshold. Its LMS is held back by a mode of the joint FFE and DFE weights with a time constant of about 3 million symbols, and no step schedule or prefilter that we studied reaches the threshold within the state even in a linear bound (receive equalizer note, Start-up limit on the 100 m channel). Cancellation and symbol errors in DATA are therefore not measured at 5G.
top_link_master_short_s2      The outcome changed between two runs of the same seed that differed only by a diagnostic print in the testbench. In the failing run EQ ended in its first block, when pair 1's short-term MSE was -14.4 dB against a long-term -9.0 dB, and in DATA pair 1's cancellation fell to 45.1 dB from 52.0 dB at the end of NEXT (no symbol error in 22,299, the other pairs 52.2 to 52.7 dB). The least-squares FFE of that pair turns 12 of 65 bins beyond 90 degrees (3 for the other pairs), and without the error rotation (error_rotation) the DATA update points away from the solution in those bins. The earlier run passed with 52.7 dB on pair 1.
top_link_master_2g5_s1        On the 100 m channel at 2.5G the link reaches DATA with 54.7 to 56.4 dB at the end of NEXT and 52.9 to 57.1 dB in DATA, but pair 3 makes a symbol error in 22,214 (burst errors on pairs 1 and 3 in earlier runs), and the canceller sum's estimate_in_time assertion fires once after the time base changes rate.
top_link_slave_p100_s1        A slave at +100 ppm locks its frequency within 2.6 ppm, but its cancellation at the end of NEXT is 38.2 to 47.2 dB and the link does not leave EQ. The cause of the cancellation shortfall is not found.
top_link_slave_m100_s2        As top_link_slave_p100_s1, at -100 ppm.
top_retrain_rate_down_s1      The refusal, fallback and retraining at the new rate pass their checks, but the canceller sum's estimate_in_time assertion fires once after the rate change: the first estimate after the restart arrives while its block is being read back.
top_retrain_rate_up_s2        As top_retrain_rate_down_s1, from 2.5G to 5G.
top_thp_commit_race_2g5_s2    The commit checks pass, but at 2.5G the canceller sum's estimate_in_time assertion fires and r_o and eq_o are unknown for some cycles after a pipeline restart.
top_cable_swap_s1             The link now trains to DATA on the 10 m channel, but its short-term MSE at the capture is already near 1/3 on every pair (0x54FD to 0x5984, a slicer error spread over the whole decision interval), so after the swap to the 100 m cable the restore passes its MSE check and no fallback follows. By our reading of the corner bench, it starts the partner's precoding and the announcement both 64 symbols ahead without the RX lag (about 339 symbols) that the link test adds, so the slicer switches about 170 strobes after the first precoded symbol arrives. This was not confirmed in a run.
synth                         The full design misses 400 MHz in synthesis: worst setup slack -420.7 ps in the snapshot CRC (a 204-bit row in one cycle), and -250 to -290 ps in the transform, filter bank and update multiply stages. Each unit meets timing after layout on its own (make pnr), but no full-chip layout was run.
pnr                           Layout runs unit by unit with port delays in place of the neighbours. The routed netlists are not yet proved equal to the RTL, and the gate-level test from an unknown start has not been run.
error_rotation                The rotation of the DATA-mode canceller error by the FFE phase (design review R11) is not built. The rule is in the coefficient update note.
capture_length                Capture takes one partition per block through one capture stream, so a full 5G capture lasts about 58 blocks instead of the planned 28, with every loop frozen for that time. A second capture stream needs a port between the update and the transform unit.
============================  ==========================================================================
