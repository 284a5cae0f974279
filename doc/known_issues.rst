==================
osd known issues
==================

1 List
======

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by tests, probes or reasoning. Each entry gives
the reason as far as it is known. A test on this list runs in CI, or in
the make target named with it, and its failure is reported without failing
the run. The numbers are kept when an entry is resolved, so a gap in the
numbering is a resolved entry.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 5 35 60

   * - No.
     - Issue
     - Reason or state
   * - 1
     - The impaired and corner cases run at the top level only at the
       reduced build (two subcarriers, P = 4, 7 taps) and on ten
       superframes, so a test scores at most six superframes in TRACK.
       Acquisition times are not measured on these cases.
     - Run time. The floating-point receiver takes about 70 s of one core
       per test.
   * - 2
     - The fixed-point penalty misses 0.3 dB on ``full_mix_b``: subcarrier
       0 by 0.44 dB mean and 0.62 dB worst, subcarrier 1 by 3.09 dB mean
       and 6.52 dB worst (``fxp_full_mix_b``). The RTL does not reach TRACK
       on ``rot50k_after_dgd`` and ``rot50k_before_dgd``, which the model
       holds, and neither receiver holds ``full_mix`` subcarrier 0
       (``fxp_rot50k_after_dgd``, ``fxp_rot50k_before_dgd``,
       ``fxp_full_mix``, all ``make test-top``). These cases combine a DGD
       near half a symbol with a rotation or a sampling offset.
     - The timing loop at a DGD of T/2 (entry 6) and the crosstalk after
       the DGD (entry 7) are the likely causes. Not analysed further.
   * - 3
     - 16QAM BER misses 0.5 dB of theory at 1e-2 on the RTL with the
       default registers: at 13.9 dB the BER is 1.4e-2 on both
       subcarriers, an implied SNR 0.5 to 0.6 dB below the channel
       (``ber_16qam``, ``make test-top``).
     - The floating-point model alone is 0.53 dB from theory with the
       three-tap tracker (entry 21), so the fixed-point loss is small but
       no margin is left.
   * - 4
     - On the floating-point model CMA settles after about 976 updates,
       against the allowance of 800 (``test_allowances_at_14db``).
     - Settle threshold and step not yet tuned together.
   * - 5
     - The tracking penalty at 50 krad/s is 0.47 dB on the floating-point
       model with the three-tap tracker at P = 8 and 11 taps
       (``test_tracking_penalty_50krad``, ``make test-py``), against 0.61 dB
       with one tap.
     - The tracker removes only part of the engine's lag. The
       off-diagonal terms of the tracker reach about 0.26 at 50 krad/s,
       which is the engine's lag.
   * - 6
     - At a DGD of T/2 the timing loop drifts. On the floating-point model
       ``dgd_half`` stays in SYNC for four superframes and
       ``rot50k_after_dgd`` enters TRACK at an output SNR of -6.3 dB
       (``test_osd_cases``). On the RTL, ``corner_dgd_half`` decides no
       whole superframe of subcarrier 0.
     - The Gardner error averages to zero at T/2 for any principal-state
       angle, but its pattern noise does not, and both loop paths
       integrate that noise. On ``dgd_half`` at 0 ppm the model's
       integrator wanders to -7 ppm while the tap centroid stays within
       0.03 sample, so the centroid term added to the loop has nothing to
       act on there. With the whole loop held the case enters TRACK at
       16.5 dB.
   * - 7
     - A polarization rotation of 50 krad/s after a DGD of T/2 costs
       1.82 dB on the floating-point model with the three-tap tracker and
       the timing loop held, against 13.4 dB with one tap. Before the DGD
       it costs 0.28 dB (``dv/model/osd_trk_study.py --hold``, outside CI).
     - A symbol-spaced filter cannot make a half-symbol delay near the
       band edge, so the side taps cancel only part of the crosstalk. Five
       taps gain 0.8 dB more at 20 dB but need one more beat of lookahead
       at every P.
   * - 8
     - The chained model of the scoreboard is compared with the LLR and
       status streams only. APB read data, PSLVERR and ``irq`` are not
       compared with it, and it has no interrupt causes.
     - The model of ``osd_regs`` covers what the streams depend on (active
       sets, copies, soft reset, slot table). Reads, PSLVERR and the
       interrupts are checked against the C header and fixed values by
       ``unit-osd_regs`` and the top-level register tests.
   * - 9
     - The reference classes of the unit testbenches were written by the
       designer of each unit.
     - They are independent of the RTL only through the unit document. The
       C++ models of every unit, ``osd_regs`` included, are independent.
   * - 15
     - The default build is not synthesized end to end. ``make synth``
       with the MIMO slice built once passed elaboration and coarse
       synthesis and was stopped in technology mapping after 59 minutes at
       12 GB. ``osd_tr``, ``osd_cpr``, ``osd_upd`` and ``osd_acq`` are not
       timed alone.
     - Other repeated modules are still built once per instance. ``osd_mimo``
       alone meets 400 MHz at the slow corner with +287 ps
       (``make synth-unit UNIT=osd_mimo``).
   * - 16
     - On the impaired cases the RTL and the ``osd_ctx`` model were seen to
       disagree on a row shift (``cmd.shift_row``) in SYNC, and
       ``corner_pol_singular`` decides no whole superframe on either
       subcarrier.
     - The row shift was seen against the models before the chained model
       was merged, and is not analysed on the merged design. The
       singularity case is not analysed.
   * - 18
     - The Rs/4 retry at the spectrum edge runs in ``corner_edge_rs8``,
       where subcarrier 0 at +Rs/8 misses one header search and then locks
       with no bit errors, but the test does not read the NCO word to
       confirm the move.
     - The status record does not carry the NCO word.
   * - 21
     - With the three-tap tracker the floating-point model's 16QAM BER at
       13.9 dB implies an SNR 0.53 dB below the channel, against 0.5 dB
       (``test_16qam_ber_1e2_within_half_db``, expected to fail). With one
       tap it was 0.47 dB.
     - The side taps add adaptation noise on a channel without DGD.
   * - 22
     - The four-at-once target is held on the default build for one
       channel realization only (``acq_four_full``). The three
       realizations of ``acq_four`` run with P = 2, which gets more engine
       rounds per symbol than P = 8.
     - More default-build seeds were left out to keep CI time down.
   * - 24
     - The phase margins of the timing loop's centroid path (71, 74 and 68
       degrees at the tracking and acquiring report rates) assume taps that
       follow a timing change at once. With a tap response of 1,024 cycles
       they fall to 44, 34 and 18 degrees.
     - The tap response time is an estimate from reasoning, not a
       measurement. The ``osd_tr`` unit document gives slower gains as the
       alternative.
   * - 25
     - Two cover points of the plan are not hit: a singularity found and
       an elastic-buffer error, each on context 0 at the top level
       (``make coverage``).
     - The singularity case stops early (entry 16), and no case over- or
       underflows the elastic buffer. ``unit-osd_acq`` and ``unit-osd_tr``
       cover each one alone.
   * - 26
     - ``trk_step`` below 7 makes the QPSK tracker loop oscillate.
     - The tracker update lands about 31 beats after its symbols at P = 8,
       which bounds the step. The register accepts smaller values.
   * - 27
     - ``lol_irq`` reaches a saturated ``lol_count`` by a force on the
       ``osd_ctx`` counter output, not by 65,535 losses of lock, and the
       isolation proof of ``osd_ctx`` leaves the new loss-of-lock event
       unconnected.
     - Run time of the test, and the proof harness was not extended.
   * - 28
     - The register-file macros behind ``osd_ram_1r1w`` are assumed to have
       active-high write, read and mask enables, and the platform's
       simulation models do not match their 1R1W pins, so a gate-level
       simulation with macros needs a model of our own.
     - The flow's library files do not state the polarity. No layout with
       macros has been run.
   * - 29
     - CI takes about 77 minutes on six cores, against the aim of half an
       hour on eight, and its time on two cores is not measured, so a
       landing from a two-core machine may not fit the CI time limit.
     - Compilation of the top-level builds is most of the time. The
       slow-path files of those builds are now compiled unoptimized, which
       halved the reduced build, but no whole run has been timed since.

