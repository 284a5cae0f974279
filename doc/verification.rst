=====================
osd verification plan
=====================

1 Design
========

The block is verified at four levels. The hardest units have unit
testbenches with reference classes written from their unit documents. The
lane units are also checked, in every cycle and inside the running top
level, by probes that step a bit-exact C++ model written from the
documents by engineers who did not read the RTL. The top-level testbench
``tb_osd`` drives the ports with channel samples from the NumPy model and
checks the streams, the registers and the port rules. The NumPy
floating-point receiver is held to AWGN theory and is the reference for the
signal-quality targets.

Every test is self-checking. A unit or top-level test prints ``TEST
PASSED`` when it ends without a failed check, and calls ``$fatal``
otherwise. Every testbench has a cycle watchdog. Seeds are fixed in the test
lists.

2 Tests
=======

2.1 Unit testbenches
--------------------

The unit testbenches are listed below. Each runs with ``make unit-<unit>``.

.. list-table:: Unit testbenches
   :header-rows: 1

   * - Test
     - Builds
     - Checks
   * - ``unit-osd_tr``
     - P = 4 (2 and 8 by define)
     - derotation, Farrow interpolation, tags and beat sequencing with random
       gaps, slip and preset without a phase step, watchdog, clear and reset
       in mid-traffic, timing-loop convergence with a clock offset
   * - ``unit-osd_mimo``
     - P = 8/11 taps, 2/7, 4/21
     - outputs against the reference, bank latching per beat, loads and
       swaps at forbidden times, clear and reset in mid-traffic
   * - ``unit-osd_cpr``
     - P = 8 (4 and 2 by define)
     - tracker, phase search and fourth-power estimates, windows split by
       gaps, unwrap, pilot slip correction of pi/2 and pi, references,
       frequency word, clear and reset in mid-traffic
   * - ``unit-osd_demap``
     - P = 2, 4, 8
     - LLRs, framing, closing beats on clear and watchdog, status records,
       SNR and short windows, frame-lock presets with no ``sof`` beat after
       them, in and out of a tail
   * - ``unit-osd_upd``
     - NSC 2, 7 taps
     - slots, pairing with missing and old-epoch references, commands,
       clears in mid-slot, post-slot loads, swaps and reports, windows of
       the lane's old bank after a tap change, CMA and DD convergence, DD
       through a row shift with references sliced from the lane's bank
   * - ``unit-osd_acq``
     - NSC 2, P = 8
     - header search with swap, quadrants and a one-symbol shift, frequency
       estimate on tones including the Rs/8 edge, limit on a dark lane,
       clear during a service
   * - ``unit-osd_ctx``
     - four scheduler builds
     - slot decisions against a reference, lock state machines with random
       events
   * - ``unit-osd_regs``
     - NSC 4 and 2
     - every register against the C header, PSLVERR rules, shadow copies,
       W1C interrupts, access in the first cycle after reset

2.2 Lane models and top-level tests
-----------------------------------

The tests of ``dv/tests/top.list`` run with ``make test-top``. The list
gives each test's build and whether it is expected to pass or is on the
known-issues list. A test on the list is marked ``known`` and names the
one figure that its entry excuses and the subcarriers concerned, for
example the BER penalty of subcarrier 1. That miss is reported as known,
and any other failure of the test, in the simulation, the comparison with
the model or any check of the stream dumps, fails the run. An exemption
whose figure is met is reported, so that the mark can be removed. Every
top-level run starts from a random initial state with a seed fixed per
test. Every top-level test also runs the probes, which compare every unit
but ``osd_regs`` with its C++ model in every cycle. The probe models count
the hits of four rules that few runs reach, and a test that names a rule
with ``+reach`` fails when the rule is not hit. The tests are listed
below.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``smoke``, ``smoke_full``
     - registers, enables through APB, beats through every lane, status
       records
   * - ``reset_mid_traffic``, ``reset_mid_traffic_full``
     - reset under traffic, an APB access and an input beat in the first
       cycle after release
   * - ``acq_lone``, ``acq_all``, ``acq_all_16qam``, ``acq_four_full``
     - acquisition to TRACK within the targets, measured in symbols, alone,
       two at once (QPSK and 16QAM) and four at once on the default build
   * - ``acq_lone_r1``, ``acq_lone_r2``, ``acq_four``, ``acq_four_r1``,
       ``acq_four_r2``
     - the same targets on channel realizations with other seeds, alone on
       two subcarriers and four at once on four subcarriers with P = 2
   * - ``isolation``
     - a tracking context's LLR and status streams compared bit for bit
       between two runs that differ only in what the other contexts do
   * - ``iso_sweep_c0`` to ``iso_sweep_c3``, ``iso_sweep_mod``
     - the isolation comparison for every context position of a
       four-subcarrier build, while the others are disabled, enabled, reset,
       changed in modulation (``iso_sweep_mod`` only), muted, fed noise and
       left on a leaf that never converges
   * - ``corner``
     - one context applies 16QAM at the superframe where its leaf changes,
       a second is reset and two track, every stream against the model
   * - ``backoff``
     - a leaf that never converges backs off for ``backoff_base << k``
       rounds up to ``backoff_limit``, read through APB and the status
       stream, while the other acquires; a tracking leaf that goes dark
       loses lock and acquires again when it returns
   * - ``resets``
     - soft reset of every tracking context in traffic with an APB read
       and an input beat in the first cycle after the clear, then of every
       dark context with APB accesses in the ``reset_req`` cycle, the
       clear cycle and the cycle after it, an input beat in the first
       cycle after the clear, and ``rst_n`` asserted in an APB access phase
   * - ``sync_thresh``
     - ``SYNC_THRESH`` of 65 keeps one context from frame sync while the
       others acquire at 48, and 48 applied later gives TRACK
   * - ``lol_irq``
     - loss-of-lock cause, ``irq`` and W1C over several outages, the last
       with ``lol_count`` held at 65,535
   * - ``iso_mod``
     - a tracking context changes from QPSK to 16QAM at its superframe
       boundary with its measured gain kept and no loss of lock, while a
       neighbour's streams stay bit-identical to a run without the change
   * - ``buf_error``
     - a starved lane keeps TRACK with no flag, and an elastic-buffer
       overflow from back-to-back beats sets the status flag and the
       interrupt causes, counts one loss of lock and is followed by TRACK,
       while a tracking neighbour's streams stay bit-identical to a run
       without the overflow
   * - ``llr_vs_model``, ``llr_vs_model_16qam``
     - every LLR and status beat against the model
   * - ``acq_half_symbol_c0``, ``acq_half_symbol_c1``, ``acq_350_ppm_c0``,
       ``acq_350_ppm_c1``
     - lone acquisition within 32,768 symbols with the sampling phase half
       a symbol off, and at +350 MHz with +100 ppm, QPSK and 16QAM
   * - ``dark_return``
     - a tracking leaf on noise beats for four superframes loses lock, is
       in TRACK again within 32,768 symbols of its return at -100 ppm from
       +100 ppm, and the streams of the three other contexts are
       bit-identical to a run without the outage
   * - ``fade_track``
     - 16QAM at 18 dB faded by 20 dB for two superframes in TRACK, shorter
       than the loss-of-lock rules, beside a subcarrier without a fade; the
       faded context holds TRACK, and every whole superframe after the
       fade has a BER below 0.05 on each polarization (``sent_check.py``,
       ``hold_check.py``). The fade ends 512 symbols before a superframe
       begins, so that superframe holds most of the recovery of the
       tracker's centre gain
   * - ``acq_four_dgd_full``
     - four at once on the default build within 65,536 symbols, one
       subcarrier at a DGD of T/2 and +100 ppm
   * - ``acq_dgd_half_full_c0``, ``acq_dgd_035_full_c3``,
       ``acq_singular_full_c0`` to ``acq_singular_full_c3``
     - lone acquisition on the default build within 32,768 symbols, QPSK
       at 14 dB at DGDs of T/2 and 0.35 T with random principal states,
       and through the singular Jones matrix QPSK at 14 and 16 dB and
       16QAM at 18 and 20 dB
   * - ``acq_four_16qam_full``, ``acq_four_qpsk_dgd_full``
     - four at once on the default build within 65,536 symbols, 16QAM at
       18 to 20 dB, and QPSK at 14 dB with subcarriers at DGDs of 0.31 and
       0.40 T
   * - ``dgd_axes_shift_c0`` to ``dgd_axes_shift_c3``
     - one context of the default build on 16QAM at 18 dB and a DGD of T/2
       with the principal states on the axes, where the header search
       shifts a row (the input rotator on for subcarriers 1 and 3); every
       whole superframe in TRACK with a BER below 0.05 on each polarization
       (``sent_check.py``)
   * - ``acq_dgd_half_psp_c0`` to ``c3``, ``acq_dgd_axes_c0`` to ``c3``,
       ``acq_rot49k_16qam_c0`` to ``c3``
     - lone acquisition on the default build within 32,768 symbols at the
       enable and at two enables after a disable in TRACK: QPSK at 14 dB at
       a DGD of T/2 with given principal states, 16QAM at 18 dB at a DGD of
       T/2 on the axes with no clock offset and with the leaf clock 100 ppm
       fast, and 16QAM at 21.2 dB with a DGD of 0.33 T and 49 krad/s after
       it (input rotator on)
   * - ``rolloff_16qam_c0`` to ``c3``
     - one context of the default build on 16QAM at 14 dB with a roll-off
       of 0.29 and a fixed real rotation, enabled at a given stimulus line;
       at least four whole superframes in TRACK, each with its header count
       and a BER below 0.05 on each polarization (``sent_check.py``).
       With the former centre gain of the tracker, subcarriers 0 to 2 held
       one polarization wrong
   * - ``acq_dgd_return_c0`` to ``c3``
     - a lone tracking context of the default build on noise beats for four
       superframes, in TRACK again within 32,768 symbols of its return with
       the leaf clock 100 ppm slow after 100 ppm fast, QPSK at 14.8 dB at a
       DGD of 0.43 T and at 15.6 dB at 0.46 T
   * - ``model_tr``, ``model_mimo``, ``model_cpr``, ``model_demap``
     - one lane unit alone against its C++ model, through states the top
       level reaches only after acquisition
   * - ``lol_cut``
     - ``miss_limit`` 1 applied to two tracking contexts, one with
       ``hdr_thresh`` 200 and one with ``SNR_THRESH`` 0x7F00, so each loses
       lock at the next superframe end; no superframe is sent whole after
       the loss, and the ``sof`` beat that meets the loss opens no
       superframe, so no LLR beat and no closing beat follow it
   * - ``held_sof``
     - the input of a tracking context stops 2, 5 and 8 beats after a
       ``sof`` beat enters the lane, the watchdog (150 to 350 cycles) closes
       the open superframe, and the input returns 0 to 2,000 cycles later;
       the held ``sof`` beat opens no superframe
   * - ``miss_limit_low``
     - ``miss_limit`` 0 and 1 applied before the enable, four status records
       in TRACK with no loss of lock on clean QPSK
   * - ``sync_flush``
     - an elastic-buffer overflow while ``SNR_THRESH`` 0x7F00 holds a framed
       context in SYNC, then the threshold back at 0x0A00; no superframe is
       sent on the frame position found before the flush
   * - ``corner_edge_rs8_dgd``
     - QPSK 3 MHz inside +Rs/8 with the header passing just before the
       estimate is applied, every whole superframe in TRACK with its header
       and data
   * - ``wd_lower``
     - ``WATCHDOG`` lowered from 400 to 50 and from 1,000 to 100 below the
       running count; the closing beat and the interrupt come as one cycle
       after a count that reaches the limit, and a pending disable applies
   * - ``corner_edge_retry_race``
     - QPSK 3 MHz inside +Rs/8 with the right estimate and the edge flag,
       the header placed with 14 of its 16 beats in the first miss period
       of the search; TRACK on the estimate, not Rs/4 from it, and every
       whole superframe in TRACK with its header and data
   * - ``corner_edge_retry_mark``
     - as ``corner_edge_retry_race`` with 3 of the header's 16 beats in the
       first miss period, so the sync comes while the miss mark of the
       period's last beat is in flight and drops it (``+reach=mark``)
   * - ``corner_edge_retry_hold``, ``corner_edge_retry_eval``
     - as ``corner_edge_retry_race`` with the header one superframe before
       the placed one lost, so the first miss period finds no header and
       the edge retry's search hold rises as the placed header is
       evaluated. Its sync comes in the cycle the hold rises and is ignored
       by ``osd_ctx`` (``corner_edge_retry_hold``), or its evaluation is in
       flight and is dropped by ``osd_acq`` (``corner_edge_retry_eval``),
       both with ``+reach=hold``. The attempt fails on the retry word. In
       ``corner_edge_retry_hold`` the next attempt is ended by an
       ``ACQ_WINDOW`` of one round while its estimate waits for a slot, so
       the write is still pending at the next CMA entry
       (``+reach=entry``). TRACK on the estimate and every whole superframe
       in TRACK with its header and data
   * - ``miss_limit_offset``
     - ``miss_limit`` 0 and 1 at +300 MHz with ``SNR_THRESH`` 0x1000, which
       the superframe that ends first in TRACK misses because it began
       before the estimate was applied; TRACK is held with no loss of lock
   * - ``cut_tail``
     - the watchdog cuts a superframe a quarter and three quarters through,
       and its rest arrives when the input returns; the cut superframe has
       one status record and the next record is that of the superframe
       after it
   * - ``sync_flush_repeat``
     - two elastic-buffer overflows while ``SNR_THRESH`` 0x7F00 holds a
       framed context in SYNC; each enters BACKOFF with ``failures`` one
       higher and no loss of lock

2.3 Models
----------

The Python tests run with ``make test-py``. They hold the channel model and
the floating-point receiver to theory (QPSK and Gray 16QAM BER against the
closed forms, 16QAM within 0.5 dB of theory at 1e-2, acquisition within the
targets on the slot schedule) and run the corner cases on the model.

3 Targets
=========

The targets of the requirements and where they are measured are listed
below. A figure in any document names the make target that measured it.

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Figure
     - Measured by
   * - fixed-point penalty per subcarrier
     - output SNR within 0.3 dB of the floating-point model
     - ``fxp_*`` and ``corner_long_gaps`` (``fxp_penalty.py`` on the status
       dumps), 16QAM alone in ``fxp_offset_16qam``
   * - 16QAM BER, zero linewidth
     - within 0.5 dB of AWGN theory at 1e-2
     - ``make test-py`` (model), ``ber_16qam``, ``ber_16qam_r1`` and
       ``ber_16qam_full`` (RTL, ``llr_ber.py`` on the LLR dump)
   * - lone acquisition
     - 32,768 symbols or fewer
     - ``make test-py`` (model), ``acq_lone``, ``acq_lone_r1``,
       ``acq_lone_r2``, ``acq_half_symbol_c*``, ``acq_350_ppm_c*``,
       ``dark_return``, ``acq_dgd_half_full_c0``, ``acq_dgd_035_full_c3``,
       ``acq_singular_full_c*`` (RTL), ``acq_dgd_half_psp_c*``,
       ``acq_dgd_axes_c*``, ``acq_dgd_return_c*``, ``acq_rot49k_16qam_c*``
       (RTL, ``make test-acq``), ``make study-acq`` (chained model)
   * - four at once
     - 65,536 symbols or fewer
     - ``make test-py`` (model), ``acq_four_full``, ``acq_four``,
       ``acq_four_r1``, ``acq_four_r2``, ``acq_four_dgd_full``,
       ``acq_four_16qam_full``, ``acq_four_qpsk_dgd_full`` (RTL),
       ``make study-acq`` (chained model)
   * - isolation
     - bit-identical LLR and status streams
     - ``isolation``, ``iso_sweep_c0`` to ``iso_sweep_c3``, ``dark_return``

4 Invariants
============

The invariants of the requirements are checked as follows.

.. list-table:: Invariants
   :header-rows: 1

   * - Invariant
     - Check
   * - no filter block mixes tap banks
     - concurrent assertions in ``osd_mimo``, ``unit-osd_mimo``, proof in
       ``make formal``
   * - reserved slots are never lent
     - concurrent assertions in ``osd_ctx_sched``, proof in ``make formal``
   * - unwrapped phase continuous except at a pilot slip of exactly pi/2
     - concurrent assertions in ``osd_cpr_phase`` and ``osd_cpr_out``
   * - a context reset changes no other context
     - concurrent assertions in ``osd_ctx``, ``isolation``,
       ``iso_sweep_c0`` to ``iso_sweep_c3``, ``resets``, proof in
       ``make formal``

5 Corner cases
==============

The corner cases of the requirements and their tests are listed below.

.. list-table:: Corner cases
   :header-rows: 1

   * - Case
     - Test
   * - offset at the Rs/8 edge
     - ``unit-osd_acq`` (edge flag), ``make test-py`` (``edge_rs8`` on the
       model), ``corner_edge_rs8``, ``corner_edge_rs8_dgd``,
       ``corner_edge_retry_race`` (header across the end of the first miss
       period), ``corner_edge_retry_mark``, ``corner_edge_retry_hold`` and
       ``corner_edge_retry_eval`` (miss mark dropped by the sync, header
       evaluated as the retry's search hold rises, estimate pending at a
       CMA entry)
   * - polarization singularity
     - ``unit-osd_acq`` (check), ``unit-osd_upd`` (orthogonalize),
       ``make test-py`` (``pol_singular`` on the model),
       ``corner_pol_singular``
   * - polarizations exchanged at the receiver
     - ``corner_xy_swap``
   * - DGD of T/2 at 0, 22.5 and 45 degrees and +100 and -100 ppm
     - ``dgd_half_psp0``, ``dgd_half_psp22``, ``dgd_half_psp45``, and
       their ``_b`` cases in ``make test-dgd``, which together run the
       twelve cases of the matrix, ``acq_dgd_*``,
       ``make test-py``
       (``test_dgd_half_holds``), ``test_osd_dgd_matrix.py``
   * - a leaf that goes dark with noise beats and returns at another
       sampling offset
     - ``dark_return``
   * - a tracking leaf that fades below the noise for less than the
       loss-of-lock rules
     - ``fade_track``
   * - a slip on a pilot
     - ``unit-osd_cpr``, ``corner_slip_pilot``
   * - a gap that splits a phase-search window
     - ``unit-osd_cpr``, ``model_cpr``, ``corner_long_gaps``
   * - DGD of T/2 with both principal states equally excited
     - ``unit-osd_tr`` (offset learned from centroid reports alone),
       ``corner_dgd_half``
   * - DGD of T/2 with the initial spike on the wrong sample parity
     - ``unit-osd_upd`` (spread flag), ``unit-osd_ctx`` (restart),
       ``unit-osd_tr`` (parity turn), ``fxp_dgd_half_parity``,
       ``fxp_dgd_half_parity_128`` (known issue 6)
   * - 50 krad/s before and after a DGD of T/2, input rotator off and on
     - ``unit-osd_mimo``, ``model_mimo``, ``fxp_rot50k_before_dgd``,
       ``fxp_rot50k_after_dgd``, ``fxp_rot50k_before_dgd_rot``,
       ``fxp_rot50k_after_dgd_rot``, ``fxp_rot50k_after_16qam_full``
       (known issue 2)
   * - modulation change, reset and two tracking at once
     - ``corner``
   * - a leaf that never converges, a leaf that goes dark
     - ``backoff``, ``iso_sweep_c0`` to ``iso_sweep_c3``
   * - elastic-buffer overflow and a starved lane
     - ``unit-osd_tr`` (phase 3), ``buf_error``, ``sync_flush`` (overflow in
       SYNC after frame lock), ``sync_flush_repeat`` (an overflow in every
       attempt)
   * - loss of lock with a superframe about to open, input lost just after
       a ``sof`` beat
     - ``lol_cut``, ``held_sof``
   * - the rest of a cut superframe arriving after its closing beat
     - ``held_sof``, ``cut_tail``
   * - the first superframe after frame lock begun before the estimate
     - ``miss_limit_offset``

6 Builds
========

CI runs the top-level tests of ``dv/tests/top.list`` on the three builds
below, and the sweep builds of ``dv/tests/sweep_ci.list`` (one subcarrier,
P = 8, 21 taps at the lead bound; three subcarriers, P = 2, 15 taps with
the least lead; four subcarriers, P = 2, 9 taps with three-cycle slots).
``make test-sweep`` adds the five builds of ``dv/tests/sweep.list``, which
bring 13, 17 and 19 taps. Every sweep build runs ``smoke`` and an
acquisition to TRACK with every unit and the chained model checked.
``make test-dgd`` runs the held-lock tests of the second half of the DGD
matrix (``dv/tests/dgd.list``) on the reduced build, about 35 s each.
``make test-acq`` runs the lone acquisitions and the held data at DGDs near
T/2 and at a roll-off of 0.29 of ``dv/tests/acq.list`` on the default
build, 10 to 40 s each, of which
``dgd_axes_shift_c0``, ``dgd_axes_shift_c1`` and ``acq_dgd_return_c1`` also
run in CI from ``dv/tests/top.list``. The unit testbenches cover P = 2, 4
and 8 and 7, 11, 17 and 21 taps between them.

.. list-table:: Top-level builds
   :header-rows: 1

   * - Build (NSC, P, taps)
     - Tests
   * - 4, 8, 11 (default)
     - ``smoke_full``, ``reset_mid_traffic_full``, ``acq_four_full``,
       ``ber_16qam_full``, ``acq_four_dgd_full``, the lone and four-at-once
       acquisition tests of the default build, ``dgd_axes_shift_c0``,
       ``dgd_axes_shift_c1``, ``acq_dgd_return_c1``
   * - 4, 2, 7
     - ``acq_four``, ``acq_four_r1``, ``acq_four_r2``, the isolation sweep,
       ``corner``, ``resets``, ``dark_return``
   * - 2, 4, 7
     - every other top-level test

Note that the reduced builds take fewer symbols per engine round than the
default build, because a round has a fixed number of cycles and a beat
carries ``P`` symbols. A reduced build therefore acquires in fewer symbols,
so the default build has acquisition tests of its own, alone and four at
once.

A case name ``<case>-r<k>`` in the test list is the named case with every
channel seed moved by 10,000 ``k``. ``run_top.py`` makes it in the build
folder, at the length given by ``+case_superframes`` (10 superframes
unless given).

7 Top-level results
===================

The figures below were measured by ``make test-top`` (``run_top.py``) on
the tests named. Run times are wall-clock seconds of one core on a shared
machine, with two tests running at a time, and leave out the build. The
four-subcarrier build with P = 2 and 7 taps takes about 8 minutes of one
core to build.

.. list-table:: Acquisition, QPSK at 14 dB, symbols from enable to TRACK
   :header-rows: 1

   * - Test
     - Build
     - Symbols
     - Target
     - Run time
   * - ``acq_lone``
     - 2, 4, 7
     - 14,268
     - 32,768
     - 2 s
   * - ``acq_lone_r1``
     - 2, 4, 7
     - 16,656
     - 32,768
     - 3 s
   * - ``acq_lone_r2``
     - 2, 4, 7
     - 13,272
     - 32,768
     - 1 s
   * - ``acq_four``
     - 4, 2, 7
     - 16,476 to 25,524
     - 65,536
     - 7 s
   * - ``acq_four_r1``
     - 4, 2, 7
     - 16,474 to 25,522
     - 65,536
     - 7 s
   * - ``acq_four_r2``
     - 4, 2, 7
     - 14,088 to 24,678
     - 65,536
     - 7 s

Every realization of a case keeps its header positions, so the times of
different seeds lie close together.

The acquisition tests of the default build are listed below, at its
register reset (CMA steps 5 and 4, settle count 200, DD count 400).

.. list-table:: Acquisition on the default build, symbols from enable to TRACK
   :header-rows: 1

   * - Test
     - Channel
     - Symbols
     - Target
     - Run time
   * - ``acq_dgd_half_full_c0``
     - QPSK, 14 dB, DGD T/2
     - 27,728
     - 32,768
     - 7 s
   * - ``acq_dgd_035_full_c3``
     - QPSK, 14 dB, DGD 0.35 T
     - 23,648
     - 32,768
     - 7 s
   * - ``acq_singular_full_c0`` to ``c3``
     - singular Jones matrix, QPSK at 14 and 16 dB, 16QAM at 18 and
       20 dB
     - 22,984 to 26,456
     - 32,768
     - 5 to 7 s
   * - ``acq_four_full``
     - four QPSK, 14 dB
     - 24,840 to 31,968
     - 65,536
     - 12 s
   * - ``acq_four_dgd_full``
     - four QPSK, 14 dB, one at DGD T/2
     - 28,496 to 34,320
     - 65,536
     - 10 s
   * - ``acq_four_qpsk_dgd_full``
     - four QPSK, 14 dB, two at DGDs of 0.31 and 0.40 T
     - 24,744 to 44,936
     - 65,536
     - 16 s
   * - ``acq_four_16qam_full``
     - four 16QAM, 18 to 20 dB
     - 31,120 to 41,032
     - 65,536
     - 16 s

The other new tests are listed below with their outcome.

.. list-table:: Isolation, reset and register tests
   :header-rows: 1

   * - Test
     - Build
     - Outcome
     - Run time
   * - ``iso_sweep_c0``, ``iso_sweep_c1``, ``iso_sweep_c2``
     - 4, 2, 7
     - pass, streams bit-identical in both variants
     - 38 to 47 s
   * - ``iso_sweep_c3``
     - 4, 2, 7
     - pass, streams bit-identical in both variants
     - 46 s
   * - ``iso_sweep_mod``
     - 4, 2, 7
     - pass, streams bit-identical across modulation changes of the
       other contexts
     - 31 s
   * - ``corner``
     - 4, 2, 7
     - pass, every stream matches the chained model, and the soft reset
       ends the superframe being sent without opening the next
     - 24 s
   * - ``resets``
     - 4, 2, 7
     - pass, the reset in an access phase passes, the soft reset of every
       context cuts no superframe, and a read in the second cycle after
       each TLAST finds CMA with no wait state and a beat on the lane
     - 55 s
   * - ``backoff``
     - 2, 4, 7
     - pass, five BACKOFF periods of 4, 8, 16, 16 and 16 rounds, each
       ending at the expected round tick, and TRACK 14,624 symbols after
       the dark leaf returns
     - 16 s
   * - ``sync_thresh``
     - 2, 4, 7
     - pass, a threshold above 64 blocks frame sync
     - 6 s
   * - ``lol_irq``
     - 2, 4, 7
     - pass, four losses raise the cause, the fourth with ``lol_count``
       held at 65,535 by a force (known issue 27)
     - 3 s
   * - ``buf_error``
     - 2, 4, 7
     - pass, the starved lane keeps TRACK with no flag, the buffer
       overflows after 23,065 cycles of back-to-back beats at -100 ppm,
       one flagged record, one loss of lock, TRACK again 17,700 symbols
       later, the neighbour's streams bit-identical in both runs
     - 126 s
   * - ``iso_mod``
     - 2, 4, 7
     - pass, one QPSK record and then 16QAM records, the gain kept across
       the change (0x3F40, then 0x3E9D), no loss of lock, the neighbour's
       streams bit-identical in both runs
     - 33 s

The tests of the rules for whole superframes, the miss limit, the
watchdog, the edge retry and the buffer error in SYNC are listed below
with their outcome. ``sent_check.py`` also checks every whole superframe
on the stream dumps, except in ``wd_lower`` and ``sync_flush_repeat``.

.. list-table:: Receiver rule tests
   :header-rows: 1

   * - Test
     - Build
     - Outcome
     - Run time
   * - ``lol_cut``
     - 2, 4, 7
     - pass, each context loses lock once at a superframe end, no LLR
       beat follows that TLAST, the next record (uncut, in FOE) comes
       2,100 and 2,098 cycles after it, and four whole superframes each
       are in TRACK with a BER of 0
     - 11 s
   * - ``held_sof``
     - 2, 4, 7
     - pass, three stops, each closed by the watchdog with one closing
       beat and one record, no superframe opened by the held ``sof`` beat,
       TRACK again 14,276 to 17,412 symbols after each return
     - 23 s
   * - ``miss_limit_low``
     - 2, 4, 7
     - pass, the first records in TRACK have 35 and 30 header matches and
       no header miss, four records in TRACK each, ``lol_count`` 0
     - 10 s
   * - ``sync_flush``
     - 2, 4, 7
     - pass, the buffer overflows after 16,086 cycles of back-to-back beats
       at -150 ppm and the context enters BACKOFF, TRACK 5,400 symbols
       after ``SNR_THRESH`` returns to 0x0A00, two whole superframes with
       128 header matches
     - 16 s
   * - ``corner_edge_rs8_dgd``
     - 2, 4, 7
     - pass, five whole superframes per context, in TRACK with 128 header
       matches and a BER of 0
     - 14 s
   * - ``wd_lower``
     - 2, 4, 7
     - pass, the closing beat and ``irq`` come 3 and 4 cycles after the
       write that lowers the limit, as 2 and 3 cycles after a count that
       reaches an unchanged limit, and the pending disable applies
     - 5 s
   * - ``corner_edge_retry_race``
     - 2, 4, 7
     - pass, the estimate 0x0FE01000 (channel 0x0FE047D4) is written
       during an input pause of 159 cycles and the header placed with 14
       beats in the first miss period, TRACK 9,800 symbols later on the
       estimate, three whole superframes with 128 header matches and a
       BER of 0
     - 8 s
   * - ``corner_edge_retry_mark``
     - 2, 4, 7
     - pass, the header placed with 3 beats in the first miss period, one
       miss mark dropped by the sync (``mark_flushed`` 1), TRACK 9,836
       symbols after the pause on the estimate, three whole superframes
       with 128 header matches and a BER of 0
     - 8 s
   * - ``corner_edge_retry_hold``
     - 2, 4, 7
     - pass, 9 beats of the header before the placed one lost, the placed
       header's sync in the cycle the hold rises ignored
       (``hold_ignored`` 1), BACKOFF on the retry word 0xEFE00000, the next
       estimate held back and ended by ``ACQ_WINDOW`` 1 with its write
       pending at the CMA entry (``entry_dropped`` 1), TRACK 26,720
       symbols after the pause, three whole superframes with 128 header
       matches and a BER of 0
     - 14 s
   * - ``corner_edge_retry_eval``
     - 2, 4, 7
     - pass, 8 beats lost, the placed header's evaluation dropped under
       the hold (``hold_dropped`` 1), BACKOFF on the retry word, TRACK at
       the next attempt 50,760 symbols after the pause, three whole
       superframes with 128 header matches and a BER of 0
     - 12 s
   * - ``miss_limit_offset``
     - 2, 4, 7
     - pass, the first records in TRACK are unframed at 12.35 and 15.45 dB
       against ``SNR_THRESH`` 16 dB, four records in TRACK each,
       ``lol_count`` 0
     - 7 s
   * - ``cut_tail``
     - 2, 4, 7
     - pass, both cuts have one flagged record, and the next records, in
       FOE and in TRACK after a frame lock that moved the end, come 4,600
       and 6,292 cycles after the cut superframe's ``sof`` beat
     - 9 s
   * - ``sync_flush_repeat``
     - 2, 4, 7
     - pass, the buffer overflows after 16,986 and 15,288 cycles of
       back-to-back beats at -150 ppm, each time into BACKOFF with
       ``failures`` from 0 to 1 and 1 to 2, ``lol_count`` 0
     - 15 s

The held data of 16QAM at 14 dB and a roll-off of 0.29 (``make test-acq``,
default build, one context alone) is listed below. Each test fixes its
enable line and seed, the conditions under which the tracker's former
centre gain held one polarization of subcarriers 0 to 2 at a BER of 0.24
to 0.34 in every superframe. Each sends four whole superframes in TRACK,
five for subcarrier 3. The BER is that of the worse polarization.

.. list-table:: Held data at a roll-off of 0.29
   :header-rows: 1

   * - Test
     - First superframe sent (cycle)
     - BER per superframe
     - Header matches
     - Outcome
   * - ``rolloff_16qam_c0``
     - 3,968
     - 0.016, 0.017, 0.014, 0.014
     - 128 in each
     - pass
   * - ``rolloff_16qam_c1``
     - 3,440
     - 0.032, 0.019, 0.015, 0.015
     - 128 in each
     - pass
   * - ``rolloff_16qam_c2``
     - 3,610
     - 0.020, 0.016, 0.013, 0.013
     - 128 in each
     - pass
   * - ``rolloff_16qam_c3``
     - 2,215
     - 0.013, 0.013, 0.013, 0.019, 0.011
     - 128 in each
     - pass

The fade test is listed below with its outcome. With the tracker
accumulators saturating at 24 bits instead of 19, the same case gives a
BER of 0.065 (X) and 0.067 (Y) in superframe 10 and an SNR of 8.72 dB in
its record, so the test fails.

.. list-table:: Fade test
   :header-rows: 1

   * - Test
     - Build
     - Outcome
     - Run time
   * - ``fade_track``
     - 2, 4, 7
     - pass, TRACK held with no loss of lock, records of superframes 8 and
       9 at 4.15 and 3.41 dB with 67 and 26 header matches, superframe 10
       at a BER of 0.026 (X) and 0.028 (Y) with 91 header matches and
       13.56 dB, then 17.2 to 17.4 dB. Subcarrier 1's streams were
       bit-identical to a separate run without the fade, which the test
       does not repeat
     - 21 s

8 Coverage
==========

Every unit and top-level build counts line and branch coverage of the RTL
and the cover points of the plan, and every run keeps its own count file.
``make coverage`` merges them after ``make test`` and checks the totals
against 90% of lines and branches and every cover point hit. A cover point
listed in ``dv/coverage/known.tsv`` is reported but does not fail the
check, and a line left out of the totals needs a line and a reason in
``dv/coverage/exclusions.tsv``, which is empty.

The cover points are bound into ``osd_top`` by ``dv/tb/osd_cover.sv`` and
watch context 0, which stands for every context. They are listed below.

.. list-table:: Cover points
   :header-rows: 1

   * - Group
     - Points
   * - lock states
     - every transition of the lock state machine, including loss of lock
       from TRACK, entry to and exit from BACKOFF and a disable in TRACK,
       and a clear of an active context
   * - scheduler
     - a served slot, an idle slot, a slot table taken at slot 0
   * - engine commands
     - initialise, apply-frequency
   * - acquisition
     - an estimate that passes, one that fails, one at the spectrum edge,
       a header miss, a frame sync, a sync with X/Y swap, a sync with a
       quadrant offset, a singularity check and a singularity found
   * - lane events
     - a closed superframe, a passing SNR window, a watchdog expiry, a slip
       correction, an elastic-buffer error
   * - ports
     - a soft reset, an LLR beat with TLAST, a status beat, an APB error,
       ``irq``

The totals of the last run are 91.5% of lines and 94.8% of branches, with
33 of 33 cover points hit (``make coverage``).

