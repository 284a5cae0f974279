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
     - The fixed-point penalty misses 0.3 dB on three cases that put a
       rotation or a sampling offset next to a DGD near half a symbol:
       ``corner_dgd_half`` subcarrier 1 by 0.41 dB mean and 0.86 dB worst,
       ``fxp_rot50k_after_dgd`` by 1.25 and 0.56 dB mean, and
       ``fxp_rot50k_before_dgd`` subcarrier 1 by 4.31 dB mean, where the RTL
       reaches TRACK two superframes after the model (all ``make
       test-top``). ``full_mix`` and ``full_mix_b`` now pass. On
       ``fxp_full_mix_b`` subcarrier 0 the RTL is 1.0 dB better than the
       model, which reaches TRACK later on that case.
     - Not analysed further. The rotation after the DGD (entry 7) and the
       late lock of ``rot50k_before_dgd`` subcarrier 1 are the likely
       causes.
   * - 3
     - 16QAM BER misses 0.5 dB of theory at 1e-2 on two of eight RTL
       subcarriers with the gain-referenced levels, the LLR rounding rule
       and the reset steps: at 13.9 dB the implied SNR is 0.47 and 0.49 dB
       below the channel on ``ber_16qam`` (met), 0.37 and 0.54 dB on
       ``ber_16qam_r1`` and 0.46, 0.74, 0.47 and 0.47 dB on the default
       build (``ber_16qam_full``), all ``make test-top``. The
       floating-point receiver is at 0.44 dB (``make test-py``). Three
       design attempts have been made.
     - Most of the excess comes in bursts of 70 to 100 symbols on one
       polarization from quarter-turn slips of the phase search, which the
       pilots correct after ``slip_pilots`` pilots (``osd_demap`` unit
       document, section 4.4). With the 16QAM CMA step one smaller
       (``STEPS_16QAM`` 0x09070006) the reduced-build cases gave 0.36 to
       0.49 dB on the former timing detector, but that step needs more
       than the CMA allowance of 800 updates on the model.
   * - 5
     - The tracking penalty at 50 krad/s is 0.47 dB on the floating-point
       model with the three-tap tracker at P = 8 and 11 taps
       (``test_tracking_penalty_50krad``, ``make test-py``), against 0.61 dB
       with one tap.
     - The tracker removes only part of the engine's lag. The
       off-diagonal terms of the tracker reach about 0.26 at 50 krad/s,
       which is the engine's lag.
   * - 6
     - At a DGD of T/2 the floating-point model with the clock-tone
       detector reaches TRACK on ``dgd_half`` and ``rot50k_after_dgd``
       subcarrier 0 (16QAM) but tracks 2.7 and 2.2 dB below the channel
       SNR, against the 16.5 dB of ``test_case_acquires_and_holds``
       (``make test-py``, expected to fail).
     - The equalizer's residual at this DGD with a 16QAM phase search.
       Not analysed further.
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
       runs the units as separate jobs with their repeated modules mapped
       once, and ``osd_mimo``, ``osd_demap``, ``osd_upd``, ``osd_ctx`` and
       ``osd_regs`` are timed alone with no failing register-to-register
       path (``osd_upd`` tightest at +83 ps). ``osd_tr`` with the
       clock-tone detector, ``osd_cpr`` and ``osd_acq`` have no netlist,
       and the top is not timed from the units' timing models
       (implementation document, sections 4 and 6).
     - Run time. ``osd_cpr`` was stopped after 94 minutes in ABC, the
       former ``osd_tr`` after 69 minutes, and ``osd_acq`` holds about as
       much logic as ``osd_upd``, which took 64 minutes. The timing model
       of ``osd_upd`` needs more than 6 GB in OpenSTA.
   * - 18
     - The Rs/4 retry at the spectrum edge runs in ``corner_edge_rs8``,
       where subcarrier 0 at +Rs/8 misses one header search and then locks
       with no bit errors, but the test does not read the NCO word to
       confirm the move.
     - The status record does not carry the NCO word.
   * - 22
     - The four-at-once target is held on the default build for two
       channel realizations (``acq_four_full``, and ``acq_four_dgd_full``
       with one subcarrier at a DGD of T/2). The three realizations of
       ``acq_four`` run with P = 2, which gets more engine rounds per
       symbol than P = 8.
     - More default-build seeds were left out to keep CI time down.
   * - 24
     - The phase margins of the clock-tone loop at the default gains are
       47 to 66 degrees with the window and the loop latency
       (``osd_tr`` unit document, section 11). The margins of the centroid
       path (71, 74 and 68 degrees) still assume taps that follow a timing
       change at once, and fall to 44, 34 and 18 degrees with a tap
       response of 1,024 cycles.
     - The taps respond far more slowly than that (less than 0.01 tap in
       1,000 cycles in CMA on the floating-point model). The centroid term
       now counts only the part off the nearest whole tap and is a slow
       correction behind the detector. The margins at the measured
       response were not computed.
   * - 26
     - ``trk_step`` below 7 makes the QPSK tracker loop oscillate.
     - The tracker update lands about 31 beats after its symbols at P = 8,
       which bounds the step. The register accepts smaller values.
   * - 27
     - ``lol_irq`` reaches a saturated ``lol_count`` by a force on the
       ``osd_ctx`` counter output, not by 65,535 losses of lock, and the
       isolation proof of ``osd_ctx`` leaves the loss-of-lock event
       unconnected.
     - The counter is a fixed 16-bit saturating counter with no register
       limit (``osd_ctx`` unit document, section 4.8), and a loss is
       counted only in TRACK, so saturating it takes 65,535 acquisitions.
       The proof harness was not extended.
   * - 28
     - The register-file macros behind ``osd_ram_1r1w`` are taken to have
       active-high write, read and mask enables, and no layout with macros
       has been run.
     - Their Liberty views name the write power states for a high write
       enable, and no pin has an active-low name, but the files do not
       state the polarity. The models of ``dv/macro`` follow that reading
       and are checked through the wrapper by ``unit-osd_ram_1r1w``.
   * - 29
     - CI took 37 minutes on eight cores in this landing's run, with
       183 minutes of CPU time, and was not timed on two cores. Estimated
       from the CPU time, a two-core run takes about 95 to 100 minutes,
       within the limit of 120 minutes but above the aim of half an hour on
       eight cores (README, section 4.2).
     - Compilation is most of the time, and this landing added the
       clock-tone detector to every lane build, two mutant rows and about
       twenty top-level tests. The earlier cuts still hold: the slow-path
       files are compiled unoptimized, builds and tests share one pool of
       job tokens, the equivalence proofs run outside CI and one sweep
       build runs in ``make test-sweep``.
   * - 30
     - The requirement of a residual DGD of half a symbol at 100 ppm is
       met on every case of its matrix but one. On the RTL, 11 of the 12
       lone acquisitions reach TRACK within 32,768 symbols (14,188 to
       29,164), and ``acq_dgd_psp22_c1`` (16QAM, -100 ppm, 22.5 degrees)
       takes 52,404 after one failed attempt (``make test-top``). On the
       floating-point model 11 of the 12 cases pass and ``dgd_half_psp22``
       subcarrier 3 ends in BACKOFF (``test_osd_dgd_matrix.py``, outside
       CI). Every one of the 12 cases holds frame lock for eight
       superframes or more on the RTL (``dgd_half_psp*``, ``make
       test-top``, and ``dgd_half_psp*_b``, ``make test-dgd``).
     - The row shift always delays the earlier row, so a later row can end
       two taps from the edge of the span, and ``dgd_half_psp22``
       subcarrier 3 is sensitive to the loop gains in SYNC. Not analysed
       further.
   * - 31
     - The determinant threshold of the timing detector does not separate
       noise windows from signal windows at 256 symbols: the median of the
       larger part of the determinant over the squared energy is about
       2^-11 on a DGD of T/2 and 2^-10.5 on white noise.
     - Measured on stimulus samples by a study script, not a make target.
       A leaf on noise beats is held by the integrator clamp at 152.6 ppm
       and the restart from the last TRACK value (``dark_return``), not by
       the threshold.
   * - 32
     - The floating-point model settles CMA after 128 updates below the
       threshold, while ``CMA_UPDATES`` resets to 800 in the RTL.
     - With 800 the model reached TRACK too late for three six-superframe
       cases of ``test_osd_cases`` (``edge_rs8`` and ``pol_singular``).
       The fixed-point penalty cases compare superframes in TRACK on both
       receivers, so the difference moves only their first superframe.
   * - 33
     - Layout (``make pnr``, one subcarrier, P = 2, 7 taps) has met every
       goal on ``osd_regs`` and ``osd_ctx`` only. ``osd_demap`` (30,968
       cells) was stopped in detailed routing, and ``osd_tr_interp``,
       ``osd_mimo``, ``osd_tr``, ``osd_upd``, ``osd_acq`` and ``osd_cpr``
       have not been laid out (implementation document, section 9).
     - Run time. One ``osd_mimo_slice`` alone is 44,555 cells at this size,
       above what routes in one run's memory limit of 7 GB.
   * - 34
     - Hold repair adds about a third more cells to each laid-out piece
       (1,119 buffers in ``osd_ctx``, 1,039 in ``osd_regs``, 5,373 in
       ``osd_demap`` before routing).
     - The 50 ps hold uncertainty, and minimum input delays that do not
       include the clock latency of the neighbouring unit, since ports are
       timed against the ideal clock.
   * - 35
     - No top-level test has been run on a synthesized netlist, and the
       reset check from X in Icarus (``make pnr-gl-reset``) has run on the
       routed ``osd_regs`` only, where every control output is known after
       reset.
     - ``osd_top`` has not been synthesized at the layout size, and the
       model probes of ``tb_osd`` read RTL internals, so the testbench needs
       a netlist mode without them.
   * - 36
     - Against the figures of the previous landing, four at once at
       P = 2 now takes up to 26,280 symbols (``acq_four``, was 25,524), and
       the worst fixed-point penalty of ``fxp_dgd_quarter`` is 0.29 dB on
       subcarrier 1 (was 0.13 dB on every such case). Both are within
       their targets.
     - The clock-tone detector changes the timing of every lock. Not
       analysed further.
   * - 37
     - Fifteen RTL modules have no assertion at their end: the pipelined
       arithmetic of ``osd_acq`` (``osd_acq_cmul``, ``osd_acq_corr``,
       ``osd_acq_fft``, ``osd_acq_quad``, ``osd_acq_sdf``), of ``osd_cpr``
       (``osd_cpr_metric``, ``osd_cpr_track``) and of ``osd_upd``
       (``osd_upd_cmd``, ``osd_upd_err``, ``osd_upd_grad``,
       ``osd_upd_lane``, ``osd_upd_out``, ``osd_upd_post``,
       ``osd_upd_rot``, ``osd_upd_sum``). ``osd_lane`` and
       ``osd_rst_sync`` are structural and have none either.
     - Their parents check the handshakes and invariants around them, and
       the C++ models compare their results every cycle. The local
       assertions were not written.
