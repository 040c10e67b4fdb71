Known issues
============

Every test or target below is run, and its failure is reported without failing ``make test``.
Each line leaves the list once its cause is fixed.

========================  ==========================================================================
Test or target            Reason
========================  ==========================================================================
coverage                  Under Verilator the passing tests reach 96.8% of the RTL's line points (826 of 853) and 96.1% of its branch points (1,069 of 1,112), but the target fails. tb_abt_ram does not build, because a localparam takes $bits of a hierarchical reference. 19 tests fail under Verilator, among them most top-level link, reset and retrain tests, both snap_props tests and the 5G scenarios of tb_canc_chain, whose rate string comes out as " 5g". The cover points cover_access_after_wait_low, c_startup_dfe and restore_dropped are never hit.
formal                    The target is not available yet.
mutants                   The target is not available yet.
model_dd_training         Trained on its own decisions with the specified equalizer start-up and gears, the model leaves pair 1 of the 100 m channel at 5G (the pair with the 0.5 precursor) at 24.3 dB with 1,639 symbol errors in 8,192 in DATA. Its FFE has not converged at the end of EQ. The 2.5G and 10 m channels pass.
model_link_specified      With the specified formats and gears, trained on known levels, pair 1 of the 100 m channel at 5G ends at 24.8 dB with 968 symbol errors in 8,192 in DATA, and at 24.2 dB with the input range widened. Its FFE converges too slowly in EQ. The 2.5G and 10 m channels pass.
rxeq_ref100m_5g_s4        In blind training on the 100 m channel at 5G pair 2, whose two largest cursors are nearly equal, does not converge on this seed (9,910 wrong decisions) while the reference does. Seeds 1, 2, 3 and 5 make no wrong decision, and seeds 1 and 5 miss the MSE tolerance on pair 3 by up to 0.7 dB. The FFE is still converging at the end of the test.
rxeq_short10m_5g_s6       On the 10 m channel at 5G the hardware MSE over training is 0.51 dB below (better than) its floating-point reference in the mean of the four pairs, just outside the bench's 0.5 dB window, with the FFE main tap at 6. The cause of the difference is not found.
========================  ==========================================================================
