=====================================
osd interface specification
=====================================

1 Design
========

``osd_top`` receives ``NSC`` subcarriers from the channelizer and returns, for
each one, a stream of 6-bit max-log LLRs and one status record per superframe.
Each subcarrier has a lane of line-rate logic (``osd_tr``, ``osd_mimo``,
``osd_cpr``, ``osd_demap``) and a context in each shared unit (``osd_upd``,
``osd_acq``, ``osd_ctx``, ``osd_regs``). In this document a context and its
lane have the same index ``c``.

The block has one clock ``clk`` and one asynchronous active-low reset
``rst_n``. The lane data path has no backpressure. Input beats carry a valid
only, and both output streams are AXI4-Stream without TREADY.

The arithmetic of each unit, to the bit, is given in the unit documents
(``doc/units``). This document gives what is visible at the ports and
registers, the rules that join the units, and the outcome of requests that
meet on one resource.

2 Build parameters
==================

All build parameters are fields of ``osd_pkg::osd_cfg_t``, passed to every
module as the parameter ``CFG``. The shipped build is the default.

.. list-table:: Build parameters
   :header-rows: 1

   * - Field
     - Default
     - Range
     - Meaning
   * - ``nsc``
     - 4
     - 1 to 4
     - subcarriers, one lane and one context each
   * - ``p``
     - 8
     - 2, 4, 8
     - symbols per beat
   * - ``ntaps``
     - 11
     - 7 to 21, odd
     - T/2-spaced taps per butterfly filter
   * - ``slot_cycles``
     - 16
     - 1 to 16
     - engine cycles per scheduler slot
   * - ``lead``
     - 4
     - 1 to 15
     - slots between an owner decision and the start of its slot

``lead`` times ``slot_cycles`` must be at least the engine pairing latency of
section 9.3. An elaboration assertion in ``osd_upd`` checks it.

3 Ports
=======

The ports of ``osd_top`` are listed below. Widths use ``N`` for ``CFG.nsc``
and ``P`` for ``CFG.p``. Every input is sampled on the rising edge of
``clk``. Every output is driven from a register, except ``prdata``,
``pready`` and ``pslverr``, which are decoded in the APB access phase so
that a transfer completes with zero wait states.

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - block clock, 400 MHz on the reference flow
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready, low while the block is in reset
   * - ``pslverr``
     - out
     - 1
     - APB4 error (section 10.3)
   * - ``in_valid``
     - in
     - N
     - input beat valid, one bit per subcarrier
   * - ``in_x``, ``in_y``
     - in
     - N x 2P x 18
     - X and Y samples, 2 per symbol, sample 0 oldest, I in bits 17:9 and Q
       in bits 8:0, two's complement
   * - ``llr_tvalid``
     - out
     - N
     - LLR stream valid
   * - ``llr_tdata``
     - out
     - N x 48P
     - LLRs (section 7)
   * - ``llr_tuser``
     - out
     - N x (P+3)
     - ``{cut, sof, mod16, payload[P-1:0]}`` (section 7)
   * - ``llr_tlast``
     - out
     - N
     - last beat of a superframe
   * - ``sts_tvalid``
     - out
     - N
     - status stream valid
   * - ``sts_tdata``
     - out
     - N x 128
     - status record (section 8)
   * - ``sts_tlast``
     - out
     - N
     - high with every status beat
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of all enabled pending causes

The channelizer delivers 6.25 GS/s per subcarrier and polarization, two
samples per symbol at 3.125 GBd, so at ``P`` = 8 and 400 MHz a beat arrives
in 97.7% of the cycles on average. The leaf's symbol clock is within
±100 ppm of 3.125 GBd. A longer run of back-to-back beats than the elastic
buffer of ``osd_tr`` absorbs overflows it, which is an elastic-buffer error
(section 11.4). At +100 ppm the buffer absorbs a run of about
``(4P - 3) / (2P * 10^-4)`` cycles (18,100 at ``P`` = 8) when the run
starts with the buffer at its fullest in normal traffic.

4 Frame format
==============

A superframe has 8,192 symbols per polarization. Symbols 0 to 63 are the
header. Every symbol whose index is a multiple of 32, from 64 on, is a pilot,
so a superframe has 254 pilots per polarization. All other symbols are
payload, QPSK or Gray-mapped 16QAM as chosen for the context.

Header and pilot symbols are QPSK points on the corners of the 16QAM grid.
With the symbol code ``{b_i, b_q}``, the point is
``(b_i ? -3D : +3D) + j (b_q ? -3D : +3D)``. QPSK payload uses the same
points. The 16QAM payload maps two bits to each of I and Q as below, with the
first bit of each pair the more significant.

.. list-table:: Gray map per dimension
   :header-rows: 1

   * - Bits
     - Level
   * - 00
     - +3D
   * - 01
     - +D
   * - 11
     - -D
   * - 10
     - -3D

The 16QAM bits of one symbol are sent in the order ``i1 q1 i0 q0``, where
``i1`` and ``q1`` are the sign bits. QPSK sends ``i q``.

The X and Y headers and the pilot sequences are fixed by the tables in
section 4.1. A symbol index ``n`` in a superframe lies in beat ``n / P`` at
lane ``n % P``. Because ``P`` divides 32, every header and pilot symbol falls
on a fixed lane.

4.1 Header and pilot tables
---------------------------

The X pilot of superframe symbol ``n`` (``n >= 64``, ``n % 32 == 0``) is
``PILOT_X[(n - 64) / 32]``, and likewise for Y.

.. include:: frame_tables.rst

5 Sample and symbol formats
===========================

.. list-table:: Number formats
   :header-rows: 1

   * - Quantity
     - Format
     - Where
   * - input sample
     - 9-bit I and Q, integer
     - channelizer to ``osd_tr``
   * - derotated, interpolated sample
     - 10-bit I and Q, same scale as the input, saturated
     - ``osd_tr`` to ``osd_mimo``
   * - equalized symbol
     - 12-bit I and Q, D = 128, saturated
     - ``osd_mimo`` to ``osd_cpr``
   * - MIMO tap
     - 12-bit I and Q, 8 fraction bits
     - tap banks
   * - master tap
     - 24-bit I and Q, 20 fraction bits
     - ``osd_upd``
   * - NCO phase and frequency
     - 32 bits, fraction of a turn per input sample
     - ``osd_tr``
   * - carrier phase
     - 16 bits, fraction of a turn
     - ``osd_cpr``
   * - SNR
     - 16-bit signed dB, 8 fraction bits
     - ``osd_demap``, status, registers

The receiver is specified for the input signal below, and the SNR of every
figure stated for it has the definition given there.

.. list-table:: Input signal
   :header-rows: 1

   * - Property
     - Requirement
   * - pulse
     - root-raised cosine, roll-off 0.2 or more
   * - channelizer filter
     - matched root-raised cosine
   * - level
     - complex RMS of about 90 per polarization
   * - SNR
     - Es/N0 per polarization, Es the mean payload symbol energy

The roll-off is bounded below because the clock-tone timing detector of
``osd_tr`` needs the excess bandwidth. The equalizer gain brings the 16QAM
grid to D = 128 with taps well inside their range.

6 Lane beats and tags
=====================

``osd_tr`` emits at most one beat per cycle, each of ``P`` symbols at two
samples per symbol, with even samples on symbol centres. Every beat carries
the tag ``osd_pkg::osd_tag_t`` through every later stage.

.. list-table:: Beat tag
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``beat_idx``
     - 12
     - beat index within the superframe, ``0`` to ``8192/P - 1``
   * - ``sof``
     - 1
     - ``beat_idx == 0``
   * - ``cfg_epoch``
     - 1
     - value of the context's epoch bit when the beat left ``osd_tr``; the bit
       toggles at every copy of the shadow set
   * - ``nco_epoch``
     - 3
     - count of acquisition-word writes, modulo 8, with which the oldest
       input sample of the beat was derotated
   * - ``framed``
     - 1
     - frame lock held when the beat left ``osd_tr``
   * - ``track``
     - 1
     - context in TRACK when the beat left ``osd_tr``
   * - ``bank``
     - 1
     - tap bank used for the beat, set by ``osd_mimo``

Units after ``osd_tr`` derive header and pilot lanes from ``beat_idx``
only. A unit that uses a per-context control field takes it from the active
set when a beat with ``sof`` set enters it, and again when a beat whose
``cfg_epoch`` differs from the previous beat's enters it. A copy made at a
boundary is complete before the ``sof`` beat reaches the unit after
``osd_tr``, so every beat of a superframe is processed with one control
set. ``osd_tr`` itself uses the active set directly.

The superframe counter counts ``osd_tr`` output beats and runs free before
frame lock. At frame lock it is preset (section 11.3).

6.1 Engine windows and references
---------------------------------

For every beat, ``osd_mimo`` exports the windows of two symbol positions,
``j0 = beat_idx % (P/2)`` and ``j1 = j0 + P/2``. The window of position
``j`` holds, per polarization, the ``NTAPS`` samples after the input
rotator ending at the beat's sample ``2j``, so tap ``k`` multiplies sample
``2j - k`` and samples before the beat come from earlier beats. ``osd_cpr``
exports, for the same beat and positions, the decision of each
polarization rotated back by the phase estimate, in the equalized-symbol
format, before the X/Y swap and the quadrant offset. Both exports carry the
beat tag. The references also return to ``osd_mimo`` of the same lane,
which adapts its input rotator from them.

7 LLR stream
============

Each context has one LLR stream. A beat carries every symbol position of one
lane beat. ``llr_tdata`` holds, for symbol ``j``, polarization ``q`` (0 for
X, 1 for Y) and LLR ``b``, the 6-bit value at bit ``48j + 24q + 6b``. For
16QAM, ``b`` = 0, 1, 2, 3 are the LLRs of ``i1``, ``q1``, ``i0``, ``q0``. For
QPSK, ``b`` = 0, 1 are those of ``i`` and ``q``, and ``b`` = 2, 3 are zero.
An LLR is positive when the bit is more likely 0, in two's complement,
saturated to -31 to +31.

An LLR is zero only when its symbol lies on a decision boundary. A non-zero
metric is never rounded to a zero LLR but to +1 or -1, so a zero LLR means
that the symbol dimension is exactly 0, or for ``i0`` and ``q0`` exactly the
16QAM boundary, which lies within half an LSB of twice the lane's measured
output gain times D. The 16QAM reference levels are the grid levels scaled
by that gain, which ``osd_demap`` measures on the payload of every
superframe and reports in the status record. The formulas are given in the
``osd_demap`` unit document (section 4).

.. list-table:: LLR TUSER
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - ``P-1:0``
     - ``payload``
     - bit ``j`` set when symbol ``j`` is payload
   * - ``P``
     - ``mod16``
     - 1 for 16QAM, 0 for QPSK
   * - ``P+1``
     - ``sof``
     - first beat of a superframe
   * - ``P+2``
     - ``cut``
     - closing beat of a superframe ended early

A superframe is sent on the LLR stream when its first beat (``sof``) reaches
``osd_demap`` with ``track`` and ``framed`` set in its tag while the context
is in TRACK and no loss of lock is counted in that cycle. It is then sent
whole, and TLAST marks its last beat (``beat_idx = 8192/P - 1``). A
superframe whose first beat has ``track`` clear, or reaches ``osd_demap``
after the context has left TRACK or in the cycle in which its loss of lock
is counted, is not sent, so LLR output starts and stops on superframe
boundaries.

A superframe that is being sent ends early at every entry of its context to
CMA, which includes every loss of lock, and when its input watchdog expires
(section 11.4). ``osd_demap`` then sends one closing beat with TLAST and
``cut`` set, ``payload`` zero and all LLRs zero, in the cycle after the
event. No beat that ``osd_demap`` processes after the context has left TRACK
goes out as part of a normal superframe. The beats of a cut superframe that
still arrive after its closing beat are not sent and end nothing, so a cut
superframe ends exactly once.

8 Status stream
===============

Each context has one status stream, which carries one beat per superframe
for every superframe that ``osd_demap`` ends while the context is not OFF.
The beat follows the superframe's last LLR beat (or its closing beat) by one
cycle, and is sent at the same point when the superframe is not sent on the
LLR stream. A cut superframe has one status beat, that of its closing beat,
and the next status beat is that of the next superframe, whose first beat
ends the cut one's remaining beats. ``sts_tlast`` is high on every status
beat. The low-SNR event that counts toward a loss of lock (section 11.4), like
``hdr_miss``, is raised only for a superframe with ``framed`` set, while
``snr`` is reported for every superframe.

.. list-table:: Status record (``osd_pkg::osd_status_t``)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``sf_count``
     - superframes ended since the context left OFF, wrapping
   * - 18:16
     - ``state``
     - lock state when the superframe ended (section 11.1)
   * - 19
     - ``framed``
     - frame lock held for every beat of the superframe
   * - 20
     - ``cut``
     - superframe ended early
   * - 21
     - ``hdr_miss``
     - ``framed`` set and header matches below the context's threshold
   * - 22
     - ``mod16``
     - modulation of the superframe
   * - 23
     - reserved
     - zero
   * - 31:24
     - ``hdr_matches``
     - header symbols matched, both polarizations, of 128
   * - 47:32
     - ``snr``
     - payload SNR of the superframe, dB Q8.8
   * - 63:48
     - ``slip_count``
     - slip corrections since the context left OFF, saturating
   * - 71:64
     - ``slips``
     - slip corrections in the superframe, saturating at 255
   * - 74:72
     - ``err_flags[2:0]``
     - bit 0 elastic buffer error, bit 1 watchdog expired, bit 2 an LLR
       saturated, in the superframe
   * - 79:75
     - ``err_flags[7:3]``
     - repaired slip corrections in the superframe (``slips_repaired``),
       saturating at 31
   * - 95:80
     - ``lock_count``
     - entries to TRACK, saturating
   * - 111:96
     - ``lol_count``
     - losses of lock, saturating
   * - 127:112
     - ``gain``
     - measured output gain after the superframe, unsigned Q2.14
       (``0x4000`` is 1.0), ``0x4000`` from every entry to CMA

9 Shared engine service
=======================

9.1 Round and slots
-------------------

A round has 16 slots of ``slot_cycles`` cycles. The round counter is zero in
the first cycle after reset release and advances every cycle, so slot timing
depends on nothing but reset. Each slot table entry is spare or reserved for
one context. The default table reserves slots ``s`` and ``s + 8`` for
context ``s`` for every ``s < NSC``, and the rest are spare.

The owner of slot ``n`` is decided ``lead`` slots before it starts, in the
first cycle of slot ``n - lead``. The rules, applied at the decision, are
as follows.

* A reserved slot goes to its owner when the owner is in CMA, FOE, SYNC or
  TRACK, and is idle otherwise. It is never lent.
* A spare slot goes to the first context, in round-robin order from the
  pointer, that is in CMA, FOE or SYNC and has taken fewer spare slots in
  this round than its cap. The pointer then moves to the context after the
  one served. A spare slot that no context may take is idle.
* A context in TRACK, BACKOFF or OFF never takes a spare slot.
* The slot table and the caps change only at the decision for slot 0 of a
  round, and the spare counts restart there.

In the first cycle of slot ``n`` the owner's eligibility is checked again.
A slot whose owner has become ineligible (a spare slot whose owner entered
TRACK, or any slot whose owner is in BACKOFF or OFF or was cleared since the
decision) stays idle.

With the default table and caps of 8, a lone acquiring context gets 10
slots per round and four acquiring contexts get 4 each. An eligible
acquiring context is given a spare slot within ``NSC`` spare-slot decisions.

9.2 What a slot does
--------------------

During its slot the engine makes at most one update per cycle for the owner,
each from the two symbol windows of one beat and the matching references.
The errors are CMA (state CMA and FOE), RDE (16QAM in SYNC, for
``rde_updates`` updates) and decision-directed LMS (SYNC after RDE, and
TRACK). The post-slot work of a context, the bank load, the swap request and
the reports, runs at fixed cycles after the end of its slot, given in the
``osd_upd`` document. A load that cannot be made then is skipped.

9.3 Window pairing
------------------

The engine captures the windows of every beat of the decided owner from the
decision on, tagged with context, ``beat_idx`` and ``nco_epoch``, and pairs
each with the reference of the same beat from ``osd_cpr``. An entry without
its partner, or from an old NCO epoch, is dropped and no update is made in
that cycle. The pairing latency is the number of cycles from a window
export to the reference export of the same beat. A decision-directed
update also needs a window whose beat ``osd_mimo`` equalized with taps
loaded after the last command or apply-frequency rotation of the context,
which the engine tells by the window's bank tag (``osd_upd`` unit
document, section 7.5).

10 Control and registers
========================

10.1 Shadow sets
----------------

Each context's controls are written to a shadow copy. Software then sets the
context's APPLY bit, and the whole shadow set is copied to the active set at
the context's next superframe boundary, when APPLY clears and the context's
``cfg_epoch`` toggles. The boundary is the cycle in which ``osd_tr`` emits a
beat with ``sof`` set. A context that is OFF, or whose input watchdog has
expired, copies its shadow set in the cycle after the write that sets APPLY.

The slot table and the caps have their own APPLY bit, ``TABLE_APPLY``. They
are copied at the end of the last cycle of slot 15 - ``lead`` (cycle
(16 - ``lead``) * ``slot_cycles`` - 1 of the round), so the decision for
slot 0 uses them, and ``TABLE_APPLY`` reads 0 from the next cycle.

10.2 Register map
-----------------

.. include:: registers.rst

10.3 Errors
-----------

PSLVERR is raised in the access phase of a transfer to an unmapped address,
a write to a read-only register, and a write to a context's shadow registers
while that context's APPLY is pending. A refused write changes nothing.

11 Context behaviour
====================

11.1 Lock states
----------------

.. list-table:: Lock states
   :header-rows: 1

   * - Code
     - State
     - Engine mode
     - Leaves when
   * - 0
     - OFF
     - none
     - enable is applied
   * - 1
     - CMA
     - CMA
     - the error energy stays below ``cma_thresh`` for ``cma_updates``
       updates and the singularity check passes
   * - 2
     - FOE
     - CMA
     - the engine has executed apply-frequency
   * - 3
     - SYNC
     - RDE for 16QAM, then DD
     - header found and applied, ``dd_updates`` DD updates made, and a short
       SNR window above ``snr_thresh``
   * - 4
     - TRACK
     - DD, reserved slots only
     - loss of lock
   * - 5
     - BACKOFF
     - none
     - backoff time expired

Every entry to CMA initializes the taps and clears the NCO acquisition word,
the CPR frequency integrator, the unwrapper, the polarization tracker, the
X/Y swap and the quadrant offsets (``cma_entry``). The initial spike sits on
the symbol-centre parity that ``osd_tr`` holds at the entry
(``ted_parity``), and the timing integrator restarts from zero, so that
every attempt starts at most 100 ppm from the leaf.

At a DGD near half a symbol that parity is decided by noise, and CMA on
the wrong parity can settle with a row spread over two taps. CMA therefore
starts again once per entry on the other parity when either row's largest
tap holds less than three quarters of the row's energy at the first report
that finds the settle count at half of ``cma_updates`` (``osd_ctx`` unit
document, section 4.4).

11.2 Short SNR window
---------------------

In SYNC, once the header has been applied and ``dd_updates`` DD updates have
been made, ``osd_ctx`` starts a short SNR window of 1,024 symbols per
polarization in ``osd_demap``. A window that ends below ``snr_thresh`` is
started again at once, until one passes (the context enters TRACK) or the
acquisition window expires.

11.3 Frame lock
---------------

The header search uses only beats derotated with the context's current NCO
word. When the frequency estimate lies at the ``Rs/8`` edge and the first
miss period finds no header, the context retries with the word moved by
``Rs/4``, and the search is held until the engine has written that word, so
frame lock is never found on beats of the earlier word.

The header search reports the ``beat_idx`` of the beat that holds the header
start and the start's position ``k`` in that beat. In one cycle ``osd_tr``
drops ``2k`` samples from its elastic buffer and presets its counter, so the
next beat it emits has ``beat_idx = (C - B) mod (8192/P)``, where ``C`` is
the index it would have had and ``B`` the reported one, and ``framed`` set.
``osd_cpr`` applies the reported swap and quadrant offsets to every beat whose
tag has ``framed`` set.

11.4 Loss of lock, clear and the input watchdog
-----------------------------------------------

Loss of lock is ``miss_limit`` consecutive superframes with a header miss,
or as many with the SNR below ``snr_thresh``, or an elastic-buffer error, or
the input watchdog. It sends the context to CMA. A loss of lock ends the
superframe being sent at once with a closing beat, so no beat processed
after the context has left TRACK goes out as part of a normal superframe.
Only a superframe whose beats all had frame lock counts a header miss or a
low SNR, so the first superframe to end after frame lock, which began before
it, never counts one.

An elastic-buffer error acts by lock state as listed below.

.. list-table:: Elastic-buffer error by state
   :header-rows: 1

   * - State
     - Effect
   * - TRACK
     - loss of lock, counted in ``lol_count``, entry to CMA
   * - SYNC
     - failed attempt, entry to BACKOFF with the exponential backoff,
       counted in ``failures``, not a loss of lock
   * - CMA, FOE
     - no change of state, the acquisition goes on
   * - OFF, BACKOFF
     - no effect

In SYNC the flush drops input samples, so a frame position found before it
no longer holds, and counting the error as a failed attempt makes a leaf
whose buffer keeps overflowing back off like any other failed attempt.

A soft reset or a disable applied at a boundary clears the context when the
superframe being sent on its LLR stream ends, or at once when none is being
sent. From the request to the clear no superframe is opened. A superframe
whose first beat reaches ``osd_demap`` in that time is not sent, and the
clear drops it before its end, so it has no status record. A superframe
being sent at the request ends as it would without the request, and a
clear never ends a superframe early.

A clear (``ctl.clear``) resets every state of that context in every unit,
lane and shared, drops its beats in flight and its entries in shared
pipelines and queues, and touches no other context. After a soft reset an
enabled context restarts in CMA. After a disable it is OFF.

The input watchdog counts cycles without an input beat while the context is
not OFF. At ``watchdog_limit`` it expires and stays expired until a beat
arrives. A limit lowered to or below the running count expires it at the
end of the first cycle in which the new limit acts.

12 Reset
========

``rst_n`` clears every register of the block asynchronously. Its release is
synchronized by two-stage synchronizers, so the logic leaves reset at the
second rising edge of ``clk`` after ``rst_n`` rises. Call that edge R.
``osd_regs`` has a synchronizer of its own, and the lanes and shared units
share the other. The last stage of the ``osd_regs`` synchronizer is
duplicated. One copy drives PREADY and gates the access phase, and the other
resets the registers, so both are released at the same edge.

* PREADY is low from the assertion of ``rst_n`` up to edge R. An APB access
  phase sampled at edge R + 1 or later completes with zero wait states.
* An input beat is accepted when ``in_valid`` is high at edge R + 1 or later.
  Beats at earlier edges are dropped.
* ``llr_tvalid``, ``sts_tvalid`` and ``irq`` are low while in reset.
* The round counter is zero in the cycle that ends at edge R + 1.
* After reset every context is OFF with its reset values in both register
  sets, and the slot table and caps have their defaults.

``rst_n`` abandons an open superframe without TLAST, closing beat or status
record. Reset the consumer with the block, or let it take ``sof`` as the end
of any open superframe.

When ``rst_n`` rises close to a clock edge, the two synchronizers can resolve
on different edges, so ``osd_regs`` may leave reset one cycle before or after
the rest of the block. PREADY then follows the release of ``osd_regs``. No
state is lost in either order, because every context is OFF on both sides of
the release and the first write takes effect one edge after the release of
``osd_regs``, by which edge the rest of the block has left reset.

13 Latency
==========

The latencies below are fixed by the design, in cycles, and do not depend on
other contexts.

.. list-table:: Lane latency
   :header-rows: 1

   * - Path
     - Cycles
   * - input beat to ``osd_tr`` output, samples already buffered
     - ``TR_LAT`` = 12
   * - ``osd_mimo`` input to output, input rotator and butterfly
     - ``ROT_LAT + MIMO_LAT`` = 2 + 8
   * - ``osd_cpr`` beat ``b + L`` input to the references of beat ``b``
       (``dd_ref``)
     - ``CPR_LAT`` = 24, with ``L = ceil(15 / P)`` lookahead beats
   * - ``osd_cpr`` beat ``b + L + D`` input to output beat ``b``
       (``cpr_beat``)
     - ``CPR_LAT + 1`` = 25, with ``D = 32 / P + 1`` delay-line beats
   * - ``osd_demap`` input to LLR beat
     - ``DEMAP_LAT`` = 8

The LLR beat of lane beat ``b`` therefore needs ``L + D`` later beats (7,
13 and 25 at ``P`` of 8, 4 and 2) to have entered ``osd_cpr``. It leaves
``TR_LAT - 5 + ROT_LAT + MIMO_LAT + CPR_LAT + 1 + DEMAP_LAT`` = 50 cycles
after ``osd_tr`` emits lane beat ``b + L + D``. ``osd_tr`` emits at most one
beat per cycle, in cycles with or without an input beat, whenever its buffer
holds the samples of a complete beat (``osd_tr`` unit document, section
5.2). With a symbol-clock offset a complete beat can therefore wait behind
beats formed from samples already held. The buffer holds at most three
complete beats, so a beat is emitted 5 to 7 cycles after the input beat
that completes its samples, and the LLR beat of lane beat ``b`` leaves 55
to 57 cycles after the input beat that completes lane beat ``b + L + D``.
The TLAST beat of a superframe and its status record follow the same rule,
so they wait for the first ``L + D`` beats of the next superframe. Beats
held in the lane when the input stops leave only when beats arrive again,
and a beat that then finds no open superframe is not sent (``osd_demap``
unit document, section 7).

14 Meetings on one resource
===========================

.. list-table:: Same-cycle meetings
   :header-rows: 1

   * - Meeting
     - Outcome
   * - APB write to a shadow register and the boundary copy of that context
     - the write is refused with PSLVERR while APPLY is pending, so the copy
       takes the old shadow value
   * - APB write setting APPLY and the boundary of that context in one cycle
     - the copy waits for the next boundary
   * - context clear and a frequency-estimator request of that context
     - the clear wins and the request is dropped
   * - context clear and that context's entries in the engine buffer, the
       engine pipeline or the command register
     - all are dropped, no tap write lands
   * - engine bank load and a beat entering the butterfly of ``osd_mimo`` that reads the
       inactive bank
     - cannot meet, the load is skipped (``load_ok`` low)
   * - swap request and a pending swap
     - cannot meet, a load is refused while a swap is pending
   * - two contexts eligible for one spare slot
     - round-robin from the pointer
   * - slot table APPLY and a decision for a slot other than 0
     - the table waits for the decision for slot 0
   * - loss of lock counted and a ``sof`` beat reaching the framing stage of
       ``osd_demap``
     - the superframe is not opened and not sent, its end gives a status
       record as for any superframe that is not sent
   * - loss of lock and a superframe being sent
     - the superframe ends with a closing beat in the cycle after the entry
       to CMA, and its remaining beats end nothing
   * - elastic-buffer error and a header sync in SYNC
     - the error wins, the attempt fails and the sync is lost
   * - NCO epoch step and a header sync
     - a sync driven in the cycle of the step or earlier stands, an
       evaluation still in flight at the step is discarded
   * - search hold and a header sync, shift or miss
     - a result driven while the hold is high is ignored, and the search
       starts again with an empty window when the hold falls
   * - ``WATCHDOG`` write and the running count
     - a value at or below the count expires the watchdog at the end of the
       first cycle in which it acts, and a value above it lets the count run
       on without ending an expiry already reached
   * - ``FOE_LIMIT`` write and a running estimator service
     - a value at or below the service's cycle number ends the service at
       the next comparison with an ``ok = 0`` response
