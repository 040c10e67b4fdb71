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
model_dd_training         Trained on their own PAM2 decisions instead of known levels, with the otherwise passing settings of model_link_wide_input, the model's FFE and DFE fail in DATA on every pair of the 100 m channel at 5G and on pair 1 at 2.5G. The 10 m channel trains.
model_link_specified      With the AGC output in s4.11 (+-16) and FFE taps in s1.14 (+-2), no AGC target both avoids clipping and leaves the FFE enough gain: the 100 m channel fails at 5G and makes symbol errors at 2.5G, and the 10 m channel makes errors at 5G. Pair 1 at 100 m and 5G also needs the FFE main tap beyond 6.
rxeq_ref100m_5g_s4        In blind training on the 100 m channel at 5G every decision of the second half is right, but the hardware MSE over the last 2,048 symbols is 1.5 dB below the reference on pair 3 (2.1 dB for the long-term MSE) and 0.75 dB below it in the mean. The FFE is still converging there, and the reference itself moves by up to 3.2 dB per pair (0.9 dB in the mean) when its LMS start is shifted by a few symbols.
rxeq_short10m_5g_s6       In blind training on the 10 m channel at 5G every decision is right, but the hardware MSE is 0.57 dB below the reference in the mean (limit 0.5 dB). The hardware has been below the reference on all four pairs in every run so far, so part of the difference may be systematic, and its cause is not found.
========================  ==========================================================================
