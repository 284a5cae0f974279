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
       default registers: at 13.9 dB the implied SNR is 0.88 and 0.78 dB
       below the channel on the two subcarriers (``ber_16qam``,
       ``make test-top``). Two attempts have not met the target.
       ``llr_ber`` counts a zero LLR as half an error. It used to decide a
       zero LLR as bit 0, which gave 0.60 and 0.50 dB on the same streams
       and flattered a receiver whose gain sits a little low.
     - The floating-point model alone is 0.50 to 0.61 dB from theory on
       these channels (entry 21). The second attempt, recorded in the
       ``osd_cpr`` unit document (section 4.5), tried the tracker step, a
       smaller side-tap step, the engine's DD step and a tracker centre
       gain adapted against the reference, which removes a gain bias of
       about 0.955. With the zero LLR counted as half an error, the best
       RTL setting was the unbiased gain with ``trk_step`` 9, at 0.70 and
       0.72 dB, and it reached 0.22 dB on the model at P = 8. With the
       16QAM LLR scale of 4.0 the inner-bit LLR is zero for amplitudes of
       241 to 271, about 1.7% of the bits, so meeting the target looks to
       need the unbiased gain together with a larger 16QAM LLR scale or a
       demapper that never rounds to zero. None of the trial changes was
       kept.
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
     - At a DGD of T/2 the timing loop drifts, and two attempts at a fix
       have not met the requirement (entry 30 gives its tests). On the
       floating-point model ``dgd_half`` subcarrier 0 reaches TRACK at
       19,384 symbols in a twelve-superframe run and then collapses, and
       ``rot50k_after_dgd`` enters TRACK at an output SNR of -6.3 dB
       (``test_osd_cases``). On the RTL, ``corner_dgd_half`` decides no
       whole superframe of subcarrier 0. The best figure was reached by a
       study model outside the product, described in the next column:
       ``dgd_half`` subcarrier 0 held at 15.9 to 16.4 dB with no slip.
     - Both principal states always carry equal power, so the summed
       Gardner error has no slope at T/2 for any principal-state angle and
       the loop integrates its pattern noise. The first attempt made the
       tap centroid an input of both loop paths. It does not help: in a
       study on the floating-point model the centroid moved about 0.02 tap
       in 5,000 cycles after a half-sample timing step in TRACK, and the
       right taps at this DGD hold their centroid 0.03 to 0.11 tap off
       zero, so the integral path learned -17 ppm by SYNC at a true 0 ppm.
       The second attempt weighted the Gardner error down or off from SYNC
       on; every variant still collapsed on ``dgd_half`` subcarrier 0.
       With the integrator set to the true offset and the loop frozen the
       case holds 16.0 to 16.9 dB, so the learned frequency is the cause.
       A 2x2 detector, the imaginary part of the determinant of the
       alternating-sign sample covariance, keeps a slope at T/2 for every
       angle and reached the best figure above, but 16QAM at 0 and 22.5
       degrees still failed, its two normalizations failed on different
       cases, it has a false lock one sample off, and it needs about 256
       real multipliers per lane at P = 8. It is not specified.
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
     - The default build is not synthesized end to end, and only
       ``osd_mimo``, ``osd_demap``, ``osd_regs`` and ``osd_ctx`` are timed
       alone. ``make synth`` with the MIMO slice built once was stopped in
       technology mapping after 59 minutes at 12 GB. On a second attempt
       ``make synth-unit UNIT=osd_upd`` and ``UNIT=osd_acq`` were stopped
       in ABC after 77 and 32 minutes with 2.0 M and 0.84 M generic gates
       (implementation document, section 4.1). ``osd_tr`` and ``osd_cpr``
       are not timed.
     - Run time of Yosys on units of this size on a shared machine.
       ``synth-unit`` builds the engine's capture RAM from flops because it
       does not define ``OSD_RAM_MACRO``. The twiddle tables of ``osd_acq``
       were 8,192-bit tables, above the layout flow's limit of 4,096 bits
       for a memory that is not a macro. They are now 2,048-bit quarter
       tables turned by quadrant (``unit-osd_acq`` checks all 256 indices),
       and no layout of ``osd_acq`` has been run.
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
       tap it was 0.47 dB. The model's default ``ft_gain`` is 2^-7, which
       does not match the register's reset value of 10.
     - The side taps add adaptation noise on a channel without DGD, and the
       centre diagonal settles at a gain of about 0.955 (entry 3). The
       ``ft_gain`` default was seen in a study and not changed, because the
       fixed-point penalty tests compare against this model.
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
       they fall to 44, 34 and 18 degrees, and the taps respond far more
       slowly than that.
     - A half-sample timing step on ``awgn_qpsk`` moved the centroid less
       than 0.01 tap in 1,000 cycles in CMA and about 0.02 tap in 5,000
       cycles in TRACK on the floating-point model (a study outside CI).
       The margins at the measured response were not computed. A response
       this slow is also why the centroid cannot teach the loop a clock
       offset (entry 6).
   * - 25
     - The cover point of an elastic-buffer error on context 0 at the top
       level is not hit (``make coverage``).
     - No top-level case over- or underflows the elastic buffer.
       ``unit-osd_tr`` covers it alone.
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
     - CI takes about 85 minutes on two cores and about 45 minutes on six,
       against the aim of half an hour on eight. It fits the limit of 120
       minutes with about 35 minutes to spare on two cores (README,
       section 4.2).
     - Compilation is most of the time: the default top-level build alone
       takes about 18 minutes of one core, the other top-level builds 5 to
       9 minutes each, and the mutant rows a unit build each. Two attempts
       have cut it: the slow-path files are compiled unoptimized, builds
       and tests share one pool of job tokens, the equivalence proofs left
       CI, and one sweep build moved to ``make test-sweep``. Compiling the
       top-level builds at ``-O0`` was tried on the reduced build: it
       halved the build but made the runs ten times slower.
   * - 30
     - The requirement of a residual DGD of half a symbol at 100 ppm is
       missed. Its tests put both principal states at 0, 22.5 and 45
       degrees, the offset at +100 and -100 ppm, and QPSK at 14 dB and
       16QAM at 18 dB on one subcarrier each. Each must reach TRACK within
       32,768 symbols alone and then hold frame lock for eight
       superframes. None of the twelve cases passes on the floating-point
       model (``test_osd_dgd_matrix.py``, outside CI, and
       ``test_dgd_half_holds`` of ``make test-py``). On the RTL one of the
       six lone acquisitions meets the target, and no subcarrier holds
       eight superframes (``dgd_half_psp0``, ``dgd_half_psp22``,
       ``dgd_half_psp45`` and ``acq_dgd_*``, ``make test-top``).
     - The timing loop at a DGD of T/2 (entry 6). The QPSK cases that reach
       TRACK lock late or lose lock through pilot slips and header misses.
       No 16QAM case reaches TRACK on the model, where every attempt ends
       in BACKOFF because the frequency estimate is rejected in FOE or the
       header search finds no header in SYNC.
       No change of the timing loop that meets the targets has been
       specified. The top-level tests also stop early on a mismatch of
       the chained model, whose ``osd_ctx`` does not turn the header
       search's row shift into ``cmd.shift_row`` as its unit document asks
       (entry 16). The RTL figures above were taken with the chained model
       off and that field left out of the probe comparison.
