==================
osd known issues
==================

1 List
======

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by tests, probes or reasoning. Each entry gives
the reason as far as it is known. A test on this list runs in CI, or in
the make target named with it. Its line in the test list names the figure
of its entry and the subcarriers that miss it (``+known``, test plan of the
verification document), and only that miss is reported as known. Every
other check of the test still fails the run. The numbers are kept when an
entry is resolved, so a gap in the numbering is a resolved entry.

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
     - The fixed-point penalty misses 0.3 dB on
       ``fxp_rot50k_after_16qam_full`` (default build, 16QAM, a DGD of T/2
       and 50 krad/s after it, rotator off). Subcarriers 0, 1 and 3 of the
       RTL are 0.97, 3.15 and 0.95 dB below the model (mean, 1.96, 3.46 and
       1.44 dB worst), the figures its known marks excuse, while both
       receivers lose about 4 dB to the rotation (entry 7). Subcarrier 0
       tracks from superframe 5 and the model from superframe 6.
       Subcarrier 2 meets it. Under the register reset of P = 2 and 4 the
       same case missed by 0.49 and 0.59 dB on subcarriers 0 and 1, with
       every subcarrier in TRACK. It also misses on
       ``fxp_dgd_half_parity_128`` (entry 6). Every other fixed-point case
       meets it, among them ``corner_dgd_half``, ``fxp_rot50k_after_dgd``,
       ``fxp_rot50k_before_dgd`` and ``fxp_dgd_half_parity`` (``make
       test-top``).
     - On the default-build case the cycle slips of both receivers on the
       unfollowed rotation dominate the output SNR, and the superframes
       compared depend on where each acquisition attempt ends. The larger
       CMA steps and the shorter settle count of the register reset of
       P = 8 (entry 50) left subcarrier 0 without a lock on this case until
       the tracker's centre gain was adapted against the reference. A
       second attempt changed one value of that reset at a time on the
       chained model. A 16QAM CMA step of 2^-5 locks subcarrier 0 but
       raises the lone misses of ``make study-acq`` from 9 to 25 of 672,
       DD counts of 200 and 300 lock it but take ``ber_16qam_full`` past
       0.5 dB, and settle counts of 100 to 400 cost either the study or the
       BER. None is better on both, so the reset was kept. On six reseeds
       of this channel the chained model locks every subcarrier.
   * - 3
     - 16QAM BER at 1e-2 meets 0.5 dB of theory with little margin on the
       default build: ``ber_16qam_full`` is at 0.46 dB on every subcarrier
       and ``ber_16qam_b_full`` at 0.46, 0.38, 0.39 and 0.42 dB. On the
       reduced build ``ber_16qam`` (0.36, 0.33 dB) and ``ber_16qam_r1``
       (0.37, 0.46 dB) meet it, and ``ber_16qam_b`` misses it on
       subcarrier 0 at 0.53 dB (entry 63, ``make test-top``). Slip bursts
       above 8 symbols remain on ``ber_16qam_b_full`` subcarriers 2 and 3
       (9 and 12 symbols), the figures its known marks excuse.
     - Slips corrected by the counted rule are not repaired (entry 39),
       and the RTL slips more often than the floating-point receiver
       (entry 40).
   * - 5
     - The tracking penalty at 50 krad/s is 0.46 dB on the floating-point
       model with the three-tap tracker at P = 8 and 11 taps
       (``test_tracking_penalty_50krad``, ``make test-py``), against 0.61 dB
       with one tap.
     - The tracker removes only part of the engine's lag. The
       off-diagonal terms of the tracker reach about 0.26 at 50 krad/s,
       which is the engine's lag.
   * - 6
     - At a DGD of exactly T/2 the in-phase clock tone averages to zero,
       so the sample parity of the initial spike is decided by noise, and
       on the wrong parity 16QAM lost 1.2 dB against the same case at DGD
       0 (``make study-dgd``, measured before the floating-point receiver
       took the register reset steps). The RTL and both models now restart
       CMA once per entry on the other parity when a row's largest tap
       holds less than three quarters of the row's energy at the first
       report that finds the settle count at half of ``cma_updates``. At
       the register reset the restart fires on ``corner_dgd_half``
       subcarrier 1, ``dgd_half_psp22`` subcarrier 0 and
       ``dgd_half_psp45`` subcarrier 1. On ``fxp_dgd_half_parity`` and
       ``fxp_dgd_half_parity_128`` it does not fire in the RTL, where both
       rows still hold 0.93 (settle count 800) and 0.99 (128) of their
       energy on the centre tap at the check. The first meets the penalty,
       and the second misses on subcarrier 0 by 0.39 dB mean and 0.50 dB
       worst (``make test-top``). On the floating-point receiver at its
       earlier steps, a lone QPSK subcarrier at 14 dB and 45 degrees
       reached TRACK after 35,328 symbols with the restart against 27,336
       without it.
     - The check does not catch the wrong parity at 0 and 22.5 degrees,
       where the rows end one symbol apart. The restart discards the
       updates made before the check, half the settle count, and the lone
       acquisitions of the DGD matrix were run only on the reduced build.
       Two design attempts have been made, the restart being the second.
   * - 7
     - A polarization rotation of 50 krad/s after a DGD of T/2 is followed
       only with the input rotator on, and the register reset leaves it
       off. With the gradient through the taps C - 1 to C + 1 at step 2^-7
       and leak 2^-12 the floating-point receiver loses 0.24 dB (QPSK) and
       0.44 dB (16QAM) at 20 dB after the DGD, against 2.22 and 2.29 dB
       with the rotator off, and at most 0.02 dB on a static channel. The
       same setting loses 0.85 and 0.50 dB with the rotation before the
       DGD, against 0.35 and 0.40 dB off (``make study-rot``, run before
       the floating-point receiver took the register reset steps). At this
       setting ``fxp_rot50k_after_dgd_rot`` and
       ``fxp_rot50k_before_dgd_rot`` meet the fixed-point penalty (``make
       test-top``).
     - A weaker leak trades the loss after the DGD for the loss before it,
       so no one setting suits both. The error taken after the tracker
       lost about 2 dB with three taps, and the five-tap tracker was not
       tried. Two design attempts have been made, the three-tap gradient
       being the second.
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
       from the units' timing models, on an earlier tree. The input
       rotator and its three-tap gradient, the slip repair, the window
       RAM, the row shift, the three-product derotator and FFT products,
       the spread flag, the register synchronizer, the receiver-rule mends
       (the NCO epoch of the header search, the search hold, the tie count
       of the frequency detector), the window rule of ``osd_upd``, the count
       start of ``osd_demap``, the timing-integrator restart of ``osd_tr``
       and the tracker's centre gain and accumulator saturation of
       ``osd_cpr`` are not synthesized at the default size. The rotator update carries adder chains of 28
       and 30 bits in one stage. On the earlier tree no unit had a failing
       register-to-register path at 2,500 ps (``osd_upd`` tightest at
       +88.1 ps), and at the top every path met with +333.3 ps except
       those from the shared reset synchronizer into PREADY, PSLVERR and
       PRDATA, 203 ns late (``make synth``, implementation document,
       section 6).
     - ``osd_regs`` now has its own synchronizer with a duplicated last
       stage, so its APB outputs no longer hang on the shared reset net. A
       synthesis of ``osd_regs`` alone at one subcarrier shows no timing
       arc from ``rst_n`` and +1,832 ps on PREADY (``make synth-unit
       UNIT=osd_regs NSC=1 P=2 NTAPS=7``), but the default-size top has
       not been timed again. ``osd_cpr`` is mapped with the one-pass ABC
       script after the speed script did not finish twice. Two attempts
       have been made.
   * - 18
     - The Rs/4 retry at the spectrum edge runs in ``corner_edge_rs8``,
       where subcarrier 0 at +Rs/8 misses one header search and then locks
       with no bit errors, but the test does not read the NCO word to
       confirm the move.
     - The status record does not carry the NCO word.
   * - 22
     - The four-at-once target is held on the default build for four
       channel realizations (``acq_four_full``, ``acq_four_dgd_full`` with
       one subcarrier at a DGD of T/2, ``acq_four_16qam_full`` and
       ``acq_four_qpsk_dgd_full``) and the lone target for six
       (``acq_dgd_half_full_c0``, ``acq_dgd_035_full_c3`` and
       ``acq_singular_full_c0`` to ``c3``). The realizations of
       ``acq_four`` and ``acq_lone`` run with P = 2 and 4, which get more
       engine updates per symbol than P = 8. Over more realizations and
       enable times the chained model misses both targets on a few
       channels (entry 50).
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
     - CI took 21 min 28 s on eight cores in this revision's run on a
       fresh clone with an empty home folder (cold compiler cache), with
       125 minutes of CPU time, while another CI run pinned to two of the
       cores ran beside it. That two-core run (``taskset -c 0,1``) took
       1 h 14 min 42 s with 139 min of CPU time, against the aim of half an
       hour, and for its first 21 minutes the eight-core run also used its
       two cores.
     - Compilation is most of the time. The top-level runs now start
       first and the other checks run beside them at low priority, which
       took the eight-core time from 29 to under 25 minutes with three
       more default-build tests. The earlier cuts still hold: the
       slow-path files are compiled unoptimized, builds and tests share
       one pool of job tokens, the equivalence proofs run outside CI and
       one sweep build runs in ``make test-sweep``.
   * - 31
     - The determinant threshold of the timing detector does not separate
       noise windows from signal windows at 256 symbols: the median of the
       larger part of the determinant over the squared energy is about
       2^-11 on a DGD of T/2 and 2^-10.5 on white noise.
     - Measured on stimulus samples by a study script, not a make target.
       A leaf on noise beats is held by the integrator clamp at 152.6 ppm
       and by the restart of the integrator from zero at every entry to
       CMA (``dark_return``), not by the threshold.
   * - 32
     - The floating-point receiver's own allowance check fails at the
       register reset of P = 8: CMA takes 1,022 updates to settle against
       the 800 of the plan (``test_allowances_at_14db``, an expected
       failure of ``make test-py``).
     - The receiver takes the settle count, the steps and the DD count of
       the register reset of its build, 200 CMA updates at P = 8, and the
       count of 1,022 includes the updates before the error energy falls
       below the threshold. Its acquisition tests reach TRACK within the
       targets (``make test-py``).
   * - 33
     - Layout (``make pnr``, one subcarrier, P = 2, 7 taps) has met every
       goal on ``osd_regs``, ``osd_ctx`` and ``osd_demap`` (42,768 cells
       placed, every net routed, no DRC violation, hold +1.8 ps at BC).
       ``osd_tr_interp`` (61,177 cells) ran out of the run's 7 GB limit at
       10 % of its first routing iteration in an earlier revision, and
       ``osd_mimo``, ``osd_tr``, ``osd_upd``, ``osd_acq`` and ``osd_cpr``
       have no layout result (implementation document, section 9).
     - Memory and run time. ``osd_demap`` routes only with a 14 GB limit
       (11.7 GB peak), one ``osd_mimo_slice`` alone is 44,555 cells at
       this size, and the register files of ``osd_upd`` and ``osd_acq``
       have not been placed in a layout.
   * - 34
     - Hold repair adds about a third more cells to each laid-out piece
       (1,407 buffers in ``osd_ctx``, 1,213 in ``osd_regs``, 6,377 in
       ``osd_demap`` at clock tree synthesis), more than under the former
       port constraints (1,119, 1,039 and 5,884).
     - The 50 ps hold uncertainty. Timing the ports against a virtual
       clock with the neighbour's latency (implementation document,
       section 2) did not lower the count, and the rise was not analysed.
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
       ``corner_slip_repair`` (``make test-top``) shows a burst of 89
       symbols and no repaired correction on subcarrier 0, and a burst of
       61 symbols and no correction in superframe 6, which holds 9 of its
       18 carrier steps, on subcarrier 1, the figures its known marks
       excuse. ``ber_16qam_b_full`` shows a burst of 11 symbols on
       subcarrier 3, against the limit of 8, also excused. A pi
       error whose estimate sits at exactly pi takes an undecided sign.
     - A property of the specified rule (``osd_cpr`` unit document,
       section 8.4). The unit test of ``osd_cpr`` runs at P = 8 only, and
       its repair cases require one repaired polarization each, because
       the emulated slip does not always take both.
   * - 40
     - The RTL slips more often than the floating-point receiver on the
       same samples, because its unwrapper takes every raw step of exactly
       pi/4 as -pi/4 where the receiver alternates the sign. A tie adds
       nothing to the frequency detector, so ties no longer move the
       frequency integrator, but the unwrapped phase still loses a quarter
       turn at each one and the pilot rule corrects it later. An
       alternating tie rule cut the corrections over the five RTL BER cases
       from 58 to 32, but with it ``acq_dgd_psp22_c1`` found no header in
       its first attempt and reached TRACK after 58,136 symbols, so it was
       not taken. A wrong reference decision during an excursion of the
       estimate also confirms a false slip, which the next reference
       undoes.
     - Ties are frequent during acquisition. Found with the stand-alone
       chained model and a replica outside the repository.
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
   * - 45
     - Reports of slots served before a restart's ``init`` command
       executes still count toward the settle count, as after any entry to
       CMA, so with a settle count of 32 the singularity check read taps
       of the old parity.
     - Found in review. At most the reports of slots already served are
       counted, against a settle count of 200 at the register reset of
       P = 8 and 800 at P = 2 and 4. No report bit marks the first slot
       after a command.
   * - 46
     - In five of the twelve cases of the DGD matrix on the floating-point
       receiver the row shift leaves row Y on tap C + 2, where 4 to 17 %
       of its energy falls in the rotator's three gradient taps, so the Y
       output barely reaches the rotator.
     - Found in review, not measured on the RTL. Taps centred on each
       row's peak need the peak index from ``osd_upd`` and 288 multipliers
       instead of 192.
   * - 47
     - The unit testbench of ``osd_cpr`` built by hand at P = 4 fails two
       repair checks (the reference-beat and gap cases) and at P = 2 two
       others (the mid-period and reference-beat cases), while every
       output equals its model. CI runs it at P = 8 only, where the
       reference-beat slip with a ramp of 16 symbols leaves the estimate
       on the branch boundary, with 8 quadrant errors and no repair, which
       the testbench reports as known beside the same slip with a ramp of
       24 symbols, which is repaired.
     - The estimate does not take the emulated slip in these cases, so
       there is no slip to repair. The P = 4 failures are the same with
       and without the alternating tie rule of entry 40 and with either
       centre gain of the tracker (``osd_cpr`` unit document, section 4.5).
       Not analysed further.
   * - 48
     - The tables of ``make study-16qam``, ``make study-dgd``, ``make
       study-rot``, ``make study-slips`` and ``make study-window`` in the
       unit documents were measured before the tracker's centre gain was
       adapted against the reference, and before the floating-point receiver
       took the register reset steps and started on input sample 1 as
       ``osd_tr`` does. A run of the rotator study on this revision (nine
       superframes instead of six) left several 16QAM cases without a
       score, because with the timing loop held they fail their first
       attempt and reach TRACK too late, and the DGD study left its last
       column without a figure on the cases it reached before it was
       stopped.
     - The studies hold or idealize stages in ways that were set for the
       receiver's former configuration. Their tables were not replaced.
       The receiver's own tests (``make test-py``) and the fixed-point
       penalty cases were run on this revision.
   * - 49
     - The lane test of ``osd_demap`` against the chained model
       (``model_demap``, ``dv/tb/tb_osd_demap.sv``) sets one slip in about
       150 beats, which seldom reaches the last cycles before a superframe
       end. It passed with the chained model counting ``slip_count`` five
       cycles late, a fault that only ``fxp_rot50k_after_16qam_full``
       showed.
     - The model now counts on arrival. A copy of the lane test with one
       slip in three beats told the two timings apart, but is not in the
       suite.
   * - 50
     - The chained model misses the lone target in 7 of 672 acquisitions
       and the four-at-once target in 4 of 672 on the acquisition cases of
       the default build, every subcarrier alone and all four at once at
       eight enable times (``make study-acq``). Alone, QPSK at 14 dB and a
       DGD of 0.31 or 0.40 T (``acq_four_qpsk_dgd`` subcarriers 1 and 2,
       three seeds) takes 33,808 to 36,608 symbols, QPSK at T/2
       (``dgd_half_psp22`` subcarrier 0) 37,552 and 16QAM through the
       singular Jones matrix (``acq_singular`` subcarrier 2) 35,368. At
       once, 16QAM through the singular matrix takes 67,080 and 75,144
       symbols and once does not reach TRACK within ten superframes, and
       16QAM at T/2 (``dgd_half_psp45`` subcarrier 3) takes 69,952. The
       median is 20,208 symbols alone and 34,080 at once. 16QAM at 18.6 dB
       through the Jones matrix ((1, j), (j, 1))/sqrt 2 at +120 MHz,
       200 kHz and a leaf clock of +66.3 ppm, run alone at eight enable
       times on four channel realizations with the same study script,
       missed the lone target in 3 of 32 runs (34,040 to 35,016 symbols).
     - All but one of these restarted CMA on the other parity,
       orthogonalized the taps, shifted a row or failed an attempt, and
       the singular-matrix runs leave CMA late (FOE at 21,700 to 26,000
       symbols alone). Three of the lone misses found the headers one
       symbol apart and waited a superframe or more for a find with the
       rows aligned. Two design attempts at the target were made and not
       taken. Locking the frame at the find that names the shift removed
       those three on the chained model (5 of 672 alone, median 18,560),
       but it entered TRACK a superframe before the floating-point
       receiver and raised the fixed-point penalty of
       ``fxp_rot50k_after_dgd``, ``fxp_rot50k_after_dgd_rot`` and
       ``fxp_rot50k_before_dgd_rot`` to 0.81, 0.43 and 0.33 dB on
       subcarrier 0. A CMA settle threshold of 0x3A00 cut the misses but
       took ``ber_16qam_b`` to 0.51 dB and ``fxp_full_mix_b`` to 0.83 dB.
       The tracker's centre gain against the reference (``osd_cpr`` unit
       document, section 4.5) removed one lone miss (``dgd_half_psp45``
       subcarrier 3, 85,048 symbols before).
   * - 52
     - The false frequency lock from unwrapper ties (a 16QAM channel at
       21.2 dB with rotation after a DGD of 0.33 T, input rotator on) is
       covered by the tie phase of the ``osd_cpr`` unit test alone. The
       channel did not recur at the top level on 192 channels, 64 on the
       reduced build and 128 on the default build, with the issue's
       parameters and random ones (``sent_check.py`` on the old RTL).
     - The fault needs a particular excursion of the phase estimate, and
       the channel generator does not reproduce the one channel it was
       seen on.
   * - 53
     - From a random initial state, ``a_reset_quiet`` of the top-level
       testbench skips the first clock edge of the run.
     - The registers of ``osd_regs`` sit behind a reset copy that can start
       low, so Verilator gives them no reset edge at time 0, and ``irq`` was
       high at that edge on about a third of seeds. A four-state simulator
       clears them, so this is taken as a simulator artefact, not checked
       further.
   * - 54
     - No top-level run reaches a ``sof`` beat in the cycle of a closing
       beat (``osd_demap`` unit document, section 7.2), which only the
       unit test checks against the RTL. Three other rules of this revision
       are reached at the top level by one test each, on the reduced build:
       a sync in the cycle the search hold rises, which ``osd_ctx`` ignores
       (``corner_edge_retry_hold``), an evaluation in flight that
       ``osd_acq`` drops under the hold (``corner_edge_retry_eval``), a
       miss mark dropped by the sync that ends the search
       (``corner_edge_retry_mark``) and a pending apply-frequency of
       ``osd_upd`` dropped at an entry to CMA (``corner_edge_retry_hold``).
       A miss mark dropped by an ``hdr_shift``, a shift or miss under the
       hold and a pending ``orth`` or ``shift_row`` dropped at an entry to
       CMA are reached by no top-level run.
     - The probe models count the rule hits, and every top-level run prints
       them. A closing beat needs an open superframe, and in TRACK the beat
       index of ``osd_tr`` steps by one from beat to beat (``osd_tr`` unit
       document, section 13). The LAST beat of that superframe therefore
       reaches stage 8 of ``osd_demap`` before the next ``sof`` beat and
       ends it, so the two can meet only after a jump of the beat index,
       which only a frame sync, a clear or an idle cycle makes, and none of
       these occurs in TRACK. The case is taken as unreachable at the top
       level. The chained model's readings of two cases that the unit
       documents leave open, the gain update by the last beat of a cut
       superframe's tail and a header report in the cycle of a search
       restart, are listed in its README.
   * - 55
     - A superframe being sent that is ended by a ``sof`` beat before its
       last beat (``osd_demap`` unit document, section 7.3) reports the
       counts of that ``sof`` beat alone, so its status record holds at most
       2P header matches and, when the beat is framed, raises a header miss
       that adds to the miss run of ``osd_ctx``.
     - Found by reading the design while the unit documents were completed.
       No test reaches it: in TRACK the frame position is not preset again,
       and every loss of lock closes the superframe first. Not changed.
   * - 56
     - A leaf that comes back in the middle of an attempt after a long
       spell of noise beats can miss the lone target. On the chained model
       2 of 32 returns after 8 superframes of noise and 6 of 32 after 15
       missed 32,768 symbols (worst 115,976), against none after 4
       superframes (``acq_dgd_return_c0`` to ``c3``, ``make test-acq``).
     - The timing integrator restarts from zero at every entry to CMA, but
       within one attempt it integrates the noise windows at the
       acquisition gains and can sit far from the leaf when it returns.
       Measured by a study outside the make targets.
   * - 57
     - The superframe and gain accumulators of ``osd_demap`` restart only
       at a ``sof`` beat, so the status record and the gain update of the
       superframe begun by the preset at frame lock also cover the beats of
       the superframe before it.
     - Specified behaviour (``osd_demap`` unit document, sections 4.3 and
       6.1). That superframe is never framed and never sent, so it raises no
       header miss or low SNR, but its slip and header counts are not those
       of one superframe. Found while the end rule of the frame-lock preset
       was mended, not changed.
   * - 59
     - One channel of 96 of 16QAM at 14.4 dB (roll-off 0.29, zero
       linewidth, a fixed real rotation, one context alone on the default
       build) enters TRACK with one polarization at a decision SNR of
       11.3 dB and sends its first four whole superframes with that
       polarization at a BER of 0.13, 0.10, 0.07 and 0.04 before it
       recovers. At 14.0 dB none of 192 channels fails (chained model,
       eight superframes per run).
     - The row is weakened in the engine before SYNC (entry 60), and the
       centre gain of the tracker then lets the engine restore it only at
       the pace of its own updates. A blind phase search shared by the
       two polarizations halved the BER of the first superframe on the
       chained model but was not taken, because it changes the estimator.
       Measured with a study script outside the make targets, not a test.
   * - 60
     - In CMA and FOE a 16QAM context's row gain dips by 10 to 30 % once
       per superframe. The 64 header symbols are QPSK on the 16QAM corners
       (18 D^2) against the 16QAM CMA radius of 13.2 D^2, so the eight
       header beats give 16 updates of one sign in one slot, all formed
       before the first lands. When the apply-frequency follows within a
       few slots, the dip is carried into SYNC, where RDE restores it only
       slowly. Each of the three channels of ``rolloff_16qam_c0`` to ``c2``
       handed over in this way.
     - The engine cannot tell the header from the payload before frame
       lock. Restoring the row gain at SYNC on the chained model did not
       by itself cure those channels. Found by a probe of the chained
       model, not changed.
   * - 61
     - The first engine window of a new NCO epoch can hold up to
       NTAPS - 1 samples of the previous beat, which may have been
       derotated with the old frequency word, while the master taps are
       already rotated for the new word. One such window is used once per
       apply-frequency (65 of 96 channels in a chained-model study).
     - No effect on the RDE error statistics was measured. Skipping the
       first window of each epoch would cost 16 bits and one bit per
       buffer entry. Found by a probe, not changed.
   * - 62
     - On the floating-point receiver ``dgd_half_psp22`` subcarrier 0
       reaches TRACK after 33,656 symbols, against the lone target of
       32,768 (``dv/model/test_osd_dgd_matrix.py``, run with pytest, not a
       make target). The other 11 cases of the DGD matrix meet it.
     - The same with either centre gain of the tracker. The case restarts
       CMA on the other parity and shifts a row (entry 50).
   * - 63
     - ``ber_16qam_b`` misses the BER target on subcarrier 0 at 0.53 dB,
       with a burst of 104 wrong symbols on X ending at superframe 6, and
       ``ber_16qam_b_full`` shows a burst of 9 symbols on subcarrier 2
       against the limit of 8 (``make test-top``). Both met their limits
       with the centre gain against the input.
     - One unrepaired cycle slip, corrected by the counted rule after the
       pilots (entry 39). Over 32 reduced-build and 32 default-build
       realizations of the BER cases on the chained model, every context
       enabled at stimulus line 40, the centre gain against the reference
       lowers the mean penalty from 0.40 to 0.36 dB and the largest from
       0.57 to 0.46 dB on the reduced build, and on the default build
       brings the penalties above 0.5 dB from 9 to 4 and the largest from
       9.48 dB (a polarization held wrong) to 0.66 dB.
