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
     - ``acq_lone``, ``acq_all``, ``isolation`` and ``llr_vs_model`` fail
       at the top level.
     - Contexts do not reach TRACK within the targets on the RTL yet.
   * - 2
     - Fixed-point penalty of 0.3 dB against the floating-point model is not
       measured.
     - Needs contexts tracking at the top level (entry 1).
   * - 3
     - 16QAM BER within 0.5 dB of theory at 1e-2 is not measured on the
       RTL.
     - Needs contexts tracking at the top level (entry 1). On the
       floating-point model the penalty is 0.47 dB, which leaves almost no
       margin for the fixed-point loss.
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
     - The C++ model does not yet cover ``osd_upd``, ``osd_ctx``,
       ``osd_acq`` and ``osd_regs``.
     - The lane units are checked bit for bit, the shared units only by
       their own unit testbenches.
   * - 9
     - The unit reference classes of the unit testbenches were written by
       the designer of each unit.
     - They are independent of the RTL only through the unit document. The
       C++ lane models are independent.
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
     - Needs contexts tracking at the top level (entry 1).
   * - 14
     - Coverage (``make coverage``) is not built.
     -
   * - 15
     - The default build is not synthesized and timed end to end yet.
     -
