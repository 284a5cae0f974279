======================================
osd_demap LLRs, SNR and stream framing
======================================

1 Design
========

``osd_demap`` turns the phase-corrected beats of one lane into the LLR stream
and the status stream of its context. It computes max-log LLRs for every
symbol of every beat, measures the output gain and the EVM-based SNR of every
superframe and the SNR of the short window that qualifies TRACK, counts header
matches and slip corrections, and frames the two output streams.

The output gain of a lane is not exactly one. The equalizer settles near
the MMSE solution, whose gain lies below one by about the noise to signal
ratio, and the polarization tracker scales each row toward the reference
levels (``osd_cpr`` unit document, section 4.5). The 16QAM reference levels
are therefore scaled by the lane's own measured output gain, so that the
inner decision boundaries follow the symbols. The gain is measured by decision-directed averaging over the
payload of every superframe of either modulation, and it changes only at the
last beat of a superframe.

The unit is an eight-stage pipeline with no stall. Metrics and errors are
formed in stage 1, scale products and squares in stage 2, rounding and the
symbol energies in stage 3, the beat energy in stages 4 and 5, the superframe
and window accumulators in stage 6, decibels in stage 7, and framing and the
SNR result in stage 8. ``osd_demap_sym`` holds stages 1 to 3 of one
symbol and polarization, ``osd_demap_acc`` stages 6 and 7,
``osd_demap_db`` one energy-to-decibel conversion and ``osd_demap_gain``
the gain accumulators and the gain register. A beat that is valid on
``cpr_beat`` in cycle ``t`` (stage 0) leaves on ``llr`` in cycle
``t + DEMAP_LAT`` (``DEMAP_LAT`` = 8) when its superframe is sent, and the
status beat of a superframe ending in cycle ``e`` is valid in cycle
``e + 1``. In this document stage ``k`` of a beat is cycle ``t + k``.

``P`` stands for ``CFG.p`` and ``LAST`` for ``8192/P - 1``. Symbol ``j`` of a
beat with index ``b`` is superframe symbol ``n = b·P + j``.

2 Ports
=======

The ports are listed below. ``cpr_beat``, ``llr`` and ``sts`` have the type
parameters ``cpr_beat_t``, ``llr_axis_t`` and ``sts_axis_t``, which the
engine sets to the lane types ``osd_cpr_beat_t``, ``osd_llr_axis_t`` and
``osd_sts_axis_t``.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``ctx_cfg``
     - in
     - active control set: ``mod16``, ``llr_scale_qpsk``,
       ``llr_scale_16qam``, ``snr_thresh``, ``hdr_thresh``
   * - ``ctl``
     - in
     - lock state, ``clear``, ``clear_pending``, ``cma_entry``, ``lol``,
       ``snr_win_start``
   * - ``cnt``
     - in
     - counters for the status record
   * - ``buf_error``, ``wd_expired``
     - in
     - lane error flags for the status record, watchdog closing
   * - ``cpr_beat``
     - in
     - symbols after swap and quadrant offset, tag, ``slip``,
       ``slip_repaired``
   * - ``llr``, ``sts``
     - out
     - LLR and status streams
   * - ``sf_closed``
     - out
     - one-cycle pulse for every superframe ended, with ``hdr_miss``,
       ``snr_low`` and ``snr``
   * - ``llr_open``
     - out
     - a superframe is being sent
   * - ``snr_win_done``, ``snr_win_pass``
     - out
     - end of a short SNR window, one cycle
   * - ``snr``
     - out
     - SNR of the last superframe ended, dB Q8.8
   * - ``slip_count``
     - out
     - slip corrections since the context left OFF, saturating

3 Control set
=============

The unit holds one copy of ``mod16``, the LLR scale of that modulation
(section 4.2), the 16QAM boundary ``T`` (section 4.3), ``snr_thresh`` and
``hdr_thresh``. A valid beat takes ``ctx_cfg`` into the copy when it has
``tag.sof`` set, when its ``tag.cfg_epoch`` differs from that of the
previous valid beat, or when it is the first valid beat after reset or a
clear. ``T`` is formed from the gain register ``G`` in the cycle of the
take. That beat and every later beat use the copy, and each beat carries
its fields through the pipeline.

4 LLRs
======

4.1 Metrics
-----------

Let ``x`` be the I or the Q part of a symbol (12-bit signed, D = 128) and
``T`` the boundary of the beat's copy. The metrics, in the units of ``x``,
are given below.

.. list-table:: Metrics
   :header-rows: 1

   * - Modulation
     - LLR ``b``
     - Metric ``m``
   * - QPSK
     - 0 (``i``), 1 (``q``)
     - ``3x`` of I, of Q
   * - QPSK
     - 2, 3
     - 0
   * - 16QAM
     - 0 (``i1``), 1 (``q1``)
     - ``x`` when ``|x| <= T``, ``2x - T`` when ``x > T``, ``2x + T``
       when ``x < -T``, of I, of Q
   * - 16QAM
     - 2 (``i0``), 3 (``q0``)
     - ``|x| - T`` of I, of Q

For the levels ``±gD`` and ``±3gD`` with ``T = 2gD`` the 16QAM metrics are
the max-log LLRs divided by ``4gD``, so the gain moves the boundaries but
not the scale of the LLRs. The QPSK metrics are the max-log LLRs divided by
``4D``. ``m`` fits in 14 bits signed.

4.2 Scale, rounding and saturation
----------------------------------

The scale ``s`` is the unsigned ``llr_scale_16qam`` (Q3.5) for a beat whose
``mod16`` is set and ``llr_scale_qpsk`` (Q3.5) otherwise, so the bit that
selects the metrics of section 4.1 also selects the scale. The scale is
chosen when the control set is taken, from the ``ctx_cfg`` values of that
beat. With ``v = m·s`` and

``R = (v + 2048 - [v < 0]) >>> 12``

where ``>>>`` is an arithmetic shift, the LLR is

* ``clip(R, -31, +31)`` when ``R`` is not zero,
* ``+1`` when ``R`` is zero and ``v > 0``, and ``-1`` when ``R`` is zero and
  ``v < 0``,
* zero when ``v`` is zero.

``R`` is ``m·s/4096`` rounded to the nearest integer with ties away from
zero. Rounding never gives a zero LLR to a non-zero metric, so an LLR is
zero only when ``s`` is zero or the symbol lies exactly on a decision
boundary (``x = 0``, or ``|x| = T`` for ``i0`` and ``q0``), and ``T`` lies
within half an LSB of the exact boundary ``2gD``. The sign of an LLR is
therefore the hard decision against the gain-scaled levels at every scale.
An LLR is saturated when ``R`` lies outside -31 to +31. LLRs are computed
for every symbol position, header and pilot included, with the beat's
modulation, and placed at bit ``48j + 24q + 6b``.

The reset values are 32 (1.0) for QPSK and 128 (4.0) for 16QAM. On its
point (``|x| = 384``) a QPSK symbol gives an LLR of 9 at 1.0. On the 16QAM
points at unit gain the metrics have a magnitude of 128, except ``i1`` and
``q1`` of the outer points with 512, which give LLRs of 4 and 16 at 4.0.
The largest LLR then saturates only from ``|x| = 632`` on, which needs 248
of noise on an outer point (4.3 standard deviations at 14 dB), and the
outer points use about half of the 6-bit range. Because the sign of an LLR
does not depend on the scale, the scale sets only the soft resolution, and
the breakdown of section 4.4 measures no BER change from it.

4.3 Output gain
---------------

The gain register ``G`` (16-bit unsigned, Q2.14, ``0x4000`` is 1.0) holds
the lane's measured output gain ``g``. Its start value is ``G0 = 0x4000``.
The boundary of a copy is

``T = (G + 32) >> 6``

an 11-bit unsigned value, which is ``2gD`` rounded to the nearest integer.

Every symbol dimension ``x`` of a beat gets a level ``d`` for the gain
measurement. For a beat whose ``mod16`` is clear ``d = 3``, and for a beat
whose ``mod16`` is set ``d = 3`` when ``|x| > T`` and ``d = 1`` otherwise,
with ``T`` of the beat's copy. ``d`` takes the sign of ``x``, and ``x = 0``
counts as positive. The terms of a dimension are ``a = d·x`` and
``b = d²``. The beat sums ``Ab`` (20-bit signed) and ``Bb`` (9-bit unsigned)
add the terms of both dimensions of both outputs of every payload symbol
(section 5) of the beat.

The accumulators ``A`` (32-bit, two's complement, modulo ``2^32``) and
``B`` (21-bit unsigned, modulo ``2^21``) are updated at the end of cycle
``t + 5`` by the beat that was valid in stage 0 in cycle ``t`` and has not
been dropped by a clear. A beat with ``sof`` set loads ``A = Ab`` and
``B = Bb``, and any other beat adds ``Ab`` to ``A`` and ``Bb`` to ``B``. In
cycle ``t + 6`` the accumulators therefore include the beat. They cover
payload symbols of either modulation.

The register is updated by a beat with ``beat_idx = LAST`` that was valid
in stage 0 in cycle ``t`` and has not been dropped by a clear, whether or not
its superframe is sent, unless a hold (below) occurs in cycle ``t + 6``,
``t + 7`` or ``t + 8``. With ``A``, ``B`` and ``G`` of cycle ``t + 6``,

.. code-block:: text

   S = 128*A - G*B                        40-bit signed, exact
   k = 17 if the beat's mod16 is set, 18 otherwise
   G = min(max(G + ((S + 2^(k-1)) >>> k), 0), 65535)

at the end of cycle ``t + 8``, which is the cycle in which ``sf_closed``
reports the superframe end. A closing beat updates nothing, but the beat
with ``beat_idx = LAST`` of a tail (section 7.2) updates ``G`` by the rule
above although it ends no superframe. In the engine every cut is followed by
a clear or by CMA, which hold ``G``, so that update is made only when the
tail outlasts the hold, and it then measures the tail beats that arrived
after the hold.

In every cycle in which ``ctl.clear`` is high or ``ctl.state`` is OFF or
CMA, ``G`` takes ``G0`` and ``A`` and ``B`` take zero at the end of the
cycle, winning over an update or an accumulation in the same cycle. Every
entry to CMA therefore restarts the gain from ``G0``, and the first update
after CMA uses only beats that arrived after it. The gain depends on the
lane's own beats, state and clear alone.

With ``x = gD·d`` plus noise, ``S`` has the mean ``B·(2^14·g - G)``, so an
update removes the fraction ``B/2^k`` of the gain error. A whole superframe
has 31,496 payload dimensions, with ``B`` of 283,464 for QPSK and about
157,500 for 16QAM, which gives a fraction of 1.08 and 1.20. The error of
``G`` therefore falls by a factor of 5 or more at every superframe end, and
the noise of the estimate at 13.9 dB is about 0.15% of ``g``. A change of
modulation keeps ``G``, so a context that changes from QPSK to 16QAM starts
with the gain measured in its QPSK superframes. The ``sof`` beat of a
superframe takes ``T`` from ``G`` of the cycle in which it arrives, and the
update made by the last beat of the previous superframe is seen from nine
cycles after that beat, so superframe ``n`` is demapped with the gain
measured up to superframe ``n - 2``, or ``n - 1`` when its ``sof`` beat
arrives nine or more cycles after the last beat of superframe ``n - 1``.
The update is formed against ``G`` itself, so this delay does
not affect the loop.

4.4 Penalty breakdown
---------------------

The 16QAM BER at 13.9 dB, where AWGN theory gives 1e-2, was measured on the
floating-point receiver with each stage made ideal in turn, by
``make study-16qam``. Three channels with zero linewidth were run: ``P = 8``
with 11 taps (seed 2002, six superframes, the channel of the
floating-point BER test) and ``P = 4`` with 7 taps (seeds 2501 and 2502,
eight superframes, the two subcarriers of the top-level BER case), each
counted from two superframes after TRACK. Two stages are made ideal in a
separate run. With ideal taps the centre taps of each output row are scaled
to the gain that maps the channel's symbols to the grid from TRACK on, the
other taps are zero and the engine makes no update. With the tracker off
``trk_step`` is zero. The other stages are made ideal on the output of each
run. Known phase derotates every symbol by the phase of the sum of
``z·conj(a)`` over 257 symbols centred on it, ``a`` being the sent point,
and known gain divides the output by its least-squares gain before the
decisions. The 6-bit LLRs are those of sections 4.1 and 4.2 at a scale of
4.0, scored with a zero LLR as half an error, and hard decisions stand for
unquantized LLRs. Gain levels are the levels of section 4.3.

The receiver settings before this design (a common ``trk_step`` of 8 and
CMA step, ``ft_gain`` of 7 and the former ``slip_pilots``, ``dd_updates``
and SNR thresholds of the model) are
restored by ``make study-16qam STUDY_ARGS=--before``. The penalties in dB
on the three channels with those settings are listed below.

.. list-table:: 16QAM penalty at 1e-2 (dB), former settings, seeds 2002, 2501, 2502
   :header-rows: 1

   * - Run
     - Unit levels, 6-bit LLRs
     - Unit levels, hard
     - Known phase, hard
     - Known gain, hard
     - Gain levels, 6-bit LLRs
   * - adapted
     - 0.81, 0.74, 0.80
     - 0.53, 0.50, 0.54
     - 0.54, 0.48, 0.53
     - 0.43, 0.37, 0.43
     - 0.43, 0.38, 0.43
   * - ideal taps
     - 0.67, 0.69, 0.75
     - 0.35, 0.44, 0.51
     - 0.37, 0.41, 0.49
     - 0.26, 0.31, 0.38
     - 0.26, 0.31, 0.38
   * - tracker off
     - 0.78, 0.70, 0.82
     - 0.49, 0.43, 0.58
     - 0.51, 0.41, 0.57
     - 0.33, 0.32, 0.45
     - 0.33, 0.31, 0.44

The largest term is the zero LLR of the old rounding, 0.24 to 0.28 dB. The
gain bias costs 0.10 to 0.13 dB, and the gain-scaled levels of section 4.3
recover all of it. With both the LLRs cost less than 0.01 dB against hard
decisions. The blind phase search is as good as a data-aided estimate over
257 symbols. Fixed ideal taps gain 0.05 to 0.17 dB. An engine DD step one
smaller or larger than the reset value moved the penalty with gain levels
by no more than the spread between channels, so the DD step is not the
lever. The tracker costs up to 0.10 dB, and a 16QAM tracker step one
smaller (``trk_step_16qam`` of 9) gave 0.27, 0.33 and 0.39 dB with gain
levels. That step is the reset value of ``STEPS_16QAM``, and the DD
step of 16QAM resets to that of QPSK. The CMA step of 16QAM resets one
step larger, so that CMA settles within its allowance.

The model's defaults equal the register reset values of its build. The
breakdown below, given by ``make study-16qam``, was measured with the CMA
steps of the smaller builds and a settle count of 128, and was not measured
again at the reset values of P = 8.

.. list-table:: 16QAM penalty at 1e-2 (dB), reset settings, seeds 2002, 2501, 2502
   :header-rows: 1

   * - Run
     - Unit levels, 6-bit LLRs
     - Unit levels, hard
     - Known phase, hard
     - Known gain, hard
     - Gain levels, 6-bit LLRs
   * - adapted
     - 0.82, 0.74, 0.84
     - 0.50, 0.48, 0.59
     - 0.55, 0.45, 0.60
     - 0.44, 0.35, 0.46
     - 0.44, 0.35, 0.46
   * - ideal taps
     - 0.74, 0.72, 0.72
     - 0.47, 0.47, 0.45
     - 0.50, 0.47, 0.46
     - 0.35, 0.36, 0.35
     - 0.35, 0.36, 0.35
   * - tracker off
     - 0.89, 0.78, 0.76
     - 0.58, 0.50, 0.51
     - 0.61, 0.51, 0.48
     - 0.48, 0.39, 0.37
     - 0.48, 0.40, 0.37

At the reset settings the receiver is within 0.5 dB on all three channels.
The differences between the two tables and between the runs of one table
are of the size of the spread between channels, about 0.1 dB over five
superframes, so the remaining terms cannot be ranked more finely. On the
RTL most of the excess over the model comes in bursts of about 100 symbols
on one polarization, quarter-turn slips of the phase search that the pilot
rule of that revision corrected after ``slip_pilots`` pilots. The look-ahead
repair of the ``osd_cpr`` unit document (section 8.4) is meant to remove
them, and these figures have not been measured again with it.

5 Payload, header and slips
===========================

Symbol ``n`` is payload when ``n >= 64`` and ``n mod 32 != 0``. The
``payload`` bits of a beat follow this rule.

A header symbol (``n < 64``) of output X matches when its hard quadrant
``{x.re < 0, x.im < 0}`` equals ``HDR_X[n]``, and of output Y when it equals
``HDR_Y[n]``. The header count of a superframe is the number of matches over
both outputs, 0 to 128, and the superframe has a header miss when it is
framed (section 6.1) and the count is below ``hdr_thresh``. A superframe
whose ``sof`` beat left ``osd_tr`` before frame lock is not framed, so the
first superframe to end after frame lock never counts a miss.

The slip count of a superframe counts its beats with ``slip`` set, saturating
at 255, and the repair count its beats with ``slip_repaired`` set,
saturating at 31. ``osd_cpr`` marks a correction on the beat of the
reference that made it, so a slip in the last symbols of a superframe that
header symbol 0 confirms is counted in the next superframe. ``slip_count``
counts every beat with ``slip`` set at the end of the cycle in which it is
valid on ``cpr_beat``, saturating at 65,535, so in cycle ``e`` it includes
every such beat up to cycle ``e - 1``. It is zero while ``ctl.state`` is OFF
and after a clear.

``osd_cpr`` holds its output beats in a delay line of ``32/P + 1`` beats,
so a beat reaches this unit only after that many later beats have entered
the delay line. TLAST, the superframe end and the status record are derived
from the beats as they arrive here, so they stay aligned with the symbols
they describe and move with them.

6 SNR estimate
==============

6.1 Energies
------------

Every symbol gets a hard decision per dimension. For QPSK it is ``+384`` when
``x >= 0`` and ``-384`` otherwise. For 16QAM it is ``sgn(x)·384`` when
``|x| > 256`` and ``sgn(x)·128`` otherwise, with ``sgn(0) = +1``. The error
is ``e = x - d`` in each dimension. These decisions use the unit grid, not
the gain-scaled levels of section 4.3.

The error energy of a symbol is ``e_i² + e_q²``. The symbol energy, in units
of ``D² = 2^14``, is ``(d_i² + d_q²)/D²``, one of 2, 10 or 18. Only payload
symbols of both outputs contribute. The superframe accumulators ``Ee``
(40 bits) and ``Es`` (20 bits) start from the first beat with ``sof`` set and
add every later valid beat up to the end of the superframe. The header count
(8 bits), the slip count, the repair count and the saturation flag
accumulate in the same way,
and the thresholds and ``mod16`` of the latest beat are kept with them. The
superframe's ``framed`` flag is loaded from ``tag.framed`` of the beat with
``sof`` set and cleared by every later valid beat with ``tag.framed`` clear,
so it is set only when every beat of the superframe that reached stage 6 was
framed.

6.2 Logarithm
-------------

For an unsigned value ``v`` (``v = 0`` is taken as 1), ``e`` is the index of
the leading one and ``f`` the 7 bits below it, zero-filled when ``e < 7``.
With the generated tables of ``osd_demap_log_pkg``

``ETAB[e] = round(256·10·log10(2)·e)`` for ``e`` = 0 to 63, and

``MTAB[f] = round(256·10·log10(1 + (f + 0.5)/128))`` for ``f`` = 0 to 127,

the SNR in dB Q8.8 is

``SNR = ETAB[e_s + 14] + MTAB[f_s] - ETAB[e_e] - MTAB[f_e]``

computed as a 16-bit two's-complement value, where ``(e_s, f_s)`` belong to
``Es`` and ``(e_e, f_e)`` to ``Ee``. The ``+14`` restores the ``D²`` unit of
``Es``. The result is low when it is below the signed ``snr_thresh``.
``snr_low`` is raised only for a framed superframe (section 6.1) whose
result is low, so the first superframe to end after frame lock, which
began before it, never counts a low SNR. The status field ``snr`` carries
the result of every superframe.

6.3 Short window
----------------

A ``ctl.snr_win_start`` pulse in cycle ``t`` opens a window unless one is
open or a clear is high in the same cycle. The window takes the valid beats with ``tag.framed`` set that arrive in
cycles after ``t``. It counts the payload symbols of one output, and the beat
that brings the count to 1,024 or more is its last beat. The window SNR is
computed from its own ``Ee`` and ``Es`` by section 6.2 and reported with
``snr_win_done`` in stage 8 of the last beat. ``snr_win_pass`` is set when
the SNR is not below ``snr_thresh`` of the last beat. A clear closes the
window without a report.

7 Framing
=========

7.1 Sent superframes
--------------------

Framing is decided for each beat as it moves into stage 8, from the beat
and the inputs of its stage 7 cycle. A beat with ``sof`` set, ``tag.track``
and ``tag.framed`` set opens a superframe when none is open,
``ctl.clear_pending`` and ``ctl.lol`` are low and ``ctl.state`` is TRACK in
that cycle. A ``sof`` beat that reaches this stage after the context has
left TRACK therefore opens nothing, even though its tags were set when it
left ``osd_tr``. ``ctl.lol`` is high in the cycle in which ``osd_ctx``
counts a loss of lock, the cycle before ``ctl.cma_entry``, so a ``sof``
beat that arrives together with the loss of lock (for example the beat
after the TLAST whose superframe made the last header miss) is not opened
either, and its superframe is not sent. Every beat of an open superframe is sent, and
the beat with ``beat_idx = LAST`` is sent with TLAST and closes it. TUSER
carries the payload bits, the beat's ``mod16``, ``sof`` and ``cut = 0``.

A ``sof`` beat that would open a superframe while ``ctl.clear_pending`` is
high does not open one, and its superframe is not sent, exactly as if its
``tag.track`` were clear. ``osd_ctx`` raises ``clear_pending`` from a soft
reset or disable request until the clear, so a superframe that begins
between the request and the clear is never opened and then cut. Should the
clear not follow, that superframe still ends at its beat with
``beat_idx = LAST`` as a superframe that is not sent (section 7.3).
``clear_pending`` has no effect on an open superframe.

A beat with ``sof`` set that arrives while a superframe is open is not sent.
It closes the open superframe with a closing beat in its place, and its own
superframe is not sent.

7.2 Closing beat
----------------

When ``ctl.clear`` or ``ctl.cma_entry`` is high, or ``wd_expired`` is high
while it was low in the previous cycle, in cycle ``c`` while a superframe is
open, the LLR stream carries a closing beat in cycle ``c + 1``: TLAST and
``cut`` set, ``sof`` and ``payload`` zero, all LLRs zero and ``mod16`` of the
superframe. Beats of the superframe that are still in the pipeline are not
sent. ``cma_entry`` is high at every entry to CMA, which includes every loss
of lock, so together with the rule of section 7.1 no beat that reaches
stage 8 after the context has left TRACK is sent as part of a normal
superframe. A clear in cycle ``c`` also drops every beat in the pipeline and
the beat arriving in cycle ``c``, zeroes the accumulators and ``slip_count``,
closes the short window and makes the next valid beat take the control set.

A superframe cut by a closing beat ends once. The beats of its rest that
still arrive (after a loss of lock, or after the watchdog when the input
returns) are tail beats. They are not sent and end nothing, so their beat
with ``beat_idx = LAST`` gives no ``sf_closed`` and no status record. The
tail ends with the next beat that begins a count and reaches stage 8, which
is treated by the rules above. A beat begins a count when it has ``sof`` set
or when its ``beat_idx`` is not one more than that of the previous valid
beat on ``cpr_beat``, as after the preset at frame lock. When
the beat whose place the closing beat takes (in stage 7 in cycle ``c``)
itself begins a count and no clear drops it, the cut superframe has no
tail, and that beat opens nothing. A clear neither ends a tail nor, unless
it cuts a superframe, starts one.

7.3 Superframe end and events
-----------------------------

A superframe ends in the cycle of its TLAST beat or closing beat, and a
superframe that is not sent ends in stage 8 of its beat with
``beat_idx = LAST`` unless that beat is a tail beat (section 7.2). At most
one superframe ends in a cycle, because a closing beat takes the place of
the beat at stage 8. In that cycle ``sf_closed`` is high with ``hdr_miss``
and ``snr_low``, and ``snr`` takes the new value. The counts, energies and
thresholds of a superframe ending in cycle ``e`` are those that the stage 6
accumulators held in cycle ``e - 2``. For a normal end they include its last
beat, and for a closing beat they cover the beats that arrived by cycle
``e - 8``. The accumulators of cycle ``e - 2`` already hold the restart by a
``sof`` beat that closes a superframe, so that end reports the counts,
energies, thresholds and flags of the ``sof`` beat alone. ``llr_open`` is
high from the cycle in which the ``sof`` beat of a sent superframe is on
``llr`` up to the cycle before its TLAST or closing beat.

8 Status record
===============

For every superframe that ends in cycle ``e`` while ``ctl.state`` is not OFF
in that cycle, ``sts`` carries one beat in cycle ``e + 1`` with ``tlast``
set. The fields are given below.

.. list-table:: Status fields
   :header-rows: 1

   * - Field
     - Value
   * - ``sf_count``
     - superframes ended while not OFF since the context left OFF or was
       cleared, this one included, wrapping (1 for a superframe cut by a
       clear)
   * - ``state``
     - ``ctl.state`` in cycle ``e``
   * - ``framed``
     - every beat of the superframe that reached stage 6 had ``tag.framed``
       set (section 6.1)
   * - ``cut``
     - ended by a closing beat
   * - ``hdr_miss``, ``hdr_matches``
     - section 5
   * - ``mod16``
     - ``mod16`` of the superframe's last beat that reached stage 6
   * - ``snr``
     - section 6.2
   * - ``slip_count``
     - value of ``slip_count`` in cycle ``e``
   * - ``slips``
     - section 5
   * - ``err_flags``
     - bit 0 ``buf_error`` and bit 1 ``wd_expired`` high in any cycle from
       the cycle after the previous superframe end up to ``e``, bit 2 an LLR
       of a payload symbol saturated in the superframe, bits 7 to 3 the
       repair count of section 5 (``slips_repaired``)
   * - ``lock_count``, ``lol_count``
     - ``cnt`` in cycle ``e``
   * - ``gain``
     - ``G`` in cycle ``e + 1``, after the update of section 4.3 made by
       the superframe's last beat
   * - reserved
     - zero

9 Assertions
============

The module asserts that TLAST is set only on a beat with ``beat_idx = LAST``
or a closing beat, that a status beat follows only a superframe end, that
every superframe end with the state not OFF is followed by a status beat,
that no LLR beat is sent while no superframe is open, that no
superframe opens in a cycle with ``ctl.clear_pending`` or ``ctl.lol`` high
or with ``ctl.state`` other than TRACK, that no superframe is open in the
cycle after ``ctl.cma_entry``, that ``hdr_miss`` and ``snr_low`` are raised
only for a framed superframe, that a superframe ends once (between two
ends a beat that begins a count, section 7.2, reaches stage 8, and it may
make the second end itself, the first end after reset or after a clear that
cuts nothing excepted), and that ``G`` changes only at the end of a hold cycle or of the
stage 8 cycle of a beat with ``beat_idx = LAST``.
