======================================
osd_demap LLRs, SNR and stream framing
======================================

1 Design
========

``osd_demap`` turns the phase-corrected beats of one lane into the LLR stream
and the status stream of its context. It computes max-log LLRs for every
symbol of every beat, measures the EVM-based SNR of every superframe and of
the short window that qualifies TRACK, counts header matches and pilot slips,
and frames the two output streams.

The unit is an eight-stage pipeline with no stall. Metrics and errors are
formed in stage 1, scale products and squares in stage 2, rounding and the
symbol energies in stage 3, the beat energy in stages 4 and 5, the superframe
and window accumulators in stage 6, decibels in stage 7, and framing and the
SNR result in stage 8. ``osd_demap_sym`` holds stages 1 to 3 of one
symbol and polarization, ``osd_demap_acc`` stages 6 and 7, and
``osd_demap_db`` one energy-to-decibel conversion. A beat that is valid on
``cpr_beat`` in cycle ``t`` (stage 0) leaves on ``llr`` in cycle
``t + DEMAP_LAT`` (``DEMAP_LAT`` = 8) when its superframe is sent, and the
status beat of a superframe ending in cycle ``e`` is valid in cycle
``e + 1``. In this document stage ``k`` of a beat is cycle ``t + k``.

``P`` stands for ``CFG.p`` and ``LAST`` for ``8192/P - 1``. Symbol ``j`` of a
beat with index ``b`` is superframe symbol ``n = b·P + j``.

2 Ports
=======

The ports are listed below.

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
     - lock state, ``clear``, ``clear_pending``, ``snr_win_start``
   * - ``cnt``
     - in
     - counters for the status record
   * - ``buf_error``, ``wd_expired``
     - in
     - lane error flags for the status record, watchdog closing
   * - ``cpr_beat``
     - in
     - symbols after swap and quadrant offset, tag, ``slip``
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
(section 4.2), ``snr_thresh`` and ``hdr_thresh``. A valid beat takes
``ctx_cfg`` into the copy when it has ``tag.sof`` set, when its
``tag.cfg_epoch`` differs from that of the previous valid beat, or when it
is the first valid beat after reset or a clear. That beat and every later
beat use the copy, and each beat carries its fields through the pipeline.

4 LLRs
======

4.1 Metrics
-----------

Let ``x`` be the I or the Q part of a symbol (12-bit signed, D = 128). The
metrics, in the units of ``x``, are the max-log LLRs divided by ``4D``.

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
     - ``x`` when ``|x| <= 256``, ``2x - 256`` when ``x > 256``, ``2x + 256``
       when ``x < -256``, of I, of Q
   * - 16QAM
     - 2 (``i0``), 3 (``q0``)
     - ``|x| - 256`` of I, of Q

4.2 Scale, rounding and saturation
----------------------------------

The scale ``s`` is the unsigned ``llr_scale_16qam`` (Q3.5) for a beat whose
``mod16`` is set and ``llr_scale_qpsk`` (Q3.5) otherwise, so the bit that
selects the metrics of section 4.1 also selects the scale. The scale is
chosen when the control set is taken, from the ``ctx_cfg`` values of that
beat. With ``v = m·s`` the LLR is

``L = clip((v + 2048 - [v < 0]) >>> 12, -31, +31)``

where ``>>>`` is an arithmetic shift, so the value is ``m·s/4096`` rounded to
the nearest integer with ties away from zero. A scale of 32 gives an LLR of
``m/128``. An LLR is saturated when the shifted value lies outside -31 to
+31. LLRs are computed for every symbol position, header and pilot included,
with the beat's modulation, and placed at bit ``48j + 24q + 6b``.

The reset values are 32 (1.0) for QPSK and 128 (4.0) for 16QAM. On its
point (``|x| = 384``) a QPSK symbol gives an LLR of 9 at 1.0. On the 16QAM
points the metrics have a magnitude of 128, except ``i1`` and ``q1`` of the
outer points with 512, which give LLRs of only 1 and 4 at 1.0. Over 14 to
20 dB of Es/N0 the noise per dimension has a standard deviation of 57 to 29
(0.45 D to 0.22 D). At 1.0 an LLR is zero
when ``|m| <= 63``, so a noise of half of D toward a decision boundary,
1.1 standard deviations at 14 dB, already zeroes it. At 4.0 the points give
LLRs of 4 and 16, an LLR is zero only for ``|m| <= 15``, and the largest
LLR saturates only from ``|x| = 632`` on, which needs 248 of noise on an
outer point (4.3 standard deviations at 14 dB). The outer points then use
about half of the 6-bit range and keep the rest for the noise.

5 Payload, header and slips
===========================

Symbol ``n`` is payload when ``n >= 64`` and ``n mod 32 != 0``. The
``payload`` bits of a beat follow this rule.

A header symbol (``n < 64``) of output X matches when its hard quadrant
``{x.re < 0, x.im < 0}`` equals ``HDR_X[n]``, and of output Y when it equals
``HDR_Y[n]``. The header count of a superframe is the number of matches over
both outputs, 0 to 128, and the superframe has a header miss when the count
is below ``hdr_thresh``.

The slip count of a superframe counts its beats with ``slip`` set, saturating
at 255. ``slip_count`` counts every valid beat with ``slip`` set, saturating
at 65,535, and is zero while ``ctl.state`` is OFF and after a clear.

6 SNR estimate
==============

6.1 Energies
------------

Every symbol gets a hard decision per dimension. For QPSK it is ``+384`` when
``x >= 0`` and ``-384`` otherwise. For 16QAM it is ``sgn(x)·384`` when
``|x| > 256`` and ``sgn(x)·128`` otherwise, with ``sgn(0) = +1``. The error
is ``e = x - d`` in each dimension.

The error energy of a symbol is ``e_i² + e_q²``. The symbol energy, in units
of ``D² = 2^14``, is ``(d_i² + d_q²)/D²``, one of 2, 10 or 18. Only payload
symbols of both outputs contribute. The superframe accumulators ``Ee``
(40 bits) and ``Es`` (20 bits) start from the first beat with ``sof`` set and
add every later valid beat up to the end of the superframe. The header count
(8 bits), the slip count and the saturation flag accumulate in the same way,
and the thresholds, ``mod16`` and ``framed`` of the latest beat are kept with
them.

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
and ``tag.framed`` set opens a superframe when none is open and
``ctl.clear_pending`` is low. Every beat of an open superframe is sent, and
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

When ``ctl.clear`` is high, or ``wd_expired`` is high while it was low in the
previous cycle, in cycle ``c`` while a superframe is open, the LLR stream
carries a closing beat in cycle ``c + 1``: TLAST and ``cut`` set, ``sof`` and
``payload`` zero, all LLRs zero and ``mod16`` of the superframe. Beats of the
superframe that are still in the pipeline are not sent. A clear in cycle ``c`` also
drops every beat in the pipeline and the beat arriving in cycle ``c``, zeroes
the accumulators and ``slip_count``, closes the short window and makes the
next valid beat take the control set.

7.3 Superframe end and events
-----------------------------

A superframe ends in the cycle of its TLAST beat or closing beat, and a
superframe that is not sent ends in stage 8 of its beat with
``beat_idx = LAST``. In that cycle ``sf_closed`` is high with ``hdr_miss``
and ``snr_low``, and ``snr`` takes the new value. The counts, energies and
thresholds of a superframe ending in cycle ``e`` are those that the stage 6
accumulators held in cycle ``e - 2``. For a normal end they include its last
beat, and for a closing beat they cover the beats that arrived by cycle
``e - 8``. ``llr_open`` is high
from the cycle of the ``sof`` beat of a sent superframe up to the cycle
before its TLAST or closing beat.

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
       cleared, this one included, wrapping
   * - ``state``
     - ``ctl.state`` in cycle ``e``
   * - ``framed``
     - ``tag.framed`` of the superframe's last beat that reached stage 6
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
       of a payload symbol saturated in the superframe
   * - ``lock_count``, ``lol_count``
     - ``cnt`` in cycle ``e``
   * - reserved
     - zero

9 Assertions
============

The module asserts that TLAST is set only on a beat with ``beat_idx = LAST``
or a closing beat, that a status beat follows only a superframe end, that
every superframe end with the state not OFF is followed by a status beat,
that no LLR beat is sent while no superframe is open, and that no
superframe opens in a cycle with ``ctl.clear_pending`` high.
