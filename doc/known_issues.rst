==================
osd known issues
==================

1 List
======

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by tests, probes or reasoning. Each entry gives
the reason as far as it is known. A test on this list runs in CI and its
failure is reported without failing the run.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 5 35 60

   * - No.
     - Issue
     - Reason or state
   * - 1
     - The impaired and corner cases run at the top level only at the
       reduced build (two subcarriers, P = 4, 7 taps) and on ten
       superframes, so a test scores at most six superframes in TRACK, and
       the third and fourth subcarriers of ``full_mix`` run as
       ``full_mix_b``. Acquisition times are not measured on these cases.
     - Run time. The floating-point receiver takes about 70 s of one core
       per test.
   * - 2
     - The fixed-point penalty misses 0.3 dB on ``full_mix_b`` subcarrier 0
       (16QAM, 20 dB, DGD of 0.4 symbol, rotation of 50 krad/s after the
       DGD, 30 ppm): 1.71 dB on average and 2.24 dB at worst, growing from
       one superframe to the next (``fxp_full_mix_b``). On
       ``rot50k_after_dgd`` the QPSK subcarrier misses by 3.8 dB on average
       (``fxp_rot50k_after_dgd``). Both were measured with the one-tap RTL
       against the three-tap model. Against the one-tap model the misses
       were 0.99 dB and 3.1 dB.
     - The RTL SNR falls from 16.0 to 13.8 dB over five superframes. Not
       analysed further. The dispersive crosstalk of entry 7 and the timing
       loop of entry 6 are the likely causes.
   * - 3
     - 16QAM BER misses 0.5 dB of theory at 1e-2 on the RTL: at 13.9 dB the
       BER is 4.5e-2 against 1.0e-2, an implied SNR 3.1 dB below the channel
       (``ber_16qam``). At the default LLR scale of 1.0 about 11% of the
       16QAM LLRs are zero, and the hard decision of a zero LLR is 0.
     - On the floating-point model the penalty is 0.53 dB with the
       three-tap tracker (entry 20), so no margin is left for the
       fixed-point loss. The default LLR scale suits QPSK, and 16QAM needs a
       larger one programmed by software.
   * - 4
     - On the floating-point model CMA settles after about 976 updates,
       against the allowance of 800 (``test_allowances_at_14db``).
     - Settle threshold and step not yet tuned together.
   * - 5
     - The tracking penalty at 50 krad/s is 0.47 dB on the floating-point
       model with the three-tap tracker at P = 8 and 11 taps
       (``test_tracking_penalty_50krad``), against 0.61 dB with one tap. At
       the reduced build it is 0.62 dB on the one-tap RTL and 0.41 dB on the
       three-tap model (``fxp_rot50k_pair``).
     - The tracker removes only part of the engine's lag.
   * - 6
     - At DGD of T/2 the timing loop drifts. On the floating-point model,
       with the centroid in both loop paths and the three-tap tracker,
       ``dgd_half`` stays in SYNC for four superframes and
       ``rot50k_after_dgd`` enters TRACK at an output SNR of -6.3 dB
       (``test_osd_cases``). The static DGD channel of
       ``dv/model/osd_trk_study.py`` gives 12.0 dB at 18 dB with the loop
       running and 16.8 dB with it held. On the RTL (``corner_dgd_half``)
       subcarrier 0 enters TRACK and then decides its bits with a BER of
       0.27 to 0.5 while slips are corrected in every superframe, and
       subcarrier 1 loses its lock. The RTL does not reach TRACK on
       ``rot50k_before_dgd`` or on ``full_mix_b`` subcarrier 1, which the
       model holds, and neither receiver does on ``full_mix`` subcarrier 0.
     - The Gardner error summed over both polarizations vanishes at T/2 for
       any principal-state angle, but its pattern noise does not. Both
       Gardner paths integrate that noise without a restoring force, so on
       ``dgd_half`` at 0 ppm the model's loop integrator wanders to -7 ppm
       and the SNR of the decision-directed equalizer falls from 12 to 9 dB
       in SYNC while the centroid stays within 0.03 sample. With the whole
       loop held the case enters TRACK at 16.5 dB. With the Gardner paths
       off and the centroid alone, the centroid stays between +0.02 and
       +0.13 sample, the integrator drifts to -5.7 ppm in 4,000 cycles and
       SYNC is reached only after 3,100 cycles, so the centroid loop alone
       is too slow to hold the timing during acquisition. The RTL runs
       measured the timing loop without the centroid in its integral path.
   * - 7
     - A polarization rotation of 50 krad/s after a DGD of T/2 costs 1.82 dB
       on the floating-point model with the three-tap tracker and the timing
       loop held, and 13.4 dB with one tap. Before the DGD it costs 0.28 dB,
       and without DGD 0.48 dB (``osd_trk_study.py --hold``).
     - The side taps cancel only part of the crosstalk seen through the
       half-symbol delay. The RTL with three taps is not measured here.
   * - 8
     - The chained lane model of the scoreboard is not built.
     - Every unit is checked by its own probe in every cycle, and the
       streams against the ``osd_demap`` model. ``osd_regs`` has no C++
       model and is checked against the C header by its testbench.
   * - 9
     - The unit reference classes of the unit testbenches were written by
       the designer of each unit.
     - They are independent of the RTL only through the unit document. The
       C++ models of every unit but ``osd_regs`` are independent.
   * - 10
     - The engine's capture buffer holds about 79 kbit of flops at the
       default build.
     - Each window waits about 34 cycles for its reference. A RAM behind a
       wrapper would be smaller.
   * - 11
     - The header search threshold is a constant (48 of 64), not a
       register.
     -
   * - 12
     - The loss-of-lock interrupt is raised from the counter, so no more are
       raised once it saturates.
     -
   * - 13
     - The corner case of one subcarrier changing modulation while a
       second resets and two track is not built.
     -
   * - 14
     - Coverage (``make coverage``) is not built.
     -
   * - 15
     - The default build is not synthesized and timed end to end, and
       ``osd_tr``, ``osd_mimo``, ``osd_cpr``, ``osd_upd`` and ``osd_acq``
       are not timed alone.
     - Synthesis of ``osd_mimo`` at the default size reached 1.4 million
       generic cells and did not finish on the flow machine.
   * - 16
     - In SYNC the RTL issues a row shift (``cmd.shift_row``) that the
       ``osd_ctx`` model does not expect, so the model check stops the
       test (``fxp_full_mix_b``, ``corner_pol_singular``,
       ``fxp_rot50k_after_dgd``).
     - Seen since the row-shift path runs at the top level. Not analysed.
       The specification decides which side is fixed.
   * - 17
     - The ``isolation`` test runs for one context position and one
       disturbance of the others.
     - The sweep over positions and behaviours is not built.
   * - 18
     - The row-shift path runs at the top level only on the impaired cases,
       where it disagrees with the model (entry 16). The Rs/4 retry runs in
       ``corner_edge_rs8``, where subcarrier 0 at +Rs/8 misses one header
       search and then locks, but the test does not read the NCO word to
       confirm the move.
     - The status record does not carry the NCO word.
   * - 19
     - After a loss of lock by the input watchdog and a return to TRACK at
       the opposite carrier offset, the LLR stream of the context is one
       beat ahead of the ``osd_demap`` model, and the run stops on too many
       errors (``corner_relock_sign``, subcarrier 1). Subcarrier 0 is still
       in SYNC when the run stops.
     - Not analysed. The specification decides which side is fixed.
   * - 20
     - With the three-tap tracker the floating-point model's 16QAM BER at
       13.9 dB implies an SNR 0.53 dB below the channel, against 0.5 dB
       (``test_16qam_ber_1e2_within_half_db``, expected to fail). With one
       tap it was 0.47 dB.
     - The side taps add adaptation noise on a channel without DGD. Behind a
       DGD of T/2 the timing drift of entry 6 still dominates. With the
       timing loop held, ``dv/model/osd_trk_study.py --hold`` gives the
       tracker alone.
