=====================================
osd_tr unit specification
=====================================

1 Design
========

``osd_tr`` is the front of one lane. It derotates every input sample by the
carrier NCO, stores the derotated samples in an elastic buffer, and
resamples them with a cubic Farrow interpolator so that each output beat has
exactly two samples per symbol. A clock-tone detector over both
polarizations drives a proportional-integral timing loop once per window of
about 256 symbols. Its error is the argument of the determinant of a 2x2
clock-tone matrix, which follows the mean timing of the two principal
states at every DGD up to half a symbol and every principal-state angle,
where the Gardner error summed over X and Y has no slope. The loop locks
with either even or odd samples on symbol centres, and the parity it holds
at an entry to CMA places the engine's initial spike. The energy centroid
of the context's taps, reported by the engine after each served slot, is a
second error input of the same loop with its own proportional and integral
gains, which keeps the equalizer taps centred on a whole tap. The unit also
keeps the superframe beat counter, carries out the symbol slip at frame
lock, and watches the input for missing beats.

The data path is shown below. The numbers are the cycles, counted from the
cycle in which the input beat is presented, at which each result is
visible.

.. code-block:: text

   in_beat (0) -> phase (1) -> cos and sums (2) -> products (3) -> derotated (4)
        -> fill, emit decision (5) -> window (6) -> timing per sample (7)
        -> taps (8) -> Farrow coefficients (9) -> Horner 1 (10)
        -> Horner 2 (11) -> tr_beat (12)
   tr_beat (12) -> detector products (13) -> sums (14, 15, 16)
        -> window registers (w = 17, last beat of a window)
   w -> alignment (w + 1, w + 2, w + 3) -> operands (w + 4 to w + 16)
        -> products (w + 5 to w + 17) -> determinant, trace (w + 18)
        -> magnitude, S2 (w + 19) -> USED, TM, X0, Y0 (w + 20)
        -> CORDIC (w + 21 to w + 33) -> ERR (w + 34) -> gain shifts (w + 35)
        -> loop registers (w + 36)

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
       ``tr_ki_acq``, ``cent_kp``, ``cent_ki``, ``ted_window`` and
       ``ted_det_shift`` are used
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
     - ``state``, ``clear``, ``cma_entry`` and ``parity_flip`` are used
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
   * - ``nco_epoch``
     - out
     - 3
     - NCO epoch ``epoch`` of section 4.1, registered
   * - ``ted_parity``
     - out
     - 1
     - symbol-centre parity held since the last CMA entry or parity
       restart, registered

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

The sums are exact, so the hardware forms them from three real products per
sample instead of four. In the cycle of the table, the sample sum ``xr + xi``
(10 bits) and the phase sums ``cos - sin`` and ``cos + sin`` (13 bits) are
registered, the phase sums once for both polarizations. The products
``cos * (xr + xi)``, ``xi * (cos - sin)`` and ``xr * (cos + sin)`` are
registered in the next cycle, and their differences give the two sums above.

.. code-block:: text

   xr * cos + xi * sin = cos * (xr + xi) - xi * (cos - sin)
   xi * cos - xr * sin = cos * (xr + xi) - xr * (cos + sin)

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

and ``KICK`` is consumed (section 7.6).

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

7.1 Clock-tone products
-----------------------

The detector works on the samples of each output beat of both
polarizations together. For a beat visible at ``tr_beat`` in cycle ``b``,
``x[i]`` and ``y[i]`` (``i = 0`` to ``2P - 1``) are its samples, and
``qx[0]``, ``qx[1]``, ``qy[0]`` and ``qy[1]`` are the samples ``2P - 2``
and ``2P - 1`` of the previous output beat (zero after reset or clear).
For symbol ``n`` (``n = 0`` to ``P - 1``) and each polarization ``a`` the
centre, midpoint and difference are

.. code-block:: text

   c_a(n) = a[2n]
   m_a(n) = (n == 0) ? qa[1] : a[2n - 1]
   d_a(n) = ((n == 0) ? qa[0] : a[2n - 2]) - c_a(n)        (11 bits)

and the beat gives the nine sums below, with ``s(i) = +1`` for even ``i``
and ``-1`` for odd ``i``, and ``|v|^2 = v.re^2 + v.im^2``.

.. code-block:: text

   QX  = sum_i s(i) |x[i]|^2
   QY  = sum_i s(i) |y[i]|^2
   E   = sum_i (|x[i]|^2 + |y[i]|^2)
   R   = sum_i s(i) (x[i].re y[i].re + x[i].im y[i].im)
   I   = sum_i s(i) (x[i].im y[i].re - x[i].re y[i].im)
   GX  = sum_n (m_x.re d_x.re + m_x.im d_x.im)
   GY  = sum_n (m_y.re d_y.re + m_y.im d_y.im)
   TR  = sum_n (m_x.re d_y.re + m_x.im d_y.im + d_x.re m_y.re + d_x.im m_y.im)
   TI  = sum_n (m_x.im d_y.re - m_x.re d_y.im + d_x.im m_y.re - d_x.re m_y.im)

Every sum is exact. The products are the ``28P`` real products of the
beat, ``8P`` squares, ``8P`` products of ``x`` and ``y``, and ``12P``
products of a midpoint and a difference. Each product is registered in the
stage after ``b`` and the sums are formed by three stages of four-input
adders, so they are visible in cycle ``b + 4`` as 27-bit signed values.

In matrix terms, with ``r`` the 2-vector ``[x, y]``, the clock-tone matrix
of the window is ``C = D - j (G + G^H) / 2`` with ``D = sum s(i) r r^H``
and ``G = sum m (d)^H``. Its entries are

.. code-block:: text

   C_xx = QX - j GX        C_xy = (R + j I) - j (TR + j TI) / 2
   C_yy = QY - j GY        C_yx = conj(R + j I) - j (TR - j TI) / 2

summed over the beats of the window. ``GX + GY`` is the Gardner error of
the previous version of this unit, and ``QX + QY`` is the real part of
``tr D``.

7.2 Window
----------

The window is ``NB = max(ted_window, 1) * 8 / P`` beats, which is
``8 * max(ted_window, 1)`` symbols at every ``P``. The window count
``WC`` (9 bits) and nine accumulators (32 bits signed, one per sum) are
updated at the end of every active cycle ``b + 4`` in which the sums of a
beat are visible. The sums of a beat reach the window only when the unit is
active in every cycle from ``b`` to ``b + 4``.

* If ``WC >= NB - 1`` the beat closes the window. The window values are
  the accumulators plus the beat's sums, ``WC`` and the accumulators load
  zero, and ``PAR_LAST`` loads one when ``QX + QY`` of the window values is
  negative and zero otherwise.
* Otherwise each accumulator adds the beat's sum and ``WC`` increments.

A window that closes while the sequencer of section 7.3 is idle
(``SEQ = 0`` in cycle ``b + 4``) is taken. Its window values are loaded
into the window registers at the end of cycle ``b + 4`` and ``SEQ`` loads
18. A window that closes while ``SEQ`` is not zero is discarded, and only
its ``PAR_LAST`` is kept. With ``ted_window >= 3P`` no window is
discarded. ``ted_window`` is taken in cycle ``b + 4``.

The sums and the accumulators are wide enough for every window of 63 units
at full-scale input, so no sum wraps.

7.3 Exponent alignment and determinant
--------------------------------------

``w = b + 5`` is the first cycle in which the window registers of a taken
window are visible. ``SEQ`` decrements by one at the end of every active
cycle in which it is not zero, so it reads 18 in cycle ``w`` and zero
from cycle ``w + 18``. The steps below are tied to the cycles of the
window.

The nine values ``V[k]`` (33 bits signed) are the window registers with
every value except ``TR`` and ``TI`` doubled, in the order ``2 QX``,
``2 QY``, ``2 GX``, ``2 GY``, ``2 R``, ``2 I``, ``TR``, ``TI``, ``2 E``.
They bring the window to ``C2 = 2 C``, whose determinant has the argument
of ``det C`` without a halving.

.. code-block:: text

   cycle w       ORV   = OR over k of (V[k] xor (V[k] >>> 32))     (33 bits)
   cycle w + 1   L     = index of the highest one of ORV, plus one (0 if ORV = 0)
                 S     = max(L - 15, 0)
   cycle w + 2   A[k]  = V[k] >>> S                               (16 bits signed)

Each line is registered at the end of its cycle. ``A[k]`` lies in
``-2^15`` to ``2^15 - 1`` and is visible from cycle ``w + 3``. The names
``a1 a2 b1 b2 r i t1 t2 e`` stand for ``A[0]`` to ``A[8]`` in the order
above.

The determinant uses one 16 by 16 signed multiplier. In cycle ``w + 3 +
k`` (``k = 0`` to 12) the operand pair ``k`` of the table below is
registered. The product (32 bits signed) is registered in the next cycle,
and it is added into ``RE``, ``IM``, ``EE`` or ``TT`` at the end of cycle
``w + 5 + k``. ``RE`` and ``IM`` are 34 bits signed, ``EE`` is 32 bits and
``TT`` 33 bits. The trace operands are ``u = (a1 + a2) >>> 1`` and ``v =
(b1 + b2) >>> 1``, both 16 bits signed, so that ``u - j v`` is ``tr C`` at
the scale ``2^-S``.

.. list-table:: Multiplier schedule
   :header-rows: 1

   * - ``k``
     - Operands
     - Update at the end of cycle ``w + 5 + k``
   * - 0
     - ``a1 * a2``
     - ``RE = product``
   * - 1
     - ``b1 * b2``
     - ``RE = RE - product``
   * - 2
     - ``r * r``
     - ``RE = RE - product``
   * - 3
     - ``i * i``
     - ``RE = RE - product``
   * - 4
     - ``t1 * t1``
     - ``RE = RE + product``
   * - 5
     - ``t2 * t2``
     - ``RE = RE + product``
   * - 6
     - ``r * t1``
     - ``IM = 2 * product``
   * - 7
     - ``i * t2``
     - ``IM = IM + 2 * product``
   * - 8
     - ``a1 * b2``
     - ``IM = IM - product``
   * - 9
     - ``b1 * a2``
     - ``IM = IM - product``
   * - 10
     - ``e * e``
     - ``EE = product``
   * - 11
     - ``u * u``
     - ``TT = product``
   * - 12
     - ``v * v``
     - ``TT = TT + product``

``RE + j IM`` is then ``det C2`` at the scale ``2^-2S``, ``EE`` is
``(2 E)^2`` and ``TT`` is ``|tr C|^2`` at the same scale. All four are
final in cycle ``w + 18``.

7.4 Threshold and angle
-----------------------

The window is used when its determinant is not small against the window
energy. With ``|v|`` the exact magnitude of a signed value,

.. code-block:: text

   cycle w + 18  M     = max(|RE|, |IM|)                           (34 bits)
                 OR2   = (RE xor (RE >>> 33)) or (IM xor (IM >>> 33))
                 L2    = index of the highest one of OR2, plus one (0 if OR2 = 0)
                 S2    = max(L2 - 15, 0)
   cycle w + 19  USED  = M > (EE >> ted_det_shift)
                 TM    = (ctl.state is LOCK_CMA or LOCK_FOE) and (2 TT >= M)
                 X0    = TM ? (PARITY ? sat_16(-u) : u) : RE >>> S2   (16 bits signed)
                 Y0    = TM ? (PARITY ? v : sat_16(-v)) : IM >>> S2

are registered at the end of their cycles, with ``ted_det_shift``,
``ctl.state`` and ``PARITY`` taken in cycle ``w + 19``. ``M`` is at most
``sqrt(2)`` times ``|det|``, and the test compares ``|det C|`` with ``(sum
|r|^2)^2 / 2^ted_det_shift`` within that factor.

``TM`` selects the trace of ``C``, turned by half a turn on odd parity,
instead of the determinant. The determinant cannot tell the two sample
parities apart, so before SYNC a window whose trace is strong (DGD below
about ``T/4``, where ``|tr C|^2 >= 2 |det C|``) holds the loop on the
parity of the initial spike (section 7.8), which the first CMA entry after
a reset places without a measurement. The trace fades towards a DGD of
``T/2`` and the determinant takes over. From SYNC on only the determinant
is used, so a lock is never moved to the other parity in TRACK.

The argument of ``X0 + j Y0`` comes from a CORDIC in vectoring mode with
one stage per step. ``X`` and ``Y`` are 20 bits signed and ``Z``, the angle
in units of ``2^-16`` turn, is 18 bits signed. The first stage (cycle
``w + 20``) turns the vector into the right half plane.

.. code-block:: text

   if X0 >= 0:        X = 4 X0,   Y = 4 Y0,   Z = 0
   else if Y0 >= 0:   X = -4 X0,  Y = -4 Y0,  Z = 2^15
   else:              X = -4 X0,  Y = -4 Y0,  Z = -2^15

Step ``i`` (``i = 0`` to 11, cycle ``w + 21 + i``) is

.. code-block:: text

   if Y >= 0:  X' = X + (Y >>> i),  Y' = Y - (X >>> i),  Z' = Z + ATAN[i]
   else:       X' = X - (Y >>> i),  Y' = Y + (X >>> i),  Z' = Z - ATAN[i]

with ``ATAN[i] = round(2^16 * atan(2^-i) / (2 pi))``, the constants 8192,
4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10 and 5. The output stage
(cycle ``w + 33``) forms the error, 13 bits signed in units of ``2^-12``
sample, positive when the samples are taken early.

.. code-block:: text

   ERR = TM ? sat_13(-((Z + 4) >>> 3)) : sat_13(-((Z + 8) >>> 4))

``ERR`` and ``USED`` are visible in cycle ``w + 34``. A full turn of
``det C`` is one sample of the mean timing of the two principal states,
so the determinant error wraps at half a sample (``T/4``) and its stable
points repeat every sample. A full turn of the trace is two samples, so
the trace error wraps at one sample and has one stable point per symbol.

7.5 Loop update
---------------

The gains are ``kp = tr_kp`` and ``ki = tr_ki`` when ``ctl.state`` is
``LOCK_SYNC`` or ``LOCK_TRACK`` in cycle ``w + 34``, and ``tr_kp_acq`` and
``tr_ki_acq`` otherwise. Every taken window makes one loop update.

.. code-block:: text

   prop   = USED ? (ERR * 2^9) >>> kp : 0                 (end of w + 34, 22 bits)
   inc    = USED ? (ERR * 2^21) >>> ki : 0                (end of w + 34, 34 bits)
   DELTA  = clamp(prop + (INTEG >>> 12), 2^15)            (end of w + 35)

``DELTA`` uses the integrator value before the update, and a decision in
cycle ``w + 36`` or later uses the new value. The proportional term stays
in ``DELTA`` until the next loop update, so one window of ``ERR`` moves the
timing by about ``16 * ted_window * 2^-kp`` times the error. A window that
is not used still updates ``DELTA``, with ``prop = 0``, so a proportional
term never outlives its window. Apart from a reset, a clear or a CMA entry,
``DELTA`` changes only at a loop update.

The whole path, from the emission of a window's last beat to the first
emission that uses its correction, is 48 cycles (section 11).

7.6 Tap centroid
----------------

A centroid report (``tr_ctl.cent_valid``) gives the energy centroid of the
context's taps, ``centroid`` (12 bits, signed) in taps off centre, Q5.6,
positive when the energy sits at higher tap indices (older samples). A tap
is one sample. Only the part of the centroid off the nearest whole tap is
used,

.. code-block:: text

   cw = centroid[5:0], sign-extended                      (-32 to 31)

because the taps settle on either sample parity and a row shift moves the
centroid by one tap. The timing then moves earlier by the scaled ``cw`` in
the proportional path, and the per-sample increment falls by the scaled
``cw`` in the integral path. The gains are ``cent_kp`` and ``cent_ki`` of
the active set in every lock state.

A report presented in cycle ``r`` is accepted when the unit is active in
cycle ``r``. Reports in other cycles are ignored. For an accepted report, with ``cent_kp`` and ``cent_ki`` taken in
cycle ``r``,

.. code-block:: text

   s     = cw * 2^15                                  (21 bits, 2^-21 sample)
   kick  = -(s >>> cent_kp)                           (22 bits)
   KICK  = clamp(KICK_base + kick, 2^19)              (end of r)
   CINC  = -(s >>> cent_ki)                           (end of r, 22 bits)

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

7.7 Integrator update
---------------------

At the end of every active cycle ``u`` with ``ctl.cma_entry`` low, with
``g`` = 1 when a loop update of section 7.5 is made at the end of ``u`` and
``v`` = 1 when ``CV`` is set in cycle ``u``,

.. code-block:: text

   INTEG = clamp(INTEG + g * inc + v * CINC, INT_MAX)       INT_MAX = 1,310,720

with both terms added before the single clamp. ``INT_MAX`` is 152.6 ppm,
the specified sampling offset of 100 ppm plus a margin, so noise alone
cannot walk the integrator far outside the offsets that can occur. When
``g`` = 1 in the same cycle, ``DELTA`` is formed from ``INTEG`` before this
update, so a centroid increment reaches ``DELTA`` at the first loop update
after the end of cycle ``r + 1``.

7.8 CMA entry and sample parity
-------------------------------

At the end of an active cycle with ``ctl.cma_entry`` high,

.. code-block:: text

   INTEG  = 0
   DELTA  = 0
   PARITY = PAR_LAST

and a loop update or a centroid increment due at the end of that cycle is
dropped. ``KICK``, the window count, the accumulators and the sequencer
carry on. Every attempt therefore starts at most 100 ppm from the leaf,
as a first enable does. An offset learned in TRACK is not kept, because
the leaf can return at the other end of the specified range. A start
200 ppm off lies beyond what the loop pulls in while CMA settles at a DGD
near ``T/2``.

``PARITY`` drives the port ``ted_parity``. It is the symbol-centre parity
of the last window before the CMA entry, one when odd samples carry more
energy than even samples. ``osd_upd`` places the initial spike of the
initialise command of that CMA entry on tap ``CENTRE + ted_parity`` of XX
and YY, so the first outputs of CMA are taken at symbol centres whichever
lock point the loop holds. After a reset or a clear ``PAR_LAST`` is zero,
and the trace mode of section 7.4 then brings the loop to the even lock
point of the spike. At a DGD of ``T/2`` the sign of ``QX + QY`` fades and
both parities are equivalent.

At the end of an active cycle with ``ctl.parity_flip`` high and
``ctl.cma_entry`` low,

.. code-block:: text

   PARITY = 1 - PARITY

and nothing else changes. ``osd_ctx`` sends the pulse when CMA has settled
halfway with a row of taps spread over two taps, which at a DGD of ``T/2``
means that the measured parity was the wrong one, together with a new
initialise command. The command then places the spike on the other parity,
and every window whose cycle ``w + 19`` comes after the turn takes the
trace of section 7.4 with the new sign, so the trace holds the loop on the
new spike. ``INTEG``, ``DELTA``, ``PAR_LAST`` and the detector
carry on. A clear in the same cycle wins (section 12), and the next entry
to CMA loads ``PAR_LAST`` again, so a turn lasts until the next clear or
CMA entry.

The header search and the X/Y row shift work on symbol decisions and need
no change for the parity, and the centroid of section 7.6 accepts both.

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
     WD = min(WD + 1, watchdog_limit),
     wd_expired = wd_expired or (WD' == watchdog_limit)

With a limit of ``L`` and ``L`` consecutive cycles without a beat, the flag
is high from the next cycle until the cycle after a beat arrives. A limit
written below the running count takes effect at the end of the first cycle
in which ``glb_cfg`` shows it, when ``WD`` takes the new limit, so the flag
is high from the next cycle. A raised limit lets ``WD`` count on from its
value, and does not end an expiry already reached.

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
   * - output of a window's last beat to ``ERR``
     - 39 (``b`` to ``w + 34``)
   * - emission of a window's last beat to the first emission using its
       correction
     - 48
   * - frame sync to the first emission with the new counting
     - 1

The detector returns the mean timing error of a window in samples, so its
slope is one and needs no measurement. The loop is second order. Per
window of ``Tw = 16 * ted_window`` samples the proportional path moves the
timing by ``2^-kp * Tw`` times the error and the integral path moves the
per-sample increment by ``2^-ki`` times the error. The script
``dv/unit/osd_tr/tr_loop.py`` evaluates the open loop

.. code-block:: text

   L(s) = (2^-kp + 2^-ki / (Tw s)) / s * H(s)^2 * exp(-s Td)
   H(s) = (1 - exp(-s Tw)) / (s Tw)

in samples, where one ``H`` is the window average, the other the hold of
``DELTA`` over the next window, and ``Td`` the latency of 48 cycles with
beats back to back (``96 P`` samples, the longest in samples). At the
register defaults (``ted_window`` = 32, acquisition ``tr_kp_acq`` = 11,
``tr_ki_acq`` = 16 in CMA and FOE, tracking ``tr_kp`` = 12, ``tr_ki`` = 17
in SYNC and TRACK) it gives the results below.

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
     - 1.41
     - 1.6e-4
     - 47 degrees
     - 8.0 dB
   * - 8
     - tracking
     - 1.00
     - 8.0e-5
     - 58 degrees
     - 14 dB
   * - 4
     - acquisition
     - 1.41
     - 1.6e-4
     - 58 degrees
     - 12 dB
   * - 4
     - tracking
     - 1.00
     - 8.0e-5
     - 63 degrees
     - 18 dB
   * - 2
     - acquisition
     - 1.41
     - 1.6e-4
     - 63 degrees
     - 14 dB
   * - 2
     - tracking
     - 1.00
     - 8.0e-5
     - 66 degrees
     - 20 dB

The window average and the hold cost about ``Tw`` of delay together, so a
longer window or larger gains lower the margins at ``P = 8`` first. A
sampling-clock offset of 100 ppm needs ``DELTA`` of about 210, which the
integrator holds as ``INTEG`` of about 860,000, inside ``INT_MAX``.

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

The figures above leave out the engine's own tap response, the time the
taps take to follow a timing change. It was measured on the floating-point
receiver by ``dv/unit/osd_upd/tap_response.py``, which moves the timing of
``dgd_half_psp0`` subcarrier 0 (P = 8) by a quarter sample 4,096 cycles
after TRACK and then holds the timing loops. In the 35,584 cycles that
followed, the energy centroid of the taps moved by at most 0.021 tap, so a
first-order tap response takes at least 430,000 cycles. With that lag
(``--tap-lag 430000``) the phase margins are -65, -59 and -51 degrees in
the order of the table, and ``cent_kp`` = 5 with ``cent_ki`` = 11 gives -57,
-51 and -42 degrees. A slower tap response lowers them further. The
centroid path is therefore not a stable loop of its own at these gains,
because a centroid that the taps do not follow keeps driving the integrator.
It can only act as a small correction while the clock-tone detector holds
the timing.

12 Reset and clear
==================

``rst_n`` and ``ctl.clear`` set ``A``, ``epoch``, ``nco_word``, ``F``,
``PHI``, ``wr``, ``rd``, ``fill``, ``MU``, ``DELTA``, ``INTEG``, ``KICK``,
``CINC``, ``CV``, ``CNT``, ``framed``, ``WD``, ``wd_expired``,
``buf_error``, the previous detector samples, ``WC``, the window
accumulators, ``SEQ``, ``PAR_LAST``, ``PARITY`` and every valid bit to
zero. A clear also wins over ``tr_ctl.nco_wr``, a centroid report, a CMA
entry, a parity turn and a frame sync in the same cycle.

In a cycle in which the unit is not active, ``WC``, the window
accumulators and ``SEQ`` load zero as well, so a window or a determinant in
progress is abandoned and makes no loop update. The window registers, the
aligned values, ``RE``, ``IM``, ``EE`` and the CORDIC registers carry no
state between windows and are not reset.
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
* ``INTEG`` changes only at the end of an active cycle with a loop update,
  a pending centroid increment or a CMA entry, and ``DELTA`` only with a
  loop update, a CMA entry or a clear.
* ``INTEG`` and ``DELTA`` are zero after a CMA entry.
* ``PARITY`` changes only at a clear, a CMA entry or a parity turn, and a
  turn always changes it.
* ``WC`` stays below ``NB`` while ``ted_window`` is unchanged, and ``SEQ``
  stays below 19.
* A window is taken only with ``SEQ`` at zero, and the loop update of a
  taken window is made at the end of cycle ``w + 35`` unless the unit was
  inactive in between.
* The aligned values and ``X0``, ``Y0`` lie within 16 bits signed.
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
       ``cma_entry``, ``parity_flip`` (a tenth of them together with
       ``cma_entry``), centroid reports, frame syncs, clears, idle spells,
       loop and centroid gains, ``ted_window`` from 0 to 12 (so that windows
       are also discarded), ``ted_det_shift`` and watchdog gaps (limit 60)
     - every output and ``ted_parity`` against the model, at least one
       framed beat, one watchdog expiry and one cycle in which a loop and a
       centroid increment both reach ``INTEG``, ten parity turns, one turn
       meeting a CMA entry and one trace window used after a turn
   * - 2
     - as phase 1 with more clears and resets in mid-traffic
     - every output against the model
   * - 3
     - a beat every cycle and positive centroid reports of a quarter to
       half a tap at ``cent_kp`` = 0
     - buffer overflows, flushes and ``buf_error`` against the model
   * - 4
     - three superframes of traffic
     - superframe boundaries and ``sof`` against the model
   * - 5, 6
     - raised-cosine QPSK (roll-off 0.2), independent on X and Y, 32,000
       symbols at 96 percent valid, with a timing offset of +0.5 and -0.4
       sample and a clock offset of +100 and -100 ppm, in CMA with the
       acquisition gains for the first half and in TRACK with the tracking
       gains for the second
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
     - constant samples, so that every window has a zero determinant and is
       not used, and single centroid reports at chosen values and gains,
       including half a tap and whole taps at ``cent_kp`` = ``cent_ki`` =
       0, a report followed by an idle cycle, a report in an idle cycle, a
       report in a clear cycle, and a report with ``cma_entry`` after two
       cycles in TRACK with ``INTEG`` near the clamp
     - every output against the model, and ``INTEG`` and the consumed
       advance against values computed by hand from sections 7.6 and 7.8
       (the CMA entry restarts ``INTEG`` from zero)
   * - 9
     - constant samples and centroid reports alone, one every 128 cycles,
       each the timing error of a reference clock at +20 or -20 ppm taken
       96 cycles before the report, at the default centroid gains
     - every output against the model, ``INTEG`` within 5 percent of the
       offset (about 172,000) and the timing error within a quarter sample
       of a whole sample after convergence
   * - 10
     - input stopped in TRACK, then ``watchdog_limit`` lowered from 400 to
       50 after 80 cycles and from 1,000 to 100 after 300 cycles
     - every output against the model, and ``wd_expired`` high in the
       cycle after the one in which the lowered limit applies

The results of the runs are given below.

.. list-table:: Results
   :header-rows: 1

   * - Build
     - Beats compared
     - Converged EVM (phases 5, 6)
     - Integrator learned by the detector (phases 5, 6, +100 and -100 ppm)
     - Tone error, RMS and worst
     - Integrator learned from centroids (phase 9, +20 and -20 ppm)
     - Result
   * - ``P = 4`` (``make unit-osd_tr``)
     - 175,842
     - -30.2 dB, -28.4 dB
     - 97.5 and 99.1 percent
     - 0.72 and 1.39 LSB, 0.64 and 1.43 LSB
     - 96.9 and 99.1 percent
     - pass
   * - ``P = 2`` (``+define+TB_P=2``)
     - 312,345
     - -34.0 dB, -29.8 dB
     - 97.7 and 99.0 percent
     - 0.72 and 1.39 LSB, 0.64 and 1.43 LSB
     - 96.2 and 98.5 percent
     - pass
   * - ``P = 8`` (``+define+TB_P=8``)
     - 105,855
     - -28.4 dB, -27.6 dB
     - 97.8 and 99.3 percent
     - 0.72 and 1.39 LSB, 0.64 and 1.43 LSB
     - 98.2 and 100.5 percent
     - pass

In phase 1 at ``P = 4``, 3,003 windows closed, 601 were used and 73 of
those took the trace, 52 of them after a parity turn.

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
