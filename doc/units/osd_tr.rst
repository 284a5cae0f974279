=====================================
osd_tr unit specification
=====================================

1 Design
========

``osd_tr`` is the front of one lane. It derotates every input sample by the
carrier NCO, stores the derotated samples in an elastic buffer, and
resamples them with a cubic Farrow interpolator so that each output beat has
exactly two samples per symbol with even samples on symbol centres. A
Gardner detector on the output beats drives a proportional-integral timing
loop. The energy centroid of the context's taps, reported by the engine
after each served slot, is a second error input of the same loop with its
own proportional and integral gains, which keeps the equalizer taps
centred. At a DGD of half a symbol the summed Gardner error has no slope,
and the centroid does not take its place: the taps follow a timing change
too slowly, and the right taps have their centroid off zero, so the
integral path learns a false clock offset (see the known-issues list). The
unit also keeps
the superframe beat counter, carries out the symbol slip at frame lock, and
watches the input for missing beats.

The data path is shown below. The numbers are the cycles, counted from the
cycle in which the input beat is presented, at which each result is
visible.

.. code-block:: text

   in_beat (0) -> phase (1) -> sin, cos (2) -> products (3) -> derotated (4)
        -> fill, emit decision (5) -> window (6) -> timing per sample (7)
        -> taps (8) -> Farrow coefficients (9) -> Horner 1 (10)
        -> Horner 2 (11) -> tr_beat (12)
   tr_beat (12) -> detector products (13) -> sums (14, 15, 16)
        -> gain shifts (17) -> loop registers (18)

The centroid path is shown below, counted from the cycle ``r`` in which a
report is presented.

.. code-block:: text

   centroid (r) -> KICK, CINC (r + 1) -> INTEG (r + 2) -> DELTA (r + 3)

Every number, rounding and cycle below applies to every build. ``P`` is
``CFG.p``, ``N = 8192 / P`` is the number of beats in a superframe and
``D = 8P`` is the buffer depth in samples. ``x >>> n`` is an arithmetic
shift right (floor division by ``2^n``), ``sat_n(v)`` clamps ``v`` to the
``n``-bit two's complement range, and ``clamp(v, L)`` clamps ``v`` to
``-L`` to ``+L``.

2 Ports
=======

The ports are listed below. The struct types are those of the interface
specification, section 6.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``
     - in
     - 1
     - block clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, already synchronized
   * - ``ctx_cfg``
     - in
     - ``osd_ctx_cfg_t``
     - active control set, ``tr_kp``, ``tr_ki``, ``tr_kp_acq``,
       ``tr_ki_acq``, ``cent_kp`` and ``cent_ki`` are used
   * - ``cfg_epoch``
     - in
     - 1
     - epoch of the active control set, copied into the tag
   * - ``glb_cfg``
     - in
     - ``osd_glb_cfg_t``
     - global control set, ``watchdog_limit`` is used
   * - ``ctl``
     - in
     - ``osd_ctx_ctl_t``
     - ``state``, ``clear`` and ``cma_entry`` are used
   * - ``tr_ctl``
     - in
     - ``osd_tr_ctl_t``
     - acquisition word write and centroid report from the engine
   * - ``ft_word``
     - in
     - 32, signed
     - frequency tracking word from ``osd_cpr``
   * - ``sync``
     - in
     - ``osd_sync_t``
     - frame sync, ``valid``, ``beat_idx`` and ``offset`` are used
   * - ``in_beat``
     - in
     - ``in_beat_t``
     - channelizer beat, ``2P`` samples per polarization, sample 0 oldest
   * - ``tr_beat``
     - out
     - ``tr_beat_t``
     - output beat and tag, registered
   * - ``sf_boundary``
     - out
     - 1
     - high with an output beat that has ``sof`` set, registered
   * - ``buf_error``
     - out
     - 1
     - one-cycle pulse after a buffer overflow and flush, registered
   * - ``wd_expired``
     - out
     - 1
     - input watchdog expired, level, registered
   * - ``framed``
     - out
     - 1
     - frame lock held, registered
   * - ``nco_word``
     - out
     - 32
     - total NCO frequency word, registered

3 Cycle conventions
===================

A signal "in cycle ``t``" is its value during clock cycle ``t``. Inputs in
cycle ``t`` are sampled at the rising edge that ends cycle ``t``, and a
register loaded at that edge shows its new value in cycle ``t + 1``.

The unit is active in cycle ``t`` when ``ctl.state`` is not ``LOCK_OFF``
and ``ctl.clear`` is low. In a cycle in which it is not active, every
pipeline valid bit loads zero, so input beats are dropped, beats in flight
are lost and no beat is emitted. In addition, ``ctl.clear`` loads every
register of the unit with its reset value (section 12).

An input beat is accepted in cycle ``t`` when ``in_beat.valid`` is high and
the unit is active.

4 NCO and derotator
===================

4.1 Frequency word
------------------

The acquisition word ``A`` (32 bits) is a register. At the end of a cycle
with ``tr_ctl.nco_wr`` high it loads ``tr_ctl.nco_word``. Otherwise, at the
end of a cycle with ``ctl.cma_entry`` high it loads zero. The NCO epoch
``epoch`` (3 bits) increments, modulo 8, at the end of every cycle with
``tr_ctl.nco_wr`` high, and ``ctl.cma_entry`` does not change it.

The total word is registered every cycle as ``nco_word = A + ft_word``
(modulo ``2^32``), from the values of ``A`` and ``ft_word`` in that cycle,
and drives the port ``nco_word``. The word in use ``F`` is ``nco_word``
delayed by two more cycles, which the products ``k * F`` for ``k = 1`` to
``2P - 1`` (modulo ``2^32``) need for their two adder stages. An epoch
value ``E`` is carried three cycles behind ``epoch`` so that it matches
``F``.

A beat accepted in cycle ``t`` is therefore derotated with

.. code-block:: text

   F = A(t - 3) + ft_word(t - 3)

where ``A(t - 3)`` includes every write made up to the end of cycle
``t - 4``, and is marked with the epoch ``E`` equal to the value of
``epoch`` in cycle ``t - 3``.

4.2 Phase
---------

The phase accumulator ``PHI`` (32 bits, a fraction of a turn) starts at
zero. For a beat accepted in cycle ``t``, sample ``k`` (``k = 0`` oldest)
gets the phase

.. code-block:: text

   theta(k) = PHI + k * F        (mod 2^32)

and at the end of cycle ``t`` the accumulator advances by one beat,
``PHI = PHI + 2P * F``. The accumulator moves only on accepted beats, so
it advances exactly once per input sample.

4.3 Sine and cosine table
-------------------------

The table ``SINTAB`` has 256 entries of 12 bits, ``SINTAB[a] = round(2047 *
sin(2 pi (a + 0.5) / 1024))`` for ``a = 0`` to 255, rounded half away from
zero. It is generated into ``osd_sincos_pkg``. The top 10 bits of the phase,
``u = theta[31:22]``, are split into the quadrant ``q = u[9:8]`` and the
address ``a = u[7:0]``, and ``~a`` is ``255 - a``. The half-step offset in
the table makes truncation of the phase unbiased.

The sine and cosine are formed as below.

.. list-table:: Quadrant mapping
   :header-rows: 1

   * - ``q``
     - ``sin``
     - ``cos``
   * - 0
     - ``SINTAB[a]``
     - ``SINTAB[~a]``
   * - 1
     - ``SINTAB[~a]``
     - ``-SINTAB[a]``
   * - 2
     - ``-SINTAB[a]``
     - ``-SINTAB[~a]``
   * - 3
     - ``-SINTAB[~a]``
     - ``SINTAB[a]``

4.4 Derotation
--------------

Each input sample ``x = xr + j xi`` (9-bit I and Q) of both polarizations is
multiplied by ``exp(-j 2 pi theta / 2^32)``, rounded half up and saturated
to the 10-bit output format.

.. code-block:: text

   dr = sat_10((xr * cos + xi * sin + 1024) >>> 11)
   di = sat_10((xi * cos - xr * sin + 1024) >>> 11)

The derotated beat, its epoch ``E`` and its valid bit are visible in cycle
``t + 4``.

5 Elastic buffer
================

5.1 Storage and positions
-------------------------

The buffer holds ``D = 8P`` samples per polarization, as four slots of one
beat. Sample positions count derotated samples since the last reset or
clear. The write position ``wr`` is always a multiple of ``2P``. A
derotated beat visible in cycle ``t + 4`` is written at the end of that
cycle to positions ``wr`` to ``wr + 2P - 1``, and its slot also stores its
epoch ``E``. The read position ``rd`` is the position of the oldest sample
that a later beat can use, and the fill is ``fill = wr - rd``, signed. The
sample at position ``n`` is stored at index ``n mod D``.

5.2 Emission rule
-----------------

In every active cycle the unit emits a beat (hands a window to the
interpolator) when

.. code-block:: text

   fill >= 2P + 4

using the register value of ``fill`` in that cycle. A buffer write becomes
part of ``fill`` in the cycle after the write, so an output beat leaves
``TR_LAT = 12`` cycles after the input beat that completed its samples,
when the buffer already held the rest. At most one beat is emitted per
cycle.

The emitted beat takes the window ``W[j]`` = sample at position ``rd + j``
for ``j = 0`` to ``2P + 3``, the timing state ``MU`` and ``DELTA`` of
section 6, and the tag fields of section 8, all from that cycle. The
epoch of the beat is the one stored with the slot that holds position
``rd``.

5.3 Pointer update
------------------

At the end of every active cycle, with ``w`` = 1 when a derotated beat is
written, ``emit`` = 1 when a beat is emitted, ``c`` the consumption of
section 6.1, and ``s`` = 1 when a frame sync is applied (section 9) with
offset ``k``:

.. code-block:: text

   wr'   = wr + 2P * w
   fill' = fill + 2P * w - c * emit - 2k * s
   rd'   = wr' - fill'

5.4 Overflow and flush
----------------------

When ``fill'`` exceeds ``D`` the buffer overflows. It is then flushed
instead: ``rd' = wr'`` and ``fill' = 0``, and ``buf_error`` is high in the
next cycle for one cycle. A beat emitted in the same cycle still leaves.
The timing loop, the counter and the NCO are not changed by a flush.

Because a beat is emitted only when all of its samples are held, the read
position never passes the write position in normal operation and the
buffer cannot underflow. The only way ``fill`` can become negative is the
slip of section 9, which makes the next emission wait for the missing
samples. One sync lowers ``fill`` by at most ``2P - 2``, and the input
refills it by ``2P`` per beat, so ``fill`` stays above ``-D`` unless syncs
arrive faster than input beats (``osd_acq`` sends one per frame lock). The
register is ``log2 D + 3`` bits wide.

6 Interpolator
==============

6.1 Timing state
----------------

Timing is counted in units of ``2^-21`` sample. The state is the
fractional delay ``MU`` (21 bits unsigned, the position of output sample 0
beyond input position ``rd + 1``), the per-sample increment ``DELTA``
(signed, ``|DELTA| <= 2^15``) from the loop of section 7, and the pending
centroid correction ``KICK`` (signed, ``|KICK| <= 2^19``).

When a beat is emitted, the advance, the consumption and the next delay
are

.. code-block:: text

   adv  = MU + 2P * DELTA + KICK           (-2^20 <= adv < 2^21 + 2^20)
   e    = adv >>> 21                       (-1, 0 or +1)
   c    = 2P + e                           (2P - 1, 2P or 2P + 1)
   MU'  = adv - e * 2^21

and ``KICK`` is consumed (section 7.3).

6.2 Sample positions
--------------------

Output sample ``i`` (``i = 0`` to ``2P - 1``) of an emitted beat lies at
window position ``i + 1 + s(i) / 2^21`` with

.. code-block:: text

   s(i)  = MU + i * DELTA
   e(i)  = s(i) >>> 21                     (-1, 0 or +1, 0 for i = 0)
   m(i)  = (s(i) - e(i) * 2^21) >>> 13     (8 bits, 0 to 255)
   b(i)  = i + e(i)                        (0 to 2P)

The interpolator taps of sample ``i`` are ``xm1 = W[b]``, ``x0 = W[b + 1]``,
``x1 = W[b + 2]`` and ``x2 = W[b + 3]``, separately for I and Q of each
polarization.

6.3 Farrow equations
--------------------

The interpolator is the cubic convolution kernel with ``a = -1/2`` in
Farrow form, evaluated by Horner's rule with ``m / 256`` as the fractional
delay. Coefficients are exact integers at twice their value, and each
Horner step rounds half up once.

.. code-block:: text

   C1 = x1 - xm1                                 (11 bits)
   C2 = 2 xm1 - 5 x0 + 4 x1 - x2                  (14 bits)
   C3 = -xm1 + 3 x0 - 3 x1 + x2                   (14 bits)
   H2 = (256 C2 + m C3 + 128) >>> 8              (15 bits)
   H1 = (256 C1 + m H2 + 128) >>> 8              (15 bits)
   y  = sat_10((512 x0 + m H1 + 256) >>> 9)

The output sample ``y`` has the scale of the input. With ``m = 0`` the
output equals ``x0`` exactly.

7 Timing loop
=============

7.1 Gardner detector
--------------------

For each output beat, with ``y[0]`` to ``y[2P - 1]`` the samples of one
polarization and ``q[0]``, ``q[1]`` the samples ``2P - 2`` and ``2P - 1`` of
the previous output beat (zero after reset or clear), the term of symbol
``n`` (``n = 0`` to ``P - 1``) is

.. code-block:: text

   a   = y[2n]
   b   = (n == 0) ? q[0] : y[2n - 2]
   h   = (n == 0) ? q[1] : y[2n - 1]
   g_n = (b.re - a.re) * h.re + (b.im - a.im) * h.im

and the detector output is ``G``, the sum of ``g_n`` over the ``P`` symbols
and both polarizations. ``G`` is positive when the samples are taken early.
It is normalized to eight symbols, ``GN = G * (8 / P)``, a 25-bit signed
value.

7.2 Proportional-integral loop
------------------------------

The gains are ``kp = tr_kp`` and ``ki = tr_ki`` when ``ctl.state`` is
``LOCK_TRACK`` in cycle ``t + 16``, and ``tr_kp_acq`` and ``tr_ki_acq``
otherwise. Here ``t + 12`` is the cycle in which the beat is visible at
``tr_beat`` and ``G`` is visible in cycle ``t + 16``. The products and sums
advance only in active cycles, so a beat reaches the loop registers only
when the unit is active in every cycle from ``t + 12`` to ``t + 17``. The
integrator ``INTEG`` (signed, units of ``2^-33`` sample per sample,
``|INTEG| <= 2^27``) and ``DELTA`` are then updated at the end of cycle
``t + 17`` from registers loaded at the end of cycle ``t + 16``.

.. code-block:: text

   prop   = GN >>> kp                                  (end of t + 16)
   inc    = (GN * 2^9) >>> ki                          (end of t + 16, 34 bits)
   DELTA  = clamp(prop + (INTEG >>> 12), 2^15)          (end of t + 17)

``DELTA`` uses the integrator value before the update. A decision in cycle
``t + 18`` or later uses the new ``DELTA``. The integral path therefore
runs ``2^-3`` below its register gain, which sets the damping at the
default gains (section 11). Apart from a reset or clear, ``DELTA`` changes
only at a Gardner update. The integrator update, which also takes the
centroid increment, is given in section 7.4.

7.3 Tap centroid
----------------

A centroid report (``tr_ctl.cent_valid``) gives the energy centroid of the
context's taps, ``centroid`` (12 bits, signed) in taps off centre, Q5.6,
positive when the energy sits at higher tap indices (older samples). A tap
is one sample. The timing then moves earlier by the scaled centroid in the
proportional path, and the per-sample increment falls by the scaled
centroid in the integral path. The gains are ``cent_kp`` and ``cent_ki``
of the active set in every lock state.

A report presented in cycle ``r`` is accepted when the unit is active in
cycle ``r``. Reports in other cycles are ignored. For an accepted report,
with ``cent_kp`` and ``cent_ki`` taken in cycle ``r``,

.. code-block:: text

   s     = centroid * 2^15                      (27 bits, 2^-21 sample)
   kick  = -(s >>> cent_kp)                     (28 bits)
   KICK  = clamp(KICK_base + kick, 2^19)        (end of r)
   CINC  = -(s >>> cent_ki)                     (end of r, 28 bits)

``KICK_base`` is zero when a beat is emitted in cycle ``r`` (the old
``KICK`` went into that beat's advance) and ``KICK`` otherwise. At the end
of a cycle with an emitted beat and no accepted report, ``KICK`` loads
zero, so reports accumulate until the next emitted beat takes them.
``2^19`` is a quarter of a sample. ``CINC`` has the unit of ``INTEG``
(``2^-33`` sample per sample).

The register ``CINC`` and its valid bit ``CV`` are loaded at the end of
every cycle. ``CV`` is one exactly when a report was accepted in that
cycle, and ``CINC`` holds the report's increment. ``CINC`` enters the
integrator at the end of cycle ``r + 1`` when the unit is active in cycle
``r + 1``. If it is not, the increment is lost. ``KICK`` takes every
accepted report at the end of cycle ``r`` as before.

In loop terms, one report moves the timing by ``2^-cent_kp`` of the
centroid, and the per-sample increment by ``2^-(cent_ki + 12)`` sample per
sample for each sample of centroid.

7.4 Integrator update
---------------------

At the end of every active cycle ``u``, with ``g`` = 1 when a Gardner
update of section 7.2 is made at the end of ``u`` and ``v`` = 1 when ``CV``
is set in cycle ``u``,

.. code-block:: text

   INTEG = clamp(INTEG + g * inc + v * CINC, 2^27)

with both terms added before the single clamp. When ``g`` = 1 in the same
cycle, ``DELTA`` is formed from ``INTEG`` before this update, so a
centroid increment reaches ``DELTA`` at the first Gardner update after the
end of cycle ``r + 1``, at the end of cycle ``r + 2`` at the earliest. A
decision in cycle ``r + 3`` or later can use it.

``ctl.cma_entry`` changes none of ``KICK``, ``CINC``, ``CV``, ``INTEG`` and
``DELTA``, so a sampling offset learned before a return to CMA is kept.
A frame sync, an overflow and a flush do not change them either.

8 Superframe counter and tags
=============================

The counter ``CNT`` (``log2 N`` bits) is the index of the next emitted beat.
An emitted beat takes ``beat_idx = CNT``, and ``CNT`` then increments
modulo ``N``. Before frame lock it runs free from zero.

The tag of an output beat is formed as below. "Emission" is the decision
cycle and "output" the cycle in which the beat is visible at ``tr_beat``,
seven cycles later.

.. list-table:: Tag fields
   :header-rows: 1

   * - Field
     - Value
   * - ``beat_idx``
     - ``CNT`` at emission, zero-extended to 12 bits
   * - ``sof``
     - ``beat_idx == 0``
   * - ``cfg_epoch``
     - ``cfg_epoch`` in the cycle before output
   * - ``nco_epoch``
     - epoch stored with the slot holding ``rd`` at emission
   * - ``framed``
     - ``framed`` at emission and ``framed`` in the cycle before output
   * - ``track``
     - ``ctl.state == LOCK_TRACK`` in the cycle before output
   * - ``bank``
     - zero

``sf_boundary`` is high in exactly the cycles in which an output beat with
``sof`` set is visible. Note that ``nco_epoch`` is the epoch of the oldest
sample of the window, so a beat marked with a new epoch holds only samples
derotated with the new word.

9 Frame lock
============

A frame sync in an active cycle (``sync.valid`` high) with header beat
``B = sync.beat_idx`` and header symbol ``k = sync.offset`` is applied at
the end of that cycle, together with any emission in that cycle.

.. code-block:: text

   fill'  = fill + 2P * w - c * emit - 2k
   CNT'   = (CNT + emit - B) mod N
   framed = 1

The beat emitted in the sync cycle keeps the old counting and its
``framed`` bit is the old one. The next emitted beat starts ``2k`` samples
further on and has ``beat_idx = (C - B) mod N``, where ``C`` is the index
it would have had, and ``framed`` set. Beats already in the interpolator
pipeline (emitted before the sync) leave unchanged. ``framed`` is cleared
by ``ctl.cma_entry`` and ``ctl.clear``, which win over a sync in the same
cycle, and a sync while ``framed`` is set is applied again.

10 Input watchdog
=================

The watchdog counter ``WD`` (16 bits) and the flag ``wd_expired`` are
updated at the end of every cycle.

.. code-block:: text

   if (in_beat.valid or ctl.state == LOCK_OFF or ctl.clear)
     WD = 0,  wd_expired = 0
   else
     WD = min(WD + 1, watchdog_limit),  wd_expired = (WD' == watchdog_limit)

With a limit of ``L`` and ``L`` consecutive cycles without a beat, the flag
is high from the next cycle until the cycle after a beat arrives.

11 Latency and loop stability
=============================

The latencies below are fixed.

.. list-table:: Latency
   :header-rows: 1

   * - Path
     - Cycles
   * - input beat to output beat, buffer already holding the rest
     - 12
   * - write of ``tr_ctl.nco_word`` to the first beat derotated with it
     - 4 (a beat accepted in cycle ``w + 4``)
   * - ``ft_word`` to the first beat derotated with it
     - 3
   * - emission to output
     - 7
   * - emission of a beat to the first emission using its correction
     - 13
   * - frame sync to the first emission with the new counting
     - 1

Per beat, the loop is ``tau(b+1) = tau(b) + 2P * DELTA(b)`` with ``DELTA``
driven by the detector output of beat ``b - 13`` (back-to-back beats, the
longest delay in beats). The detector slope measured on RRC 0.2 QPSK at a
complex RMS of 90 is about 2,640 per symbol and polarization per sample of
delay, so ``GN`` changes by about 42,200 per sample. The script
``dv/unit/osd_tr/tr_loop.py`` evaluates the sampled open loop. At the
register defaults (acquisition ``tr_kp_acq`` = 4, ``tr_ki_acq`` = 9,
tracking ``tr_kp`` = 6, ``tr_ki`` = 12) it gives the results below.

.. list-table:: Loop at the default gains
   :header-rows: 1

   * - P
     - Setting
     - Damping
     - Crossover (of symbol rate)
     - Phase margin
     - Gain margin
   * - 8
     - acquisition
     - 1.13
     - 4.1e-4
     - 63 degrees
     - 15 dB
   * - 8
     - tracking
     - 0.80
     - 1.1e-4
     - 66 degrees
     - 27 dB
   * - 4
     - acquisition
     - 0.80
     - 4.3e-4
     - 62 degrees
     - 21 dB
   * - 4
     - tracking
     - 0.57
     - 1.2e-4
     - 55 degrees
     - 33 dB
   * - 2
     - acquisition
     - 0.57
     - 4.8e-4
     - 52 degrees
     - 27 dB
   * - 2
     - tracking
     - 0.40
     - 1.5e-4
     - 42 degrees
     - 39 dB

A sampling-clock offset of 100 ppm needs ``DELTA`` of about 210, far
inside the clamp of ``2^15`` (1.6 percent), which the integrator holds as
``INTEG`` of about 860,000.

The centroid loop is evaluated per report by ``tr_loop.py --centroid 4,9``.
A report moves the timing by ``2^-cent_kp`` of the centroid and the
per-sample increment by ``2^-(cent_ki + 12)`` per sample of centroid, and
the integral path acts through the samples that pass until the next report
(15.625 samples per cycle at 3.125 GBd and 400 MHz). The correction is
taken to land 128 cycles after the data it measures. This covers the
window capture and pairing in the engine, the slot of 16 cycles and the
report at ``17 + NS`` cycles after it. The report spacing depends on the
lock state and on how many contexts acquire (section 9.1 of the interface
specification). At the register defaults (``cent_kp`` = 4, ``cent_ki`` = 9)
the script gives the results below.

.. list-table:: Centroid loop at the default gains, P = 8
   :header-rows: 1

   * - Case
     - Report spacing (cycles)
     - Damping
     - Crossover (rad per cycle)
     - Phase margin
     - Gain margin
   * - tracking, 2 slots per round
     - 128
     - 1.01
     - 5.0e-4
     - 71 degrees
     - 24 dB
   * - four contexts acquiring, 4 slots per round
     - 64
     - 1.43
     - 9.8e-4
     - 74 degrees
     - 20 dB
   * - one context acquiring, 10 slots per round
     - 25.6
     - 2.26
     - 2.4e-3
     - 68 degrees
     - 13 dB

``cent_ki`` = 9 gives a damping of one at the tracking report rate, where
the loop is slowest. The acquiring cases are overdamped because the
integral gain per report falls with the report spacing. A 100 ppm offset
that the Gardner term cannot see gives a timing lag of about 0.64 sample
through the proportional path alone with one context acquiring, and the
integrator removes it with a time constant of about 330 reports (8,400
cycles).

The figures above leave out the engine's own tap response, which lags the
timing by the time the taps take to follow it. Note that this lag lowers
the margins. With a first-order tap response of 1,024 cycles
(``--tap-lag 1024``) the phase margins fall to 44, 34 and 18 degrees in
the order of the table. A slower setting such as ``cent_kp`` = 5 and
``cent_ki`` = 11 keeps a damping of one in tracking and gives 59, 53 and 36
degrees with that lag, at half the learning speed.

12 Reset and clear
==================

``rst_n`` and ``ctl.clear`` set ``A``, ``epoch``, ``nco_word``, ``F``,
``PHI``, ``wr``, ``rd``, ``fill``, ``MU``, ``DELTA``, ``INTEG``, ``KICK``,
``CINC``, ``CV``, ``CNT``, ``framed``, ``WD``, ``wd_expired``,
``buf_error``, the previous detector samples and every valid bit to zero. A clear also wins over
``tr_ctl.nco_wr``, a centroid report and a frame sync in the same cycle.
The sample storage is not reset. The first beat accepted after a clear or
reset starts a new stream at position zero.

13 Assertions
=============

The unit checks the following properties with concurrent assertions.

* ``fill`` stays between ``-D`` and ``D``.
* A beat is emitted only with ``fill >= 2P + 4``, and its consumption is
  ``2P - 1``, ``2P`` or ``2P + 1``.
* An overflow is always flushed and flagged with ``buf_error``.
* The write position is a multiple of ``2P``.
* ``DELTA``, ``INTEG`` and ``KICK`` stay within their clamps.
* ``INTEG`` changes only at the end of an active cycle with a Gardner
  update or a pending centroid increment, and ``DELTA`` only with a
  Gardner update or a clear.
* A pending centroid increment follows an accepted report by one cycle.
* Consecutive output beats have ``beat_idx`` increasing by one modulo
  ``N``, unless a frame sync, a clear, a reset or an idle cycle came between
  their emissions.
* ``sf_boundary`` equals ``tr_beat.valid`` and ``sof``.
* ``wd_expired`` is low in the cycle after an input beat.

14 Verification
===============

The unit testbench ``tb_osd_tr`` compares every output of the unit and the
timing state ``MU``, ``KICK``, ``DELTA`` and ``INTEG``, in every cycle,
with a cycle-accurate reference model written from this document (a
SystemVerilog class), and adds checks against analytic values that do not
depend on the model. It builds at ``P = 4`` by default and at other
values with ``+define+TB_P=<P>``. The phases are listed below.

.. list-table:: Testbench phases
   :header-rows: 1

   * - Phase
     - Stimulus
     - Checked
   * - 1
     - random samples at 90 percent valid, random NCO writes, ``ft_word``,
       ``cma_entry``, centroid reports, frame syncs, clears, idle spells,
       loop and centroid gains and watchdog gaps (limit 60)
     - every output against the model, at least one framed beat, one
       watchdog expiry and one cycle in which a Gardner and a centroid
       increment both reach ``INTEG``
   * - 2
     - as phase 1 with more clears and resets in mid-traffic
     - every output against the model
   * - 3
     - a beat every cycle and large positive centroid reports
     - buffer overflows, flushes and ``buf_error`` against the model
   * - 4
     - three superframes of traffic
     - superframe boundaries and ``sof`` against the model
   * - 5, 6
     - raised-cosine QPSK (roll-off 0.2), 32,000 symbols at 96 percent
       valid, with a timing offset of +0.5 and -0.4 sample and a clock
       offset of +100 and -100 ppm, acquisition gains for the first half and
       tracking gains for the second
     - symbol-centre EVM below -25 dB after convergence, and the integrator
       within 40 units of the clock offset
   * - 7
     - complex tones with NCO words of 0.01 and 0.07 cycles per sample, loop
       gains of ``2^-31`` and a quarter-sample delay set by one centroid
       report, one frame sync with ``k = P - 1``
     - output against the cubic kernel applied to the analytic derotated
       tone (RMS error below 1 LSB, worst below 3 LSB), the preset index and
       a stream move of ``2P + 2k`` samples across the sync with no phase
       step
   * - 8
     - constant samples, so that ``G`` is exactly zero, and single centroid
       reports at chosen values and gains, including full-scale centroids
       at ``cent_kp`` = ``cent_ki`` = 0, a report followed by an idle
       cycle, a report in an idle cycle, a report in a clear cycle and a
       report with ``cma_entry``
     - every output against the model, and ``INTEG`` and the consumed
       advance against values computed by hand from section 7.3
   * - 9
     - constant samples and centroid reports alone, one every 128 cycles,
       each the timing error of a reference clock at +100 or -100 ppm taken
       96 cycles before the report, at the default centroid gains
     - every output against the model, ``INTEG`` within 5 percent of the
       offset (about 860,000) and the timing error within 1 sample after
       convergence

The results of the runs are given below.

.. list-table:: Results
   :header-rows: 1

   * - Build
     - Beats compared
     - Converged EVM (phases 5, 6)
     - Tone error, RMS and worst
     - Integrator learned from centroids (phase 9, +100 and -100 ppm)
     - Timing error, worst and last quarter (phase 9)
     - Result
   * - ``P = 4`` (``make unit-osd_tr``)
     - 173,937
     - -29.7 dB, -27.7 dB
     - 0.72 and 1.43 LSB
     - 97.8 and 98.2 percent
     - 1.37 and 0.11 sample
     - pass
   * - ``P = 2`` (``+define+TB_P=2``)
     - 312,712
     - -32.9 dB, -27.9 dB
     - 0.72 and 1.43 LSB
     - 97.3 and 97.7 percent
     - 0.74 and 0.06 sample
     - pass
   * - ``P = 8`` (``+define+TB_P=8``)
     - 105,968
     - -28.8 dB, -28.4 dB
     - 0.72 and 1.43 LSB
     - 99.0 and 99.4 percent
     - 2.49 and 0.18 sample
     - pass

The converged EVM is measured on the raw output against the ideal
constellation. It includes the response of the cubic kernel near the band
edge of the roll-off 0.2 signal, which is a linear filter for a steady
delay, and the jitter from the detector's pattern noise. The equalizer
that follows is not modelled here.

Phase 9 runs ``240000 / P`` cycles, so that each build sees about the same
number of input samples. The worst timing error comes early in the run,
before the integrator has learned the offset, and grows with the samples
per report. In phase 9 the engine is modelled as a pure delay, so the
tap response of section 11 is not included.
