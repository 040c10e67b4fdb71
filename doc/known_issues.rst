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
model_dd_training             Trained on its own decisions with the specified equalizer start-up and gears, the model leaves pair 1 of the 100 m channel at 5G (the pair with the 0.5 precursor) at 24.3 dB with 1,639 symbol errors in 8,192 in DATA. Its FFE has not converged at the end of EQ. The 2.5G and 10 m channels pass.
model_link_specified          With the specified formats and gears, trained on known levels, pair 1 of the 100 m channel at 5G ends at 24.8 dB with 968 symbol errors in 8,192 in DATA, and at 24.2 dB with the input range widened. Its FFE converges too slowly in EQ. The 2.5G and 10 m channels pass.
rxeq_ref100m_5g_s4            In blind training on the 100 m channel at 5G pair 2, whose two largest cursors are nearly equal, does not converge on this seed (9,910 wrong decisions) while the reference does. Seeds 1, 2, 3 and 5 make no wrong decision, and seeds 1 and 5 miss the MSE tolerance on pair 3 by up to 0.7 dB. The FFE is still converging at the end of the test.
rxeq_short10m_5g_s6           On the 10 m channel at 5G the hardware MSE over training is 0.51 dB below (better than) its floating-point reference in the mean of the four pairs, just outside the bench's 0.5 dB window, with the FFE main tap at 6. The cause of the difference is not found.
top_link_master_5g_s1         On the 100 m channel at 5G the link reaches 52.1 to 53.1 dB of cancellation at the end of NEXT but never leaves EQ, because pair 1 (sampled beside a 0.5 precursor) stays near -10.5 dB MSE against the -14.1 dB exit threshold with the FFE main tap at 6. The reference model shows the same pair limit (model_link_specified). Moving the main tap to 10 needs the canceller pipeline rebalanced first (receive equalizer note, Main tap position).
top_link_master_short_s2      On the 10 m channel at 5G the link reaches 50.8 to 52.6 dB at the end of NEXT but pair 1 stays near -12 dB MSE in EQ, for the same reason as top_link_master_5g_s1, and the state times out.
top_link_master_2g5_s1        On the 100 m channel at 2.5G the link reaches DATA with 54.6 to 56.6 dB at the end of NEXT, but pairs 1 and 3 make symbol errors in DATA, and the canceller sum's estimate_in_time assertion fires once after the time base changes rate.
top_link_slave_p100_s1        The timing loop runs to its limit in LISTEN and never locks (FREQ 521,658 LSB after 262,400 symbols against -107,374), because at +100 ppm the proportional path alone cannot hold the phase on the narrow late side of the detector (slave_timing). Before the loop was kept from locking at its limit, the run went on and reached 51.9 to 53.4 dB at the end of NEXT.
top_link_slave_m100_s2        Frequency lock comes 0.5 ppm from the offset after 95,232 symbols of LISTEN, and cancellation at the end of NEXT is 51.0 to 52.9 dB. In TIMING the tracked offset stays between -109.5 and -95.3 ppm. EQ then times out with MSE -2.5, -5.4, -6.0 and -30.0 dB, which we have not separated from the EQ start-up fault of top_link_master_5g_s1.
top_link_slave_0ppm_s1        Frequency lock comes 1.0 ppm from the offset after 17,152 symbols of LISTEN, and cancellation at the end of NEXT is 50.6 to 53.2 dB. In TIMING the tracked offset wanders between -4.5 and 3.7 ppm, lock is held in 17 of 240 samples but not when the state's schedule ends, and TIMING times out (slave_timing).
top_link_slave_0ppm_s3        Frequency lock comes 0.4 ppm from the offset after 112,704 symbols of LISTEN. Cancellation at the end of NEXT is 51.5, 49.9, 53.5 and 52.6 dB, so pair B misses 50 dB by 0.1 dB with a DC estimate of -1.75 LSB held (dc_estimate_spread). TIMING tracks -4.3 to 2.8 ppm, and EQ times out with MSE -3.1, -0.4, -6.5 and -5.6 dB.
top_link_slave_2g5_p100_s4    At 2.5G the slave locks 0.8 ppm from the offset, reaches 55.0 to 56.5 dB at the end of NEXT, tracks 98.1 to 101.2 ppm in TIMING and reaches DATA. Pair A (the timing pair) makes no symbol error at 33.5 dB slicer SNR and pairs B and D none, but pair C makes 5,159 errors at 24.1 dB from the first DATA symbols, and the link falls back to LISTEN after 16,448 symbols of DATA. The cause on pair C is not found. The model SNR reads 24.1 dB on every pair. The canceller sum's estimate_in_time assertion fires once after the rate change, as in top_link_master_2g5_s1.
dc_estimate_spread            Both roles form the DC estimate in AGC on the local echo, whose low frequencies leave a spread of about 1 LSB (up to 1.75 LSB seen), and ECHO and NEXT hold it in the canceller error (about 2 dB at 1.75 LSB). Trimming the estimate on the mean of the cancelled signal in ECHO and NEXT removed the spread in the slave runs but cost top_link_master_5g_s1 1.7 and 2.8 dB on two pairs, so it was not kept (converter note, DC removal).
slave_timing                  Found and fixed in the link: the training detector sat behind the FFE and DFE, where it has no slope; the integrator wound up on the first phase error and the decisions then slipped; TIMING tracked on an equalizer that had just restarted; the 2.5G steps were half size once the code moved to clk_i cycles (timing note). Open: at +100 ppm the loop still slips in LISTEN, because the Mueller-Muller zero of the 100 m pulse lies about 0.2 symbol past its peak and the decisions slip about 0.5 symbol past it. Moving the zero with a share of y(n) a(n) or a weight of 3/4 on the postcursor product biased the loop while the decisions were still wrong, and doubling the detector gain made the 0 and -100 ppm runs fail. In TIMING the frequency wanders by about 4 ppm. Under Verilator only top_link_slave_0ppm_s1 was repeated, before the lock test at the frequency limit: it locks 0.6 ppm from the offset, reaches 52.0, 49.7, 53.6 and 51.5 dB at the end of NEXT (1.75 LSB of DC held on pair B, dc_estimate_spread), tracks -5.7 to 4.3 ppm in TIMING and times out in EQ.
timing_ring_m200ppm_s1        Passes in the simulator but fails under Verilator, whose noise differs: lock rises after 87,040 symbols and falls again before the end of acquisition with the ring gear (18 degrees of phase margin). It failed the same way before the changes to the loop (lock rose after 75,776 symbols and fell).
plant_through_tail            The through responses of the channel files stop at 256 taps (128 at 2.5G) and drop the transformer's slow undershoot, whose sum is -4.3 times the main cursor at 5G. The plant's far-end path therefore passes DC, and the baseline wander of the full response (-18.7 dB of the main cursor at 5G, -20.4 dB at 2.5G) never reaches the design. Fractional sampling phases are the band-limited interpolation of symbol-spaced taps, with no excess bandwidth.
adc_offset                    The ADC model has no offset, so no top-level test checks that DC removal settles before ECHO. With a time constant of 4,096 symbols, the 32 AGC blocks would remove only about 40 % of a real offset.
top_precode_skew_s1           After the precode switch-over with skewed pairs, pair 1 makes symbol errors in DATA on the 10 m channel, where its MSE is limited as in top_link_master_short_s2.
top_retrain_rate_down_s1      The refusal, fallback and retraining at the new rate pass their checks, but the canceller sum's estimate_in_time assertion fires once after the rate change: the first estimate after the restart arrives while its block is being read back.
top_retrain_rate_up_s2        As top_retrain_rate_down_s1, from 2.5G to 5G.
top_thp_commit_race_2g5_s2    The commit checks pass, but at 2.5G the canceller sum's estimate_in_time assertion fires and r_o and eq_o are unknown for some cycles after a pipeline restart.
top_cable_swap_s1             With the reset gears and EQ threshold on the 10 m channel the link does not leave EQ (pair 1 MSE, as top_link_master_short_s2), so the swap is never reached.
synth                         The full design misses 400 MHz in synthesis: worst setup slack -420.7 ps in the snapshot CRC (a 204-bit row in one cycle), and -250 to -290 ps in the transform, filter bank and update multiply stages. Each unit meets timing after layout on its own (make pnr), but no full-chip layout was run.
pnr                           Layout runs unit by unit with port delays in place of the neighbours. The routed netlists are not yet proved equal to the RTL, and the gate-level test from an unknown start has not been run.
error_rotation                The rotation of the DATA-mode canceller error by the FFE phase (design review R11) is not built. The rule is in the coefficient update note.
capture_length                Capture takes one partition per block through one capture stream, so a full 5G capture lasts about 58 blocks instead of the planned 28, with every loop frozen for that time. A second capture stream needs a port between the update and the transform unit.
ffe_main_tap                  The FFE main cursor is at tap 6, which leaves the pair sampled beside a large precursor above the EQ exit threshold at 5G. Tap 10 fixes it in the bench but needs SLICER_LAG and the 5G update timing moved by four symbols.
============================  ==========================================================================
