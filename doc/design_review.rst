=====================
osd design review
=====================

1 Review of the plan
====================

Before design work the plan was given to reviewers who had no part in it,
with the requirements and nothing else. They worked concrete cases through
it and reported the faults they could show. The table below keeps each
failing case, its severity, the fix that went into the specification and the
test or run that covers it.

.. list-table:: Findings of the first review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The engine took the CPR phase a fixed number of cycles after each
       window, but the CPR latency is fixed in beats. A gap inside the
       lookahead paired a beat's windows with the previous beat's phase on
       about 5% of DD updates at P = 8 (20% at P = 2).
     - serious
     - Windows carry context, beat index and NCO epoch and are paired with
       the CPR export of the same beat. An unpaired entry is dropped and
       that cycle makes no update.
     - ``unit-osd_upd`` (missing partners, wrong-epoch references), ``make formal`` (``osd_upd_cap.pair``, ``osd_upd_cap.pair_jump``)
   * - 2
     - The acquisition budget left out RDE and the SNR check before TRACK,
       so a lone context needed about 29,800 symbols before its first RDE
       update.
     - serious
     - SYNC runs RDE and DD while the header search waits, and TRACK is
       qualified by a 1,024-symbol SNR window after frame lock.
     - ``unit-osd_ctx`` (SYNC exit), ``unit-osd_demap`` (short windows), ``acq_lone``, ``acq_lone_r1``,
       ``acq_lone_r2``, ``acq_all``, ``acq_four``, ``acq_four_r1``, ``acq_four_r2``, ``acq_four_full``
   * - 3
     - With 3% of a tracking context's symbols, the engine alone loses about
       0.5 dB at 50 krad/s.
     - serious
     - One-tap 2x2 polarization tracker in ``osd_cpr``, adapted every beat.
     - ``unit-osd_cpr`` (tracker), ``fxp_rot50k_pair`` (penalty on the RTL and the model),
       ``make test-py`` (tracking penalty, known issue 5)
   * - 4
     - The frame-sync slip dropped samples ahead of an NCO that advanced per
       output sample, a carrier phase step of 2.8 rad at +350 MHz.
     - serious
     - The NCO derotates input samples ahead of the elastic buffer, and a
       pi pilot error is corrected as two pi/2 steps.
     - ``unit-osd_tr`` (directed slip, no phase step), ``unit-osd_cpr`` (a pi jump gives two corrections)
   * - 5
     - A context that lost lock at +300 MHz and came back at -300 MHz saw an
       aliased estimate on every retry.
     - serious
     - Every entry to CMA clears the NCO acquisition word, the CPR frequency
       integrator, the unwrapper and the tracker. The estimate is absolute.
     - ``unit-osd_tr`` and ``unit-osd_cpr`` (``cma_entry`` clears in mid-traffic),
       ``corner_relock_sign`` (lock lost at -250 MHz, regained at +250 MHz)
   * - 6
     - A tracking context whose input stopped never reached another
       superframe boundary and could not be reset or disabled.
     - serious
     - Input watchdog. An OFF context or one whose watchdog has expired
       applies its shadow set at once.
     - ``unit-osd_tr`` (watchdog), ``unit-osd_regs`` (copy of an OFF or watchdog-expired context), ``unit-osd_demap`` (closing beat on the watchdog),
       ``backoff`` (a dark leaf returns and acquires), ``iso_sweep_c0`` to ``iso_sweep_c3`` (outages)
   * - 7
     - A dark lane held the shared frequency estimator, so the next context
       missed its window.
     - serious
     - Hard cycle limit per service. Leaving CMA or FOE, or a clear, drops
       the request or service in the same cycle, and a clear wins.
     - ``unit-osd_acq`` (limit on a dark lane, clear during a service, clear meeting a request),
       ``backoff`` and ``iso_sweep_c0`` to ``iso_sweep_c3`` (dark, reset and never-converging leaves beside acquiring ones)
   * - 8
     - A bank load forbidden while a swap was pending either stalled every
       context or moved onto another context's cycle.
     - serious
     - Post-slot work at fixed cycles after the slot. A load that cannot be
       made is skipped and the next slot's load carries the taps.
     - ``unit-osd_upd`` (loads only when allowed, skipped loads), ``unit-osd_mimo`` (loads at forbidden times), ``make formal`` (``osd_mimo_bank.bank``)
   * - 9
     - At +Rs/8 the fourth-power line sits on the Nyquist bin, and a wrong
       sign leaves an invisible Rs/4 residual.
     - serious
     - Edge flag within one bin of Nyquist, and one Rs/4 move and retry
       after a failed header search.
     - ``unit-osd_acq`` (edge flag at Rs/8), ``make test-py`` (``edge_rs8`` on the model), ``corner_edge_rs8``
       (retry and lock on the RTL, known issue 18)
   * - 10
     - Owners decided three slots ahead were too late for short slots, and a
       context entering TRACK kept spare slots already decided.
     - minor
     - Lead of ``lead`` slots sized from the pairing latency, table and caps
       changed at the decision for slot 0, and eligibility checked again at
       slot start.
     - ``unit-osd_ctx``, ``make formal`` (``osd_ctx_sched``), ``acq_n1_p8_t21`` (lead at the bound),
       ``smoke_n4_p2_t9`` (three-cycle slots)
   * - 11
     - After a reset the master taps were zero, a fixed point of CMA.
     - minor
     - Initialise on every entry to CMA.
     - ``unit-osd_ctx`` (init on every CMA entry), ``unit-osd_upd`` (init command)
   * - 12
     - The NCO step and the tap rotation of a new frequency estimate landed
       at different times, giving tens of bad CMA updates.
     - minor
     - Apply-frequency rotates the taps and writes the NCO in one cycle, and
       windows of an old NCO epoch are dropped.
     - ``unit-osd_upd`` (apply-frequency with old-epoch windows)
   * - 13
     - A shadow write in the cycle of the boundary copy had no defined
       outcome, and the slot table could straddle a round.
     - minor
     - Shadow writes are refused while APPLY is pending, and the table has
       its own APPLY taken at the decision for slot 0.
     - ``unit-osd_regs`` (PSLVERR while APPLY is pending, table APPLY), ``resets`` (a write in the
       ``reset_req`` cycle lands)
   * - 14
     - Port behaviour after the rise of ``rst_n`` was undefined.
     - minor
     - Reset synchronizer behind a wrapper, with the release latency and the
       start of the round counter specified.
     - ``unit-osd_regs``, ``reset_mid_traffic`` and ``resets`` (an access and a beat in the first cycle
       after each reset)
   * - 15
     - Before frame lock the pilot check made false pi/2 corrections about
       every 256 symbols.
     - minor
     - The pilot rule is off until frame lock.
     - ``unit-osd_cpr`` (pilot rule only on framed beats), ``corner_slip_pilot``, ``corner_edge_rs8``,
       ``corner_long_gaps`` (no correction before frame lock)
   * - 16
     - At the place-and-route size the engine dominates and the whole block
       is far beyond what routes on the flow machines.
     - minor
     - Layout runs unit by unit, with the engine as its own run. At the
       default size every unit but ``osd_ctx`` and ``osd_regs`` is above
       the 40,000 cells of one layout run: per instance ``osd_tr``
       571,735, ``osd_mimo`` 1,132,622, ``osd_cpr`` 1,207,101,
       ``osd_demap`` 123,613, ``osd_upd`` 1,407,718, ``osd_acq`` 782,058,
       ``osd_ctx`` 9,779 and ``osd_regs`` 9,724 cells. At the layout size
       the block has 95,335 flops, so its units are laid out as pieces.
     - ``make synth-unit`` (implementation document, sections 4 and 8),
       ``make gl-netlist``

2 Second review
===============

A second reading of the plan against the requirements gave the cases below.
Each entry gives the outcome on the design as it stands.

.. list-table:: Findings of the second review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - At DGD of T/2 with equal excitation, X and Y can converge one symbol
       apart. The two headers then appear one symbol apart and one common
       slip cannot align both.
     - serious
     - The header search finds each polarization's position separately, and
       a one-symbol difference is removed by the engine's row-shift command
       before the common slip.
     - ``unit-osd_acq`` (headers one symbol apart, shift then sync); at the top level the row shift
       runs only on impaired cases
   * - 18
     - The only SNR window that admitted a context to TRACK could close
       before its taps had converged, so four 16QAM contexts acquiring
       together could miss the target.
     - serious
     - The window starts once frame lock and the DD update count are both
       reached, and restarts until it passes or the acquisition window
       expires.
     - ``unit-osd_ctx`` (window restarts), ``acq_all``
   * - 19
     - A one-tap tracker cannot follow a rotation that occurs after the DGD,
       because the residual crosstalk is then dispersive.
     - serious
     - Three-tap tracker (finding 26), which cancels part of it.
     - ``unit-osd_cpr``, known issue 7
   * - 20
     - An input outage ended an LLR superframe without TLAST, so a FEC
       framing on TLAST decoded the next superframe misaligned.
     - serious
     - An early end sends one closing beat with TLAST, ``cut`` set and no
       payload, followed by the status record.
     - ``unit-osd_demap`` (closing beats on clear and watchdog)
   * - 21
     - A round-robin pointer that moved once per round gave all spare slots
       of a round to one context.
     - serious
     - The pointer moves at every spare grant. Only the table and caps wait
       for the decision for slot 0.
     - ``unit-osd_ctx``, ``make formal`` (``osd_ctx_sched``)

3 Findings of bring-up and proof
================================

Bring-up of the whole block and the formal proofs found the faults below in
the design as first built. Each changed a unit document, so each is listed
here with the same columns.

.. list-table:: Findings of bring-up and proof
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - The engine's error energy was the power of the CMA error, which does
       not separate a converged 16QAM context from one at low gain, and a
       converged QPSK context at 14 dB sat above the settle threshold. No
       context left CMA.
     - serious
     - In CMA and RDE the energy is taken from the radius distance, and the
       settle threshold and engine steps were set from measurements.
     - ``unit-osd_upd``, ``acq_lone``, ``acq_all``
   * - 23
     - The phase of each diagonal term of the polarization tracker was
       invisible to the tracker's own error, because the carrier phase is
       estimated after the tracker. The engine's references followed it and
       the phase ran away, so the SNR collapsed after SYNC.
     - serious
     - The imaginary part of each diagonal term is never adapted, so the
       row phase is left to the phase estimate.
     - ``unit-osd_cpr``, ``model_cpr``, ``acq_all``, ``llr_vs_model``
   * - 24
     - After the frame-lock jump of ``beat_idx`` a reference from before
       the jump could pair with a window from after it that had the same
       beat index and NCO epoch.
     - serious
     - The capture buffer also matches the ``framed`` tag bit, which the
       frame-lock preset sets with the jump.
     - ``make formal`` (``osd_upd_cap.pair_jump``)

4 Review of the landed design
=============================

A review of the landed RTL, testbench and flow against the requirements,
and the work that followed it, gave the cases below. The same columns are
used, and a case that is still open names its entry in the known-issues
list.

.. list-table:: Findings of the review of the landed design
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - At a DGD of T/2 with both principal states equally excited and a
       sampling offset of 100 ppm, the Gardner error of both polarizations
       vanishes. The tap centroid only kicked the phase, so the loop
       integrator never learned the offset and the taps walked off centre.
     - serious
     - The centroid is a second error input of the loop, with its own
       proportional and integral gains (``cent_kp``, ``cent_ki``). The
       phase margin at one report per served slot is given in the
       ``osd_tr`` unit document.
     - ``unit-osd_tr`` (offset of +100 and -100 ppm learned from centroid
       reports alone); ``corner_dgd_half`` still fails (known issue 6)
   * - 26
     - A polarization rotation after a DGD of T/2 leaves dispersive
       crosstalk behind the engine's lag, which a one-tap tracker cancels
       only in part.
     - serious
     - The tracker is a three-tap symbol-spaced 2x2 filter, adapted every
       beat, one symbol behind the beat so that the latency in beats is
       unchanged.
     - ``unit-osd_cpr`` (known three-tap crosstalk, beat edges with gaps);
       ``fxp_rot50k_after_dgd`` still fails (known issue 7)
   * - 27
     - One LLR scale served both modulations. At the default about 5% of
       16QAM LLRs were zero, and a modulation change needed a second write
       at the same boundary.
     - minor
     - One scale per modulation in each context's shadow set, 1.0 for QPSK
       and 4.0 for 16QAM by default.
     - ``unit-osd_demap``, ``unit-osd_regs``, ``iso_sweep_mod``,
       ``ber_16qam``
   * - 28
     - Each unit model was driven by the RTL's own inputs, so an error in
       what passes between units, or two units wrong in the same way, was
       not seen by the scoreboard.
     - serious
     - The scoreboard compares every LLR and status beat with a chained
       model of the whole block, driven only by the input ports, the APB
       transfers and reset.
     - every top-level test
   * - 29
     - Synthesis of ``osd_mimo`` at the default size reached 1.4 million
       generic cells and did not finish, so the block had never been timed.
     - serious
     - One slice module per output symbol and polarization, synthesized
       once, with three real products per complex tap.
     - ``unit-osd_mimo``, ``model_mimo``, ``make synth-unit UNIT=osd_mimo``
   * - 30
     - The engine's capture buffer held about 79 kbit of flops at the
       default build.
     - minor
     - Window storage in RAMs behind ``osd_ram_1r1w``, tags and references
       in flops, read in the issue cycle.
     - ``unit-osd_upd``, ``make formal`` (``osd_upd_cap.*``), ``smoke``
   * - 31
     - The header-search threshold was a constant, and the loss-of-lock
       interrupt was raised from its counter, so none was raised once the
       counter saturated.
     - minor
     - Context register ``SYNC_THRESH``, and a one-cycle loss-of-lock event
       that sets the interrupt.
     - ``unit-osd_acq``, ``unit-osd_regs``, ``unit-osd_ctx``,
       ``sync_thresh``, ``lol_irq``
   * - 32
     - CI took about an hour on eight cores, so it would not land within
       its time limit on a two-core machine.
     - serious
     - Fixed for the limit, not for the aim. Unit tests and mutants share
       one set of flags with unoptimized C++, the slow-path files of the
       top-level builds are compiled unoptimized, builds and tests share
       one pool of job tokens, the equivalence proofs run outside CI and
       one sweep build left the CI list. Two cores take about 85 minutes.
     - ``make ci`` timed on two and six cores, README section 4.2 (known
       issue 29)
   * - 33
     - After a closing beat the scoreboard took no model beat, so every
       later beat of that lane was compared one beat late.
     - minor
     - The closing beat is taken from the model like any other.
     - ``iso_sweep_c3``, ``resets``
   * - 34
     - The models of ``osd_cpr`` and ``osd_demap`` took the control set
       only on an epoch change, not at a superframe start, and disagreed
       with the RTL at a modulation change.
     - minor
     - The models take the control set at a ``sof`` beat, as the unit
       documents say.
     - ``corner``, ``iso_sweep_mod``
   * - 35
     - A soft reset of a tracking context whose next superframe follows
       TLAST without a gap clears the context in the cycle of the next
       ``sof`` beat, so a closing beat and a cut status record follow a
       superframe that had already ended.
     - minor
     - Fixed. ``osd_ctx`` shows a pending clear (``ctl.clear_pending``),
       and ``osd_demap`` opens no superframe while it is high, so the
       superframe being sent ends with its TLAST and the clear follows.
     - ``unit-osd_ctx``, ``unit-osd_demap`` (next ``sof`` right after
       TLAST, and after gaps), ``resets``, ``corner``
   * - 36
     - A build that meets the lead rule with short slots (four contexts,
       P = 2, three-cycle slots) cannot acquire with the reset register
       values, because the acquisition window of 64 rounds is shorter than
       a superframe.
     - minor
     - Fixed. The reset value of ``ACQ_WINDOW`` is
       ``ceil(8192 / (SLOT_CYCLES * P))`` rounds, which spans the symbols
       of 64 rounds of the default build.
     - ``unit-osd_regs``, ``acq_n4_p2_t9``, ``acq_lone_n4_p2_t9``
   * - 37
     - After a singularity the orthogonalize command mirrored the X row
       about the middle of the tap array. At 7, 11, 15 and 19 taps the
       middle lies one tap after the centre, so the Y output came one
       symbol late, the header search asked for a row shift, and both
       rows ended two taps off centre and lost the frame in TRACK.
     - serious
     - The mirror is about the centre tap, and Y taps whose mirror lies
       outside the row are zero (``osd_upd`` unit document).
     - ``unit-osd_upd``, ``corner_pol_singular``
   * - 38
     - The chained model's ``osd_ctx`` never turned the header search's
       row shift into ``cmd.shift_row``, and the probe compared that field
       with zero, so every case with a row shift parted the model from
       the RTL.
     - minor
     - The model copies ``hdr_shift`` in SYNC before frame lock, as the
       ``osd_ctx`` unit document says, and the probe compares it.
     - ``corner_pol_singular`` on the former orthogonalize rule (two row
       shifts, no mismatch), ``fxp_rot50k_after_dgd``
   * - 39
     - The BER check decided a zero LLR as bit 0. With the 16QAM LLR
       scale of 4.0 about 1.7% of the bits have a zero LLR, which moved
       the effective decision threshold and flattered a receiver whose
       gain sits a little low, by about 0.3 dB.
     - minor
     - A zero LLR counts as half an error.
     - ``ber_16qam`` (known issue 3)
   * - 40
     - The second attempt at a DGD of T/2 showed that the tap centroid
       cannot replace the Gardner error there: the taps follow a timing
       step far too slowly, and the right taps at this DGD hold their
       centroid off zero, so the integral path learns a false clock
       offset.
     - serious
     - Not fixed after two attempts. The miss and the best figure of a
       study with a 2x2 timing detector are listed.
     - ``dgd_half_psp0``, ``dgd_half_psp22``, ``dgd_half_psp45``,
       ``corner_dgd_half`` (known issues 6 and 30)
   * - 50
     - The X/Y row shift at frame sync always delayed the earlier row, so a
       row that already sat late could end two taps from the edge of the
       span.
     - minor
     - The direction follows the held tap centroid against the middle of
       the span: the early row is delayed, or the other row advanced
       (``osd_upd`` unit document, section 7.2). ``acq_dgd_psp22_c1``
       still misses, with both rows on the centre tap (known issues).
     - ``unit-osd_upd`` (delays and advances against its model),
       ``acq_dgd_psp0_c0``, ``test_model`` (C++ self-test, outside CI)
   * - 51
     - At a DGD of exactly T/2 the in-phase clock tone averages to zero, so
       the initial spike's sample parity is decided by noise. On the wrong
       parity CMA settles with each row spread over several taps (45
       degrees) or with the outputs one symbol apart (0 and 22.5 degrees),
       and 16QAM loses 1.2 dB against the same case at DGD 0.
     - serious
     - The floating-point receiver restarts CMA once on the other parity
       when a row's largest tap holds less than 3/4 of its energy halfway
       to the settle count. The RTL does not have the check yet (known
       issues).
     - ``make study-dgd``, ``test_osd_cases.py`` (``dgd_half``)
   * - 52
     - A reference taken while the phase error is already part of the way
       to pi/4 agrees and becomes the new reference phase, which hides the
       crossing that follows, so the slip is corrected by the counted rule
       and not repaired.
     - minor
     - None yet (known issues).
     - ``unit-osd_cpr`` (slips about the reference symbol),
       ``corner_slip_repair``

5 Review of the timing detector and 16QAM gain change
======================================================

The summed Gardner error has no slope at a DGD of T/2, so the timing
detector of ``osd_tr`` was replaced by the clock-tone matrix of both
polarizations, and the 16QAM levels of ``osd_demap`` were referred to the
measured output gain. The changed plan was reviewed in the same way as the
first plan, and the cases below were fixed in it before the RTL was changed.
The reviewer found no fault in the gain-referenced 16QAM levels. The
decision-directed estimate settles within 0.1% of the MMSE gain, belongs to
one lane and is also measured in QPSK superframes.

.. list-table:: Findings of the detector review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 41
     - With the XY and YX Gardner products taken separately, their
       anti-correlation biased the determinant negative, so near the lock
       point its argument read about half a turn with a random sign until
       the window passed about 170 symbols. A window long enough to beat the
       bias could not follow 100 ppm. Complex diagonal terms also picked up
       the carrier offset.
     - serious
     - The tone matrix is the Hermitian-symmetric C = D - j(G + G^H)/2,
       accumulated over 256 symbols by default (``osd_tr`` unit document,
       sections 7.1 and 7.2).
     - ``unit-osd_tr``, ``model_tr``, ``test_osd_dgd_matrix.py``,
       ``test_dgd_half_holds``, ``acq_dgd_*``, ``acq_350_ppm_c0``,
       ``acq_350_ppm_c1``
   * - 42
     - A tracking leaf went dark while the channelizer kept sending noise
       beats. On noise the argument of the determinant is uniform and full
       scale, so the integrator random-walked to about 100 ppm and the
       returning leaf started outside lock-in.
     - serious
     - Windows whose determinant is below ``2^-ted_det_shift`` of the
       squared window energy are not used, the integrator is clamped at
       152.6 ppm, and every entry to CMA restarts it from its last value
       in TRACK. The threshold alone does not separate noise from signal
       at 256 symbols (known issues), so the clamp and the restart carry
       the protection.
     - ``dark_return``, ``unit-osd_tr`` (clamp and restart)
   * - 43
     - The detector adds about 28·P real multipliers per lane, and a
       determinant of 30-bit accumulators spans more than 60 dB, beyond a
       small CORDIC and one multiplier per pipeline stage.
     - minor
     - The entries go to a common exponent, and one shared 16 x 16
       multiplier per lane forms the determinant, the squared energy and
       the squared trace in 13 steps per window.
     - ``unit-osd_tr``, ``model_tr``, ``make synth-unit UNIT=osd_tr``
   * - 44
     - With lock points every sample, even samples on symbol centres held at
       half the locks only, so a fixed initial spike sat off the symbol
       centre. At the first CMA entry no window had been measured, and the
       loop locked on the other parity from the spike.
     - minor
     - At CMA entry the spike goes to the parity given by the sign of
       Re tr D (``ted_parity``). Before SYNC a window with a strong trace
       drives the loop through the trace turned by that parity, so the
       first lock agrees with the spike. The centroid counts only the part
       off the nearest whole tap.
     - ``unit-osd_tr``, ``unit-osd_upd``, ``acq_half_symbol_c0``,
       ``acq_half_symbol_c1``, ``acq_lone``

6 Review of the slip repair and the input rotator
==================================================

Quarter-turn slips of the phase search reached the FEC as bursts of up to
100 symbols, and a rotation after a DGD of T/2 cost 1.8 dB because the
symbol-spaced tracker cannot make a half-symbol delay. The plan added a
look-ahead slip repair in ``osd_cpr`` and an input rotator at the head of
``osd_mimo``. The changed plan was reviewed in the same way, and the cases
below were fixed in it before the RTL was changed. The reviewer found no
fault caused by a phase-search window of 64 symbols other than a longer
slip transition, which the crossing log handles, and none in isolation,
because the delay line, the log and the rotator belong to one lane. The
unit-test cases named below are those of ``tb_osd_cpr`` (``osd_cpr`` unit
document, section 12).

.. list-table:: Findings of the slip repair and rotator review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 45
     - A slip was first located at the last step of the unwrapper's branch
       count. With the carrier phase just above the estimator's wrap the
       branch dithers, so a slip at symbol 100 with its last step at 124 was
       repaired only from 124, and a slip whose error passed pi/4 before the
       pilot but reached the wrap after it was not repaired at all.
     - serious
     - The unwrapper keeps its phase at the last agreeing reference and logs
       where the error against it crosses +-pi/4 and +-3pi/4. Only a
       crossing in the error's direction lets one reference confirm and
       repair a slip.
     - ``unit-osd_cpr`` (mid-period case near the wrap),
       ``corner_slip_repair`` (known issues)
   * - 46
     - The repair ended at the pilot, but the pilot decision lands two
       cycles later, after up to 23 more symbols had been derotated on the
       slipped branch, so the output phase stepped three times and the
       result depended on the gaps. A step in the pilot's own beat fell in
       neither period's log.
     - serious
     - Each log covers exactly the 32 symbols that end with its reference.
       The correction lands at the first symbol of the beat K beats after
       the reference's beat, the repair runs to that symbol, and the delay
       line holds 32 + K P symbols (K = 1).
     - ``unit-osd_cpr`` (before the reference, reference beat and gap
       cases), ``model_cpr``, ``llr_vs_model_16qam``,
       ``corner_slip_pilot``
   * - 47
     - The pilot period is 96 symbols across a superframe boundary, so a
       slip at symbol 8,170 confirmed at pilot 64 found symbols 8,170 to
       8,191 and the header already gone, with a header miss.
     - serious
     - Once the frame is locked, header symbols 0 and 32 are references
       too, so the period is 32 symbols everywhere and the delay line keeps
       its size.
     - ``unit-osd_cpr`` (superframe-end case)
   * - 48
     - The input rotator was to be built only if a study showed that it
       removed most of the 1.8 dB, but a polarization scrambler after the
       fiber's DGD is the usual test of the 50 krad/s requirement, and the
       fixed-point test cannot see a loss that the floating-point model
       shares.
     - serious
     - The input rotator is part of the design, with its step and leak from
       registers and set on the floating-point model. It does not follow
       50 krad/s after the DGD at its specified error (known issues), and
       the register reset leaves it off.
     - ``unit-osd_mimo``, ``osd_mimo_bank``, ``model_mimo``, ``make
       study-rot``, ``fxp_rot50k_after_dgd_rot`` (known issues)
   * - 49
     - A pi error was to be corrected as two quarter turns, but with one log
       entry per direction two slips at symbols 100 and 115 left 100 to 114
       a quarter turn off and put a pi jump into the repaired phase. A pi
       error also has no sign of its own, and a wrong sign leaves the phase
       2 pi off and kicks the frequency tracker.
     - serious
     - A pi error is confirmed only with both crossings of one direction
       logged, one quarter turn from each, and its sign comes from the
       unwrapped phase against the reference phase. Otherwise the counted
       rule applies.
     - ``unit-osd_cpr`` (two-slip, pi-down and pi-up cases)

7 Review of the parity restart and the rotator gradient
========================================================

Two changes were added to the plan for a DGD of T/2. CMA restarts once on
the other sample parity when a row of the taps is spread halfway to the
settle count, because the clock tone cannot tell the parities apart at
that DGD. The input rotator takes its gradient through the taps ``C - 1``
to ``C + 1`` instead of the centre tap alone, because it did not follow 50
krad/s after the DGD. Both were reviewed from the unit documents before
the RTL was changed, with the cases below worked on the floating-point
receiver. The reviewer found the widths and stages of the spread flag and
of the new gradient sound, found no false restart at DGD 0 on six seeds,
and found the precedence of the restart against the singularity check,
the expiry and the clear sound. The last two rows come from comparing the
floating-point receiver with the fixed-point chain on the DGD cases and
the RTL's slips with the receiver's.

.. list-table:: Findings of the parity restart and rotator gradient review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 53
     - A restart discards every update made before the check, at least 400
       at a settle count of 800. A lone QPSK subcarrier at 14 dB, DGD T/2
       and 45 degrees reached TRACK at 35,328 symbols against 27,336
       without the restart, and three of six restarted 16QAM seeds took
       35,336 to 43,376 symbols.
     - serious
     - None in this revision. A settle count of 128 makes a restart
       cheap and the restarted 16QAM seeds reach TRACK after 27,328 to
       27,656 symbols, but at 128 the RTL misses the lone target on
       ``acq_dgd_psp22_c1``, so ``CMA_UPDATES`` keeps its reset of 800.
       On the RTL at 800 the restart shortened acquisition on
       ``dgd_half_psp22`` subcarrier 0 (known issues).
     - ``acq_dgd_*``, ``dgd_half_psp0``, ``dgd_half_psp22``,
       ``dgd_half_psp45``, ``test-py``
   * - 54
     - Reports of slots served before the ``init`` command executes still
       count toward the settle count, so with ``cma_updates`` of 32 the
       singularity check read taps of the old parity and FOE began after
       about 13 updates on the new one. The same holds after any entry to
       CMA when half the settle count is 16 or less.
     - minor
     - None. At most the reports of slots already served are counted, a
       small part of the 128 updates of the register reset (known issues).
     - ``unit-osd_ctx``
   * - 55
     - The interface specification said that CMA on the wrong parity
       settles with each row spread over two taps, but at 0 and 22.5
       degrees the rows end one symbol apart instead.
     - minor
     - The text says that a row can be spread. The check does not catch
       those two angles (known issues).
     - document only
   * - 56
     - The three-tap gradient at the former setting (step 7, leak 8) left
       1.34 and 1.73 dB after the DGD at 20 dB, and stronger steps cost
       the rotation before the DGD up to 1.3 dB.
     - serious
     - With three taps the leak can fall to 12 at no more than 0.02 dB on
       a static channel, which leaves 0.24 and 0.44 dB after the DGD. The
       same setting costs 0.85 and 0.50 dB before the DGD, against 0.35
       and 0.40 dB with the rotator off, so the register reset leaves the
       rotator off (known issues).
     - ``make study-rot``, ``unit-osd_mimo``, ``model_mimo``,
       ``fxp_rot50k_after_dgd_rot``, ``fxp_rot50k_before_dgd_rot``
   * - 57
     - In five of the twelve cases of the DGD matrix the row shift leaves
       row Y on tap ``C + 2``, where 4 to 17 % of its energy falls in the
       three gradient taps, so the Y output barely reaches ``R``.
     - moderate
     - None. Taps centred on each row's peak need the peak from
       ``osd_upd`` and 288 multipliers instead of 192 (known issues).
     - none
   * - 58
     - The floating-point receiver took its first output sample at input
       sample 0 where ``osd_tr`` takes input sample 1, settled CMA after
       128 updates against 800, and scaled its engine steps by the tap
       count, which ``osd_upd`` does not. On the DGD cases the RTL reached
       TRACK two to four superframes after it, which the fixed-point
       penalty counted as loss.
     - serious
     - The receiver starts on input sample 1 and runs the register reset
       steps, and the fixed-point penalty runs it at the test's settle
       count (known issues).
     - ``make study-fxp``, ``fxp_rot50k_after_dgd``, ``corner_dgd_half``
   * - 59
     - The unwrapper took every raw step of exactly pi/4 as -pi/4, which
       the floating-point receiver alternates. An excursion of the
       estimate to the far side of its range and back then lost a quarter
       turn, and the RTL made 59 corrections where the same lanes with
       alternating ties made 34.
     - serious
     - Alternating ties were not taken, because with them
       ``acq_dgd_psp22_c1`` missed its header in the first attempt and the
       lone target. The unwrapper keeps its tie rule, and a tie adds nothing
       to the frequency detector (row 62).
     - ``ber_16qam_full``, ``acq_dgd_psp22_c1``

8 Review of the receiver defect mends
=====================================

Probes at the ports found the faults of rows 60 to 67 in the landed design,
each with a channel or register sequence that broke the interface
specification or the requirements. The mends were written into the unit
documents and then reviewed from the documents alone by a reviewer who had
no part in them. The reviewer worked same-cycle meetings of the new rules
through cycle by cycle (a loss of lock beside a superframe opening, a
watchdog expiry beside an entry to CMA, a buffer error beside a frame lock
or a window pass, an NCO epoch step beside a header find, a tie at the
first beat after an unwrapper reset, a WATCHDOG write beside an expiry) and
recomputed the lane latency, which is unchanged. Rows 68 to 73 are that
review's findings, and all were mended.

.. list-table:: Findings of the receiver defect review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 60
     - A loss of lock counted at a superframe end, or an elastic-buffer
       error in mid-superframe, let the next superframe open on its
       ``track`` tag and go out whole from the re-initialized receiver with
       38 to 43 % of its bits wrong. A held ``sof`` beat after a watchdog
       expiry did the same while the context was in CMA.
     - serious
     - A superframe opens only while the context is in TRACK, and every
       entry to CMA ends an open superframe with a closing beat.
     - ``unit-osd_demap``, ``lol_cut``, ``held_sof``, ``buf_error``
   * - 61
     - ``miss_limit`` 0 or 1 lost the lock at the first superframe end
       after every entry to TRACK, because that superframe was opened by
       the free-running ``sof`` before frame lock and its header count
       covered no header.
     - serious
     - A superframe counts as framed only when every beat had frame lock,
       and only a framed superframe raises a header miss.
     - ``unit-osd_demap``, ``unit-osd_ctx``, ``miss_limit_low``
   * - 62
     - On a 16QAM channel with rotation after a DGD, ties of the
       unwrapper (raw steps of exactly pi/4, taken as -pi/4) walked the
       frequency integrator by 4 MHz, and the context stayed in TRACK with
       57 to 66 slip corrections per superframe and a BER of 17 %.
     - serious
     - A tie adds nothing to the frequency detector input. The unwrapped
       phase keeps the tie rule.
     - ``unit-osd_cpr`` (tie phase). The top-level channel did not recur
       on 192 channels (known issues).
   * - 63
     - At the Rs/8 edge the header search restarted at the entry to SYNC
       on beats derotated with the word before the estimate, missed the
       header, and the Rs/4 retry then framed on beats still derotated
       with the right word: TRACK a quarter rate off.
     - serious
     - The search accepts and counts only beats of the lane's current NCO
       epoch and restarts at an epoch step.
     - ``unit-osd_acq``, ``corner_edge_rs8_dgd``
   * - 64
     - An elastic-buffer error in SYNC kept the frame position found
       before the flush, and the context entered TRACK on it.
     - moderate
     - A buffer error in SYNC fails the attempt (row 71).
     - ``unit-osd_ctx``, ``sync_flush``
   * - 65
     - A ``WATCHDOG`` lowered below the running count never expired, so a
       tracking context with no input kept its superframe open and a
       pending disable waited.
     - moderate
     - The count saturates at the limit and the expiry holds until a beat
       arrives, also when the limit is raised.
     - ``unit-osd_tr``, ``wd_lower``
   * - 66
     - ``a_apb_access_stable`` required PWDATA to be stable in read
       transfers, and ``a_within_limit`` failed when ``FOE_LIMIT`` was
       lowered under a running service, both on legal input.
     - minor
     - PWDATA and PSTRB are checked in write transfers only, and a service
       whose age reaches the limit must end or be lost in that cycle.
     - ``unit-osd_regs``, ``unit-osd_acq``
   * - 67
     - Acquisition missed the lone and four-at-once targets on the default
       build at a DGD of up to T/2 and through the singular Jones matrix,
       where a lone context gets a quarter of the engine updates per symbol
       of P = 2.
     - serious
     - See the known issues for the figures of this revision.
     - ``acq_*_full``
   * - 68
     - At the Rs/8 edge with the estimate right, a header straddling the
       end of the miss period gave a miss, the Rs/4 retry was queued, and
       the search then found the header on the right word before the retry
       was written: frame lock and TRACK on a word Rs/4 off.
     - serious
     - ``osd_ctx`` holds the search (``search_hold``) from the retry to its
       ``freq_done``, and the miss period is 8192/P + 64/P + 1 beats, the
       least that evaluates every header position. A miss in the cycle of a
       sync is ignored.
     - ``unit-osd_ctx``, ``unit-osd_acq``, ``corner_edge_rs8``
   * - 69
     - The first superframe after frame lock took its SNR partly from
       beats of CMA and FOE and could raise ``snr_low`` in TRACK.
     - moderate
     - Only a framed superframe raises ``snr_low``.
     - ``unit-osd_demap``, ``miss_limit_low``
   * - 70
     - After a closing beat the tail of the cut superframe still ended it
       at its last beat with a second status record.
     - moderate
     - A cut superframe ends once, and its tail ends nothing until the next
       ``sof`` beat (assertion ``a_end_once``).
     - ``unit-osd_demap``, ``lol_cut``, ``held_sof``
   * - 71
     - A buffer error in SYNC sent the context to CMA, which restarted the
       acquisition window, so a leaf overflowing repeatedly in SYNC never
       backed off.
     - moderate
     - A buffer error in SYNC is a failed attempt, with BACKOFF and the
       exponential backoff.
     - ``unit-osd_ctx``, ``sync_flush``
   * - 72
     - A pending Rs/4 retry, orthogonalization or row shift survived an
       entry to CMA and could be written in CMA or FOE.
     - minor
     - ``cma_entry`` drops the context's pending ``apply_freq``, ``orth``
       and ``shift_row`` commands in ``osd_upd``.
     - ``unit-osd_upd``
   * - 73
     - A loss of lock counted at a superframe's last beat let the next
       ``sof`` beat open one cycle before ``cma_entry`` closed it, a stub
       of one beat and a closing beat.
     - minor
     - ``osd_demap`` opens no superframe in a cycle with ``ctl.lol`` high.
     - ``unit-osd_demap``, ``lol_cut``

9 Review of the row shift, superframe end and return mends
==========================================================

Probes at the ports found the faults of rows 74, 75 and 78 in the landed
design. The chained model, written from the unit documents, showed the
fault of row 74 as well, so its cause lay in the specification of the
engine and not in the RTL. Each mend was written into its unit document
and reviewed from the documents alone by a reviewer who had no part in it.
For the window rule of row 74 the reviewer worked a command beside
in-flight updates, two contexts' commands in consecutive slots, the parity
restart and every build of the sweep lists (3 to 16 slot cycles, a lead of
3 to 15, 7 to 21 taps, P of 2, 4 and 8), and recomputed the DD updates that
one command costs: 51 to 61 for a lone context of the default build, 20 to
24 with four at once, and at most 171 at a lead of 15, against a DD count
of 200 to 400. No fault was found in it. Rows 76, 77 and 79 were found
while the mends were made, and row 80 by the model.

A frame lock at the evaluation that names a row shift was also designed
and reviewed for the acquisition time (row 81), but it was not taken.

.. list-table:: Findings of the row shift, superframe end and return review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 74
     - 16QAM at 18 dB, a DGD of T/2 with the principal states on the
       polarization axes, one context of the default build alone: after
       the ``shift_row`` of SYNC the shifted row's output, which carries
       the leading polarization, tracked with 24 to 37 % of its bits wrong
       while the other stayed at 0.05 to 0.2 %. The status showed 12.7 to
       13.6 dB, 60 to 80 slip corrections and 64 to 128 header matches, so
       no loss-of-lock rule fired. The engine's DD updates after a tap
       change used windows that ``osd_mimo`` had equalized with the old
       bank, whose references are decisions on the old output. For a
       shifted row that output lies one symbol from the engine's own, so
       the updates pulled the row back towards its old taps and it settled
       in a mixture of two symbols.
     - serious
     - ``osd_upd`` takes DD updates only from current windows. A command
       or the tap write of an apply-frequency marks the context stale and
       every window it has buffered not current, the next load arms the
       bank it writes, and the first window of that bank ends the stale
       period (``osd_upd`` unit document, section 7.5, assertion
       ``a_issue_current``). CMA and RDE are unchanged.
     - ``unit-osd_upd`` (DD through a row shift, peak error energy 41
       against 18,804 before), ``osd_upd_cap.iso``,
       ``dgd_axes_shift_c0`` and ``c1``, ``dgd_axes_shift_c2`` and ``c3``
       (``make test-acq``), ``dgd_half_psp0_b`` (``make test-dgd``), and
       each polarization of every whole superframe held to a BER of 0.05
       by ``sent_check.py`` and ``hold_check.py``
   * - 75
     - A frame-lock preset just after the free-running LAST beat, which had
       ended a superframe in SYNC, let the LAST beat of the preset count
       end the next superframe with no ``sof`` beat between the two ends,
       and ``a_end_once`` stopped the simulation although the streams were
       as specified (3 of 458 default-build runs).
     - moderate
     - A beat begins a count when it has ``sof`` set or its ``beat_idx``
       is not one more than that of the previous valid beat, and
       ``a_end_once`` requires such a beat between two ends. A clear that
       cuts a superframe no longer excuses the next end (``osd_demap``
       unit document, sections 7.2 and 9).
     - ``unit-osd_demap`` (preset after LAST, preset onto LAST),
       ``model_demap``
   * - 76
     - A preset inside the tail of a cut superframe would have made the
       LAST beat of the preset count a tail beat, so that superframe would
       have ended with no ``sf_closed`` and no status record.
     - minor
     - The tail ends at the first beat that begins a count.
     - ``unit-osd_demap`` (preset inside a tail), ``test_model``
   * - 77
     - The superframe and gain accumulators of ``osd_demap`` restart only
       at a ``sof`` beat, so the status record and the gain update of a
       superframe begun by a preset also cover the beats of the superframe
       before it.
     - minor
     - None. The behaviour is specified (``osd_demap`` unit document,
       sections 4.3 and 6.1) and that superframe is never framed, so it
       raises no header miss or low SNR. Known issue 57.
     - reasoning, not run
   * - 78
     - A leaf that tracked with its clock 100 ppm fast came back 100 ppm
       slow after four superframes of noise beats (QPSK at 14.8 and 15.6
       dB, DGD of 0.43 and 0.46 T): TRACK after 86,112 and 71,568 symbols
       from the return and once none in 131,048, against 32,768. Every
       entry to CMA loaded the timing integrator with its last TRACK
       value, 200 ppm from the returned leaf, and the loop does not pull in
       from there while CMA settles near a DGD of T/2.
     - serious
     - ``osd_tr`` restarts the integrator and ``DELTA`` from zero at every
       entry to CMA, so every attempt starts at most 100 ppm from the leaf,
       as a first enable does (``osd_tr`` unit document, sections 7.7 and
       7.8, interface 11.1).
     - ``unit-osd_tr`` phase 8, assertion ``a_restart_from_zero``,
       ``acq_dgd_return_c1``, ``acq_dgd_return_c0`` to ``c3`` (``make
       test-acq``), ``dark_return``
   * - 79
     - A leaf that returns in the middle of an attempt after a long spell
       of noise beats meets an integrator that has walked on noise in CMA.
       On the chained model 2 of 32 returns after 8 superframes of noise
       and 6 of 32 after 15 superframes missed 32,768 symbols.
     - moderate
     - None in this revision. The loop integrates noise windows at the
       acquisition gains. Known issue 56.
     - chained-model study outside the make targets
   * - 80
     - The README gave 7 of 672 lone misses of ``make study-acq`` where
       the tree measured 9, and known issue 50 listed 8 of those 9.
     - minor
     - The README and known issue 50 give the figures of this revision
       once and alike.
     - ``make study-acq``
   * - 81
     - Every acquisition whose header search finds the two outputs one
       symbol apart waits a superframe or more in SYNC for a find with the
       rows aligned (``make study-acq``: ``dgd_half_psp22`` subcarrier 0
       framed 16,312 symbols after SYNC, TRACK at 37,552).
     - major
     - Open. Locking the frame at the evaluation that names the shift,
       with the shift direction chosen there and carried in the command,
       cut the lone misses of the chained model from 8 to 5 of 672. It
       entered TRACK a superframe before the floating-point receiver and
       raised the fixed-point penalty of ``fxp_rot50k_after_dgd``,
       ``fxp_rot50k_after_dgd_rot`` and ``fxp_rot50k_before_dgd_rot`` on
       subcarrier 0 to 0.81, 0.43 and 0.33 dB mean, against 0.15, 0.11 and
       0.10 dB without it, so it was not taken. Known issue 50.
     - ``make study-acq``, the three penalty cases of ``make test-top``

10 Review of the tracker centre gain
====================================

A probe at the ports found the fault of row 82 in the landed design, and the
chained model showed it too, so its cause lay in the specification. The
engine and the hand-over to RDE and DD were studied first (rows 85 and 86),
and no change there removed the fault. The mend was made in ``osd_cpr`` and
reviewed from the unit documents and the RTL change by a reviewer who had
no part in it. The reviewer worked QPSK rows, the change from CMA to SYNC,
the engine's DD gain beside the tracker gain, reset and ``cma_entry``, a
row of noise alone, the loop gain and its stability bound at P of 2, 4 and
8, and 50 krad/s, and found no fault in them. Rows 83, 84, 87 and 88 are
the reviewer's findings.

.. list-table:: Findings of the tracker centre gain review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 82
     - 16QAM at 14 dB, a roll-off of 0.29, zero linewidth and a fixed real
       rotation, one context of the default build alone: in 3 to 5 of 96
       channels the context enters TRACK and holds it with one
       polarization 25 to 34 % wrong. That engine output sits at a gain of
       about 0.8, the phase search with its fixed levels wanders on it,
       and the engine's DD update from those decisions keeps the row weak.
       The tracker's centre gain, adapted against the input, settled at
       the least-squares gain and followed the decisions down.
     - serious
     - The real part of the centre diagonal is adapted against the
       engine reference, so it settles at an unbiased gain and rises when
       the decisions are poor (``osd_cpr`` unit document, sections 4.3 and
       4.5). The floating-point receiver follows the same rule.
     - ``rolloff_16qam_c0`` to ``c3`` (``make test-acq``),
       ``unit-osd_cpr``, ``model_cpr``
   * - 83
     - A row whose input goes dark for two superframes, shorter than the
       loss-of-lock rules, wound its accumulator far past the range of the
       applied tap, and with the reference as operand the windup started
       sooner and ran about nine times faster. After the return the row
       stayed at the wrong scale (output gain above 1.3 for 331 beats in a
       tracker-alone study).
     - moderate
     - The accumulators saturate at the 19-bit range of the applied taps
       (``osd_cpr`` unit document, section 4.3).
     - ``fade_track``, which fails with 24-bit accumulators
   * - 84
     - One channel of 96 at 14.4 dB still enters TRACK with one
       polarization at a BER of 0.13 in its first superframe, recovering
       over four superframes.
     - major
     - None in this revision. The row is weakened in the engine before
       SYNC. Known issue 59.
     - chained-model study outside the make targets
   * - 85
     - A 16QAM context in CMA takes 16 same-signed updates from the QPSK
       header in one slot, so its row gain dips by 10 to 30 % once per
       superframe and can be carried into SYNC by an apply-frequency.
     - moderate
     - None. The engine cannot tell the header before frame lock. Known
       issue 60.
     - chained-model probe
   * - 86
     - The first window of a new NCO epoch can mix samples of the old and
       the new frequency word against taps already rotated for the new
       word.
     - minor
     - None. No effect was measured. Known issue 61.
     - chained-model probe
   * - 87
     - The BER of the RTL with the new centre gain was not measured when
       the change was made, and ``ber_16qam_b`` subcarrier 0 then missed
       the target at 0.53 dB with one unrepaired slip.
     - moderate
     - None beyond the measurement. Over 64 realizations on the chained
       model the new gain lowers the mean and the worst penalty. Known
       issues 3 and 63.
     - ``make test-top`` (BER cases)
   * - 88
     - Stale text: the loop gain formula of the tracker named only the
       input symbol, the demapper document gave the output gain of the
       least-squares tracker, and the 16-symbol reference-beat case of the
       unit testbench had been replaced rather than kept.
     - minor
     - The documents give the new gain, and the unit testbench keeps the
       16-symbol case, whose missing repair it reports as known (known
       issue 47), beside the 24-symbol case.
     - ``unit-osd_cpr``
