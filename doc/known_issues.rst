Known issues
============

Every test or target below is run, and its failure is reported without failing ``make test``.
Each line leaves the list once its cause is fixed.

========================  ==========================================================================
Test or target            Reason
========================  ==========================================================================
coverage                  The target is not available yet.
formal                    The target is not available yet.
mutants                   The target is not available yet.
model                     The target is not available yet.
model_dd_training         Trained on its own decisions with the specified equalizer start-up and gears, the model leaves pair 1 of the 100 m channel at 5G (the pair with the 0.5 precursor) at 24.3 dB with 1,639 symbol errors in 8,192 in DATA. Its FFE has not converged at the end of EQ. The 2.5G and 10 m channels pass.
model_link_specified      With the specified formats and gears, trained on known levels, pair 1 of the 100 m channel at 5G ends at 24.8 dB with 968 symbol errors in 8,192 in DATA, and at 24.2 dB with the input range widened. Its FFE converges too slowly in EQ. The 2.5G and 10 m channels pass.
rxeq_ref100m_5g_s4        In blind training on the 100 m channel at 5G every decision of the second half is right, but the hardware MSE over the last 2,048 symbols is 1.5 dB below the reference on pair 3 (2.1 dB for the long-term MSE) and 0.75 dB below it in the mean. The FFE is still converging there, and the reference itself moves by up to 3.2 dB per pair (0.9 dB in the mean) when its LMS start is shifted by a few symbols.
rxeq_short10m_5g_s6       In blind training on the 10 m channel at 5G every decision is right, but the hardware MSE is 0.57 dB below the reference in the mean (limit 0.5 dB). The hardware has been below the reference on all four pairs in every run so far, so part of the difference may be systematic, and its cause is not found.
========================  ==========================================================================
