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
     - The fixed-point penalty misses 0.3 dB on the cases that put a
       rotation after a DGD near half a symbol, and on
       ``corner_dgd_half``: ``corner_dgd_half`` by 0.38 and 0.36 dB mean
       (0.50 and 0.77 dB worst), ``fxp_rot50k_after_dgd`` by 1.11 and 0.54
       dB mean, and ``fxp_rot50k_after_16qam_full`` (default build, 16QAM)
       by 1.26 and 2.57 dB mean on two subcarriers, where the RTL reaches
       TRACK two to four superframes after the model on every subcarrier
       (all ``make test-top``). ``fxp_rot50k_before_dgd`` now passes (0.12
       and 0.09 dB mean). On ``fxp_full_mix_b`` subcarrier 0 the RTL is
       1.0 dB better than the model, which reaches TRACK later on that
       case.
     - The rotation after the DGD is entry 7. On ``corner_dgd_half`` the
       floating-point receiver now restarts CMA on the other sample parity
       (entry 6) and the RTL does not. The model settles CMA after 128
       updates against the 800 of the register reset (entry 32), and on
       ``rot50k_before_dgd`` subcarrier 1 the RTL's header search found
       the Y header one symbol early before the row-shift change, cause
       not found.
   * - 3
     - 16QAM BER at 1e-2 misses 0.5 dB of theory on the default build by a
       hundredth: with the look-ahead slip repair ``ber_16qam_full`` is at
       0.41, 0.51, 0.42 and 0.43 dB and ``ber_16qam_b_full`` at 0.51,
       0.35, 0.50 and 0.50 dB, where subcarrier 2 also shows an unrepaired
       burst of 52 symbols (``make test-top``). On the reduced build
       ``ber_16qam`` (0.40 and 0.35 dB), ``ber_16qam_r1`` (0.39 and 0.43
       dB) and ``ber_16qam_b`` (0.44 and 0.31 dB) meet it. The
       floating-point receiver is at 0.37 to 0.43 dB on the default-build
       samples (``make study-slips``).
     - Slips corrected by the counted rule are not repaired (entry 39),
       and the RTL slips more often than the floating-point receiver
       (entry 40). Four design attempts have been made, the last the slip
       repair.
   * - 5
     - The tracking penalty at 50 krad/s is 0.47 dB on the floating-point
       model with the three-tap tracker at P = 8 and 11 taps
       (``test_tracking_penalty_50krad``, ``make test-py``), against 0.61 dB
       with one tap.
     - The tracker removes only part of the engine's lag. The
       off-diagonal terms of the tracker reach about 0.26 at 50 krad/s,
       which is the engine's lag.
   * - 6
     - At a DGD of exactly T/2 the in-phase clock tone averages to zero,
       so the sample parity of the initial spike is decided by noise, and
       on the wrong parity 16QAM loses 1.2 dB against the same case at DGD
       0 (``make study-dgd``). The floating-point receiver now restarts
       CMA once on the other parity when a row's largest tap holds less
       than 3/4 of its energy halfway to the settle count, and
       ``dgd_half`` subcarrier 0 is then 0.17 dB below its case at DGD 0
       (17.19 dB at an 18 dB channel, ``make test-py``). The RTL does not
       have the check. QPSK on ``dgd_half`` does not reach TRACK within
       four superframes on the floating-point receiver
       (``make study-dgd``).
     - The check was found on the floating-point model. Its RTL form (a
       spread flag in the post-slot report of ``osd_upd``, a restart on
       the other parity ordered by ``osd_ctx``) has not been specified,
       reviewed or built. The check does not catch the wrong parity at 0
       and 22.5 degrees, where the rows end one symbol apart.
   * - 7
     - A polarization rotation of 50 krad/s after a DGD of T/2 is not
       followed. The input rotator of ``osd_mimo`` is built in the RTL and
       both models, with step and leak from ``CTX_ROT``, but at its
       specified error (taken before the tracker) the best setting that
       costs no static case (step 2^-7, leak 2^-8) leaves 1.48 dB (QPSK)
       and 1.74 dB (16QAM) at 20 dB, against 2.22 and 2.29 dB without it,
       and 0.34 and 0.32 dB with the rotation before the DGD (``make
       study-rot``). The register reset leaves the rotator off.
     - With the error taken before the tracker, a larger step pulls the
       tracker's own correction into the input (step 2^-5 leaves 0.25 dB
       after the DGD but costs 1.45 dB before it). The error taken after
       the tracker gives 1.06 dB at 20 dB with no loss before the DGD on
       the floating-point model, and the five-tap tracker was not tried.
       Both need a change of the specification.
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
     - The default build is synthesized unit by unit and timed as a whole
       from the units' timing models, on the tree before this revision's
       RTL changes (input rotator, slip repair, window RAM, row shift,
       three-product derotator), which are not synthesized at the default
       size. No unit has a failing register-to-register path at 2,500 ps
       (``osd_upd`` tightest at +88.1 ps). At the top every path meets
       with +333.3 ps except those from the reset synchronizer, whose
       unbuffered output drives about 869,000 reset pins and reaches
       PREADY, PSLVERR and PRDATA 203 ns late (``make synth``,
       implementation document, section 6).
     - Before placement the reset net has no buffer tree, so its delay is
       not meaningful, but PREADY and the read path of ``osd_regs`` hang
       on that net, which a copy of the synchronizer's last stage for
       ``osd_regs`` would avoid. Not changed in this revision. ``osd_cpr``
       is mapped with the one-pass ABC script after the speed script did
       not finish twice. Two attempts have been made.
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
       47 to 66 degrees with the window and the loop latency (``osd_tr``
       unit document, section 11). The centroid path is not a stable loop
       on its own: with the measured tap response (the centroid moved at
       most 0.021 tap in 35,584 cycles after a quarter-sample timing step
       in TRACK, so at least 430,000 cycles) its margins are -65, -59 and
       -51 degrees (-57, -51 and -42 with ``cent_kp`` 5 and ``cent_ki``
       11).
     - Measured on one case (``dgd_half_psp0`` subcarrier 0, TRACK) with
       ``dv/unit/osd_upd/tap_response.py``, which is not a make target.
       The detector carries the timing and the centroid term is a slow
       correction behind it. The response in CMA was not measured.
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
     - CI took 34 min 42 s on eight cores in this revision's first run on
       a fresh clone with an empty home folder (cold compiler cache), with
       152 minutes of CPU time, while synthesis and layout jobs shared the
       machine. It was not timed on two cores. Estimated from the CPU
       time, a two-core run takes about 80 to 90 minutes, within the limit
       of 120 minutes, but CI does not meet its aim of half an hour on
       eight cores.
     - Compilation is most of the time. This revision added three
       top-level tests, two of them on the default build, and two mutant
       rows. The earlier cuts still hold: the slow-path files are compiled
       unoptimized, builds and tests share one pool of job tokens, the
       equivalence proofs run outside CI and one sweep build runs in
       ``make test-sweep``.
   * - 30
     - The requirement of a residual DGD of half a symbol at 100 ppm is
       met on every case of its matrix. On the RTL all 12 lone
       acquisitions reach TRACK within 32,768 symbols (14,284 to 29,248,
       ``acq_dgd_*``, ``make test-top``) and every case holds frame lock
       for eight superframes or more (``dgd_half_psp*``, ``make
       test-top``, and ``dgd_half_psp*_b``, ``make test-dgd``). On the
       floating-point model all 12 pass (``test_osd_dgd_matrix.py``,
       outside CI).
     - Kept as a record, because ``acq_dgd_psp22_c1`` passes only since
       this revision (25,376 symbols, was 52,404) and its cause was not
       pinned down: the row shift now takes its direction from the held
       centroid, but both rows sat on the centre tap when the headers were
       found one symbol apart.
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
       goal on ``osd_regs``, ``osd_ctx`` and ``osd_demap`` (42,032 cells
       placed, every net routed, no DRC violation, hold +5.6 ps at BC).
       ``osd_tr_interp`` (61,177 cells) ran out of the run's 7 GB limit at
       10 % of its first routing iteration, and ``osd_mimo``, ``osd_tr``,
       ``osd_upd``, ``osd_acq`` and ``osd_cpr`` have no layout result
       (implementation document, section 9).
     - Memory and run time. ``osd_demap`` routed only with a 14 GB limit
       (11.4 GB peak) after two attempts under 7 GB, one
       ``osd_mimo_slice`` alone is 44,555 cells at this size, and the
       register files of ``osd_upd`` and ``osd_acq`` have not been placed
       in a layout.
   * - 34
     - Hold repair adds about a third more cells to each laid-out piece
       (1,119 buffers in ``osd_ctx``, 1,039 in ``osd_regs``, 5,884 in
       ``osd_demap`` at clock tree synthesis).
     - The 50 ps hold uncertainty, and minimum input delays that did not
       include the clock latency of the neighbouring unit. The constraints
       now time ports against a virtual clock with that latency
       (implementation document, section 2), but no layout has been run
       with them.
   * - 35
     - No top-level test and no reset check from X has run on a netlist of
       the whole block. ``make gl-netlist`` writes the generic netlist of
       ``osd_top`` at the layout size (95,335 flops, about 1.16 million
       gates) but did not finish the mapped one, ``make gl-smoke`` was
       stopped twice in Verilator's front end (killed at 5.1 GB, then
       stopped at 12.6 GB after 8 minutes), and ``make gl-reset`` was
       killed in the Icarus compile at 9.5 GB. ``make pnr-gl-reset`` has
       passed on the routed ``osd_regs`` and ``osd_demap``.
     - Size of the flat design on a 24 GB machine shared with other runs,
       and the cell mapping time of the whole block in one job. The
       netlist mode of ``tb_osd`` compiles against the RTL but has not
       been compiled against a netlist.
   * - 36
     - Against earlier revisions, four at once at P = 2 takes up to 26,364
       symbols (``acq_four``, was 25,524 two revisions ago), and the worst
       superframe of ``fxp_dgd_quarter`` subcarrier 1 is at 0.30 dB, on
       the limit (was 0.13 dB two revisions ago). Both are within their
       targets.
     - The clock-tone detector changed the timing of every lock. Not
       analysed further.
   * - 37
     - ``osd_lane``, ``osd_rst_sync`` and ``osd_top`` are structural and
       have no assertion at their end, and ``osd_demap_db``,
       ``osd_demap_sym`` and ``osd_tr_tree`` have only elaboration checks
       of their parameters.
     - The arithmetic modules of ``osd_acq``, ``osd_cpr`` and ``osd_upd``
       now carry their own assertions. The six modules above were not
       given concurrent ones.
   * - 38
     - The 16QAM penalty of the floating-point receiver at 14 dB and zero
       linewidth is 0.53 dB with a phase-search window of 32 symbols and
       0.41 dB with 48 or 64 (``make study-window``, one seed). By the
       rule of the specification the register limit of the window goes to
       64, but it is still 32 and the reset value 32.
     - The gain comes from four slips against one on one seed. At 200 kHz
       the larger windows lose 0.2 to 0.35 dB of output SNR at 20 dB.
       Raising the limit changes the window line of ``osd_cpr`` and was
       not done in this revision.
   * - 39
     - The slip repair leaves a slip unrepaired when an agreeing reference
       is taken while the phase error is already part of the way to pi/4:
       the reference phase moves with it and hides the crossing, so the
       counted rule corrects the slip later without repair.
       ``corner_slip_repair`` (``make test-top``) shows bursts of 89, 39
       and 12 symbols, and ``ber_16qam_b`` subcarrier 0 a burst of 102
       symbols. A pi error whose estimate sits at exactly pi takes an
       undecided sign.
     - A property of the specified rule (``osd_cpr`` unit document,
       section 8.4). The unit test of ``osd_cpr`` runs at P = 8 only, and
       its repair cases require one repaired polarization each, because
       the emulated slip does not always take both.
   * - 40
     - The RTL slips more often than the floating-point receiver on the
       same samples: two and five corrections in TRACK on ``ber_16qam``
       against none on the floating-point receiver with its former rule,
       and none and three on ``ber_16qam_r1`` against one and two (``make
       study-slips`` for the floating-point side, the status records of
       ``make test-top`` for the RTL).
     - The fixed-point cause (metric width, test-phase quantization,
       window sums, tracker rounding) was not looked for.
   * - 41
     - The input rotator adds two cycles to the lane. At P = 2 this brings
       the stability limit of the frequency-tracking gain to 0.0318,
       against the reset gain of 2^-5 = 0.03125.
     - Computed from the loop latency, not measured. The margin table of
       the frequency tracker in the ``osd_cpr`` unit document was not
       updated.
   * - 42
     - The stand-alone chained model (``osd_chain_run``) disagrees with
       the simulation on the DGD cases: context 1 stays in CMA to the end
       of the file, and ``dgd_half_psp22`` on context 0 reaches TRACK at
       12,908 symbols against 29,164 in the simulation.
     - The chained model inside the testbench matches the RTL on these
       cases. The stand-alone driver was not analysed.
   * - 43
     - The 33 FFT complex products of ``osd_acq`` use the four-product
       form (132 multipliers of 16 x 16, 33 of them avoidable).
     - The three-product form needs the data pre-add registered one stage
       earlier in ``osd_acq_sdf`` and ``osd_acq_fft``, and was not
       verified in time.
   * - 44
     - With the input rotator on (``CTX_ROT`` 0x00000807), the RTL and the
       chained model disagree in the last bit of some LLRs and of the
       status SNR after TRACK (``fxp_rot50k_after_dgd_rot``, ``make
       test-top``).
     - Cause not found. The rotator is off at the register reset, and the
       unit test of ``osd_mimo`` compares the rotator with its model every
       cycle without a mismatch, so the difference is in the lane's use of
       the rotated samples or in the chained model's timing.
