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
     - Acquisition on the RTL is tested on AWGN cases only. The impaired
       cases (carrier offset, phase noise, DGD, rotation, sampling offset,
       the Rs/8 edge and the singularity) are not run at the top level.
     - Case files exist (``dv/tests/gen_cases.py``), the tests are not in
       the list yet.
   * - 2
     - Fixed-point penalty of 0.3 dB against the floating-point model is not
       measured.
     - The comparison of the two receivers on the same samples is not built.
   * - 3
     - 16QAM BER within 0.5 dB of theory at 1e-2 is not measured on the
       RTL.
     - On the floating-point model the penalty is 0.47 dB, which leaves
       almost no margin for the fixed-point loss. 16QAM now has its own LLR
       scale with a reset value of 4.0, chosen from the demapper arithmetic
       (``osd_demap`` LLRs, SNR and stream framing, section 4.2), so far fewer of its LLRs are
       zero than at the former shared scale of 1.0. The effect on BER is
       not measured.
   * - 4
     - On the floating-point model CMA settles after about 976 updates,
       against the allowance of 800 (``test_allowances_at_14db``).
     - Settle threshold and step not yet tuned together.
   * - 5
     - On the floating-point model the tracking penalty at 50 krad/s is about
       0.6 dB (``test_tracking_penalty_50krad``).
     - The one-tap tracker removes only part of the engine's lag.
   * - 6
     - At DGD of T/2 the timing loop drifts and frame lock is lost on the
       floating-point model (``dgd_half``, ``rot50k_after_dgd``).
     - The Gardner error summed over both polarizations vanishes at T/2 for
       any principal-state angle, and the tap-centroid term moves too slowly
       to hold the timing.
   * - 7
     - A polarization rotation after the DGD leaves dispersive crosstalk
       that a one-tap tracker cannot cancel.
     - Open. A short symbol-spaced tracker is the likely fix.
   * - 8
     - The chained model of the scoreboard is compared with the LLR and
       status streams only. APB read data, PSLVERR and ``irq`` are not
       compared with it, and it has no interrupt causes.
     - The model of ``osd_regs`` covers what the streams depend on
       (active sets, copies, soft reset, slot table). Reads and PSLVERR are
       checked against fixed values by ``smoke`` and
       ``reset_mid_traffic`` only.
   * - 9
     - The unit reference classes of the unit testbenches were written by
       the designer of each unit.
     - They are independent of the RTL only through the unit document. The
       C++ models of every unit, ``osd_regs`` included, are independent.
   * - 10
     - The engine's capture buffer holds about 79 kbit of flops at the
       default build.
     - Each window waits about 34 cycles for its reference. A RAM behind a
       wrapper would be smaller.
   * - 11
     - Resolved. The header search threshold was a constant (48 of 64).
     - It is now the context register ``SYNC_THRESH`` with a reset value of
       48, and ``make unit-osd_acq`` checks thresholds of 47, 48 and 64
       against headers with 47, 48, 63 and 64 matches.
   * - 12
     - Resolved. The loss-of-lock interrupt was raised from the counter, so
       none was raised once it saturated.
     - It is now raised from the one-cycle event ``sts[c].lol``.
       ``make unit-osd_regs`` checks it with a saturated counter, and
       ``make unit-osd_ctx`` checks the event against its model, with the
       counter of one context held saturated for half of the run.
   * - 13
     - ``corner`` and ``iso_sweep_mod`` fail. At the first superframe after
       a context changes modulation, ``osd_cpr`` and its C++ model differ:
       ``ft_word`` first, then the equalized symbols and references of
       beats 0 and 1, then the LLRs. In ``corner`` (context 0 to 16QAM at
       the superframe where its leaf turns to 16QAM) the first difference
       is at cycle 21,023, in ``iso_sweep_mod`` it follows every modulation
       change of a tracking context.
     - Open. The isolation comparison itself holds in ``iso_sweep_mod``.
       The ``osd_cpr`` document does not say which beat's ``mod16`` the
       phase estimate of a window that straddles the change uses, so it is
       not yet known whether the RTL or the model is at fault. The
       isolation sweep at every position runs without the modulation
       change (``+iso_no_mod``) until this is settled.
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
     - The floating-point model keeps the free phase of the polarization
       tracker's diagonal that the RTL no longer adapts.
     - The model's tracking penalty (entry 5) may change once it follows.
   * - 17
     - ``iso_sweep_c3`` fails in its second variant, although the chosen
       context's streams match the reference. The watchdog of muted
       context 2 closes its open superframe with a closing beat at cycle
       17,221, which the port carries and the ``osd_demap`` model also
       gives. The scoreboard checks a closing beat by the stream rules and
       returns before it takes the model's beat, so that beat stays queued
       and every later beat of lane 2 is compared one beat late (cycle
       33,892, port ``sof`` beat, queued closing beat). ``resets`` shows
       the same on lane 1 after the closing beat of entry 19.
     - A testbench fault in the scoreboard's LLR check, which must take
       and compare the model's beat for a closing beat too. The other
       three positions pass because no closing beat is followed by more
       beats on a compared lane.
   * - 18
     - The row-shift path from the header search through ``osd_ctx`` to
       the engine, and the Rs/4 retry at the spectrum edge, are not run at
       the top level.
     - Each part is tested in its own unit testbench only.
   * - 19
     - ``resets`` fails. A soft reset of a tracking context is copied at
       an ``osd_tr`` boundary, while the LLR stream still sends the
       previous superframe. When the next superframe's ``sof`` beat follows
       its TLAST without a gap, that beat is sent, and the clear then
       closes the new superframe with a closing beat. At the ``osd_demap``
       output of lane 1, TLAST is in cycle 28,805, ``ctl.clear`` and the
       next ``sof`` beat in 28,806 and the closing beat in 28,807, followed
       by a status record with ``cut`` set and ``sf_count`` 1.
     - The interface specification (section 11.4) clears the context when
       the superframe being sent ends, so no superframe should be opened
       and cut. The ``osd_ctx`` rule (clear in the cycle after
       ``llr_open`` is low) and the ``osd_demap`` closing-beat rule give
       exactly this, and the ``osd_demap`` model agrees with the RTL, so
       the unit documents, the models and the RTL must follow the
       interface specification. Contexts whose superframes are separated
       by an input gap pass.
   * - 20
     - ``sync_thresh`` and ``lol_irq`` fail on this branch. ``SYNC_THRESH``
       (context offset 0x2C) is not mapped, and with ``lol_count`` held at
       65,535 the fourth loss of lock sets no loss-of-lock cause (entries
       11 and 12).
     - The tests follow the register changes that are being added. The
       first three losses of ``lol_irq`` pass. Saturation is reached by a
       force on the ``osd_ctx`` counter output, not by 65,535 losses.
   * - 21
     - The four-at-once target is held on the default build for one
       channel realization only (``acq_four_full``). The three
       realizations of ``acq_four`` run on four subcarriers with P = 2,
       which gets more engine rounds per symbol than P = 8.
     - More default-build seeds were left out to keep CI time down.
