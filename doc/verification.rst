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
       SNR and short windows
   * - ``unit-osd_upd``
     - NSC 2, 7 taps
     - slots, pairing with missing and old-epoch references, commands,
       clears in mid-slot, post-slot loads, swaps and reports, CMA and DD
       convergence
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
known-issues list. Every top-level test also runs the probes, which compare
every unit but ``osd_regs`` with its C++ model in every cycle. The tests
are listed below.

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
   * - ``isolation``
     - a tracking context's LLR and status streams compared bit for bit
       between two runs that differ only in what the other contexts do
   * - ``llr_vs_model``, ``llr_vs_model_16qam``
     - every LLR and status beat against the model
   * - ``model_tr``, ``model_mimo``, ``model_cpr``, ``model_demap``
     - one lane unit alone against its C++ model, through states the top
       level reaches only after acquisition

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
     - not measured yet
   * - 16QAM BER, zero linewidth
     - within 0.5 dB of AWGN theory at 1e-2
     - ``make test-py`` (model), RTL not measured yet
   * - lone acquisition
     - 32,768 symbols or fewer
     - ``make test-py`` (model), ``acq_lone`` (RTL)
   * - four at once
     - 65,536 symbols or fewer
     - ``make test-py`` (model), ``acq_four_full`` (RTL)
   * - isolation
     - bit-identical LLR and status streams
     - ``isolation``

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
     - concurrent assertions in ``osd_ctx``, ``isolation``, proof in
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
       model)
   * - polarization singularity
     - ``unit-osd_acq`` (check), ``make test-py`` (``pol_singular`` on the
       model)
   * - a slip on a pilot
     - ``unit-osd_cpr``
   * - a gap that splits a phase-search window
     - ``unit-osd_cpr``, ``model_cpr``
   * - modulation change, reset and two tracking at once
     - not built yet

6 Builds
========

CI runs the default build (four subcarriers, P = 8, 11 taps) in
``smoke_full``, ``reset_mid_traffic_full`` and ``acq_four_full``, and the
reduced build of two subcarriers, P = 4 and 7 taps, in the other top-level
tests. The unit
testbenches cover P = 2, 4 and 8 and 7, 11, 17 and 21 taps between them.
