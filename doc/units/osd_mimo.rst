=====================================
osd_mimo unit specification
=====================================

1 Design
========

``osd_mimo`` is the T/2-spaced 2x2 butterfly equalizer of one lane, with a
memoryless 2x2 input rotator at its head. Every input beat from ``osd_tr``
carries ``2P`` samples per polarization, and the unit returns ``P``
equalized symbols per polarization, one per even sample. Each symbol is
formed from a causal window of ``NTAPS`` samples per polarization, so
samples before the beat come from a history of earlier beats and no output
waits for a later beat.

The rotator multiplies every sample pair of a beat by one 2x2 complex
matrix ``R``, taken in the cycle in which the beat is accepted. A
polarization rotation that occurs after the DGD of the fiber needs its
correction ahead of the equalizer, where it is memoryless. ``R`` is adapted
once per beat from the decision-directed error of two symbols, formed with
the references of ``osd_cpr`` and brought back to the rotator output
through the three middle taps of the butterfly. A leak pulls ``R`` toward
identity, so the slow part of a rotation moves into the taps and the
polarization tracker of ``osd_cpr`` never shares a rotation with ``R``.
The history and the engine windows hold rotated samples, so the engine
adapts the taps to the samples that they filter.

The unit holds two tap banks. A filter block is one beat. The bank is
latched when the rotated beat enters the butterfly and travels with it in
``tag.bank``, so every product of a beat uses one bank. The engine writes
the inactive bank in one cycle and then requests a swap, which takes effect
for the next beat that enters.

The unit also exports, for every beat, the windows of two symbol positions
to the update engine.

The arithmetic is split into five modules. ``osd_mimo_rot`` applies ``R``
to the samples of a beat. ``osd_mimo_rot_upd`` pairs the references with
the outputs of the same beat and keeps ``R``. ``2P`` slices
(``osd_mimo_slice``), one for each output polarization and symbol position,
each hold the ``2 x NTAPS`` complex products of one output symbol, its
adder tree, the rounding and the saturation. ``osd_mimo_hist`` keeps a
sample history, once for the rotated samples of the butterfly and once for
the input samples that the update reads. The top module keeps the tap
banks, the window export, the tag pipeline and the terms that the slices
share.

2 Ports
=======

The ports are listed below. ``P`` is ``CFG.p`` and ``NTAPS`` is
``CFG.ntaps``. The struct types are the lane types of the interface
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
     - active control set, only ``rot_step`` and ``rot_leak`` are used
   * - ``ctl``
     - in
     - ``osd_ctx_ctl_t``
     - context control, ``state``, ``clear`` and ``cma_entry`` are used
   * - ``tr_beat``
     - in
     - ``tr_beat_t``
     - input beat, ``2P`` samples per polarization, sample 0 oldest
   * - ``eq_beat``
     - out
     - ``eq_beat_t``
     - equalized beat, ``P`` symbols per polarization
   * - ``win``
     - out
     - ``win_t``
     - engine windows of two symbol positions per beat, rotated samples
   * - ``dd_ref``
     - in
     - ``dd_ref_t``
     - references of two symbol positions per beat from ``osd_cpr``
   * - ``bank_req``
     - in
     - ``bank_req_t``
     - bank load and swap request
   * - ``bank_rsp``
     - out
     - ``bank_rsp_t``
     - bank state

3 Arithmetic
============

In this document ``C = 2 * floor(NTAPS / 4)`` is the centre tap of the
update engine, ``L = ceil(15 / P)`` is the lookahead of ``osd_cpr`` in
beats and ``sat_w(v)`` clamps ``v`` to ``-2^(w-1)`` to ``2^(w-1) - 1``.
Every shift ``>>>`` is arithmetic, so it rounds toward minus infinity.

3.1 Input rotation
------------------

``R`` has the entries ``R[q][p]``, where ``p`` is the input polarization
and ``q`` the rotated one (0 for ``x``, 1 for ``y``). The real and
imaginary parts of every entry are 14-bit signed with 12 fraction bits, so
identity is 4096 on the real parts of ``R[0][0]`` and ``R[1][1]`` and zero
elsewhere. A beat accepted in cycle ``t`` (``tr_beat.valid`` high and
``ctl.clear`` low) uses ``R`` of cycle ``t`` for all of its samples. For
every sample ``i`` of the beat, with the input samples ``x_0 = x[i]`` and
``x_1 = y[i]``, the rotated samples are

.. code-block:: text

   S_q.re = sum_{p=0}^{1} R[q][p].re * x_p.re - R[q][p].im * x_p.im
   S_q.im = sum_{p=0}^{1} R[q][p].re * x_p.im + R[q][p].im * x_p.re
   v_q.re = sat_10((S_q.re + 2048) >>> 12)
   v_q.im = sat_10((S_q.im + 2048) >>> 12)

and ``v_0`` and ``v_1`` take the places of ``x[i]`` and ``y[i]`` in the rest
of the unit. At identity every rotated sample equals its input sample.

3.2 Sample window
-----------------

Let ``H = NTAPS - 1``. For a rotated beat, the extended sample sequence of
polarization ``q`` (``x`` or ``y``) is ``e[n]`` for ``n = 0`` to
``H + 2P - 1``, where ``e[0]`` to ``e[H-1]`` are the last ``H`` rotated
samples of that polarization from earlier accepted beats (oldest first)
and ``e[H + i]`` is rotated sample ``i`` of the beat. Sample ``2j - k`` of
the beat is ``e[H + 2j - k]``. After the beat, the history becomes
``e[2P]`` to ``e[2P + H - 1]``.

The history is zero after reset and after a clear, and it advances only
with accepted beats.

3.3 Butterfly
-------------

For symbol position ``j`` (0 to ``P - 1``) the unit computes the exact
complex sums

.. code-block:: text

   AX[j] = sum_{k=0}^{NTAPS-1} hxx[k]*x(2j-k) + hxy[k]*y(2j-k)
   AY[j] = sum_{k=0}^{NTAPS-1} hyx[k]*x(2j-k) + hyy[k]*y(2j-k)

where ``x`` and ``y`` are the rotated samples, ``hxx``, ``hxy``, ``hyx`` and
``hyy`` are filters 0, 1, 2 and 3 of the bank carried by the beat, and the
product is the plain complex product without conjugation:
``(a + jb)(c + jd) = (ac - bd) + j(ad + bc)``. Samples are 10-bit integers
and taps are 12-bit with 8 fraction bits, so every real product fits 22
bits and each sum is kept exactly (30 bits are carried).

3.4 Rounding and saturation
---------------------------

Each real and imaginary part ``A`` of ``AX[j]`` and ``AY[j]`` is brought
back to the sample scale by dropping the ``TAP_FRAC = 8`` fraction bits,
rounding half up, and is then saturated to the 12-bit symbol range.

.. code-block:: text

   r   = floor((A + 128) / 256)
   out = min(max(r, -2048), 2047)

A tap of 256 (1.0) on ``hxx[0]`` with all other taps zero and ``R`` at
identity therefore gives ``X[j] = x(2j)`` exactly.

3.5 Engine windows
------------------

For every accepted beat the unit exports the windows of the positions
``j0 = beat_idx mod (P/2)`` and ``j1 = j0 + P/2``. The element
``win.win[pick][pol][k]`` is the rotated sample ``e[H + 2j - k]`` of
polarization ``pol`` (0 for ``x``, 1 for ``y``) with ``j = j0`` for
``pick = 0`` and ``j = j1`` for ``pick = 1``. ``win.tag`` is the beat tag
with ``bank`` set as in section 5.

4 Rotator adaptation
====================

4.1 Control set
---------------

The unit copies ``rot_step`` and ``rot_leak`` from ``ctx_cfg`` in the cycle
in which a beat is accepted with ``sof`` set, or with a ``cfg_epoch`` that
differs from that of the previously accepted beat, and for the first beat
accepted after reset or a clear. The copies are zero after reset and a
clear. The update below reads the copies. A step of 0 turns the adaptation
off, so ``R`` stays at identity, and a leak of 0 turns the leak off.

4.2 Pairing buffer
------------------

The gradient reads the taps ``C - 1``, ``C`` and ``C + 1`` of every
filter, numbered ``a = 0``, 1 and 2 (tap ``C - 1 + a``). At a DGD of T/2
each row of the equalizer has its energy on two adjacent taps, and a
gradient through tap ``C`` alone is then biased.

The unit keeps, for each beat, the two equalized symbols of the picks and
the input samples under their gradient taps until ``osd_cpr`` returns the
references of the same beat. For pick ``i`` (``j_i`` as in section 3.5) and
output polarization ``o``, ``y[i][o]`` is symbol ``j_i`` of ``eq_beat``
polarization ``o``. For input polarization ``p``, ``u[i][a][p]`` is input
sample ``2 j_i - (C - 1 + a)`` of polarization ``p`` before the rotation,
so 12 samples are kept per beat. An index below zero reaches into a raw
history of the last ``C + 1`` input samples per polarization of earlier
accepted beats, which is zero after reset and a clear and advances with
accepted beats.

The buffer has ``Q`` entries, where ``Q`` is the smallest power of two of
at least ``L + CPR_LAT + 1`` (32 for ``P`` = 8 and 4, 64 for ``P`` = 2).
With this depth an entry outlives the return of its reference. Each entry
holds ``beat_idx``, ``framed`` and ``nco_epoch`` of the tag, ``y`` and ``u``,
and a valid bit.

.. list-table:: Pairing buffer
   :header-rows: 1

   * - Event
     - Condition
     - Effect
   * - write
     - ``eq_beat.valid`` high and ``ctl.clear`` low
     - entry ``beat_idx mod Q`` takes the beat, its valid bit sets
   * - pairing
     - ``dd_ref.valid`` high in cycle ``d`` and ``ctl.clear`` low
     - entry ``dd_ref.tag.beat_idx mod Q`` is read
   * - paired
     - the entry's valid bit is set at the start of ``d``, its
       ``beat_idx``, ``framed`` and ``nco_epoch`` equal those of
       ``dd_ref.tag``, and no write to the same entry is made in ``d``
     - the update of section 4.4 is made for this beat
   * - dropped
     - any other reference
     - no update

An entry that is overwritten before its reference returns is dropped
without an update, and so is a reference without its entry.

4.3 Error and back-projection
-----------------------------

For a paired beat, with ``ref[i][o]`` the reference ``dd_ref.ref_rot[i][o]``,
the error in the equalizer output domain is exact in 13 bits.

.. code-block:: text

   err[i][o] = ref[i][o] - y[i][o]

The error is brought back to the rotator output through each gradient
tap ``g[a][o][q]``, tap ``C - 1 + a`` of filter ``2o + q`` of bank
``active`` in cycle ``d + 2``. The taps are conjugated, and every sum is
exact (28 bits are carried).

.. code-block:: text

   B[a][i][q].re = sum_{o=0}^{1} g[a][o][q].re * err[i][o].re + g[a][o][q].im * err[i][o].im
   B[a][i][q].im = sum_{o=0}^{1} g[a][o][q].re * err[i][o].im - g[a][o][q].im * err[i][o].re
   eps[a][i][q]  = sat_16((B[a][i][q] + 128) >>> 8), real and imaginary parts alike

4.4 Gradient and update
-----------------------

The gradient of entry ``R[q][p]`` correlates the back-projected error of
each tap with the conjugate of the input sample under that tap. The sums
over the picks (``T``, cycle ``d + 6``) and over the taps (``G``, cycle
``d + 7``) are exact, in 28 and 30 bits.

.. code-block:: text

   T[a][q][p].re = sum_{i=0}^{1} eps[a][i][q].re * u[i][a][p].re + eps[a][i][q].im * u[i][a][p].im
   T[a][q][p].im = sum_{i=0}^{1} eps[a][i][q].im * u[i][a][p].re - eps[a][i][q].re * u[i][a][p].im
   G[q][p]       = sum_{a=0}^{2} T[a][q][p], real and imaginary parts alike

Each entry has an accumulator ``Acc[q][p]`` of 22-bit signed real and
imaginary parts with 20 fraction bits. Identity ``I`` is ``2^20`` on the
real parts of ``Acc[0][0]`` and ``Acc[1][1]`` and zero elsewhere. With the
step ``s`` copy read in cycle ``d + 8`` and the leak ``k`` copy read in
cycle ``d + 9``, every part of every accumulator is updated at the end of
cycle ``d + 9`` as follows.

.. code-block:: text

   lk  = (k == 0) ? 0 : (Acc - I) >>> k
   Acc = sat_22(Acc + (G >>> s) - lk)

The hardware clamps ``G >>> s`` to 24 bits before the sum, which changes
no result because any value beyond that range saturates ``Acc``. The
update is made only when ``s`` is not zero and ``ctl.state`` is SYNC or
TRACK in cycle ``d + 9``. Otherwise it is discarded, and ``Acc`` keeps its
value.

``R`` follows the accumulators one cycle later. At the end of every cycle
each part of ``R`` becomes ``sat_14((Acc + 128) >>> 8)`` of that cycle's
``Acc``. An update made at the end of cycle ``d + 9`` therefore reaches
``R`` at the end of cycle ``d + 10``, and the first beat to use it is the
one accepted in cycle ``d + 11`` or later.

4.5 Reset, clear and entry to CMA
---------------------------------

``Acc`` and ``R`` return to identity after ``rst_n`` and at the end of every
cycle with ``ctl.clear`` or ``ctl.cma_entry`` high, which wins over an
update in the same cycle. ``ctl.cma_entry`` leaves the pairing buffer and
the updates in flight alone. They are discarded until the state reaches
SYNC, so ``R`` stays at identity from an entry to CMA until the first
update in SYNC. ``ctl.clear`` also clears every valid bit of the pairing
buffer, the raw history and the control set copies, and drops every
update in flight and every reference of the clear cycle.

4.6 Loop gain
-------------

An update changes the equalizer output by about ``2 |g|^2 |x|^2 2^-(20 + s)``
times the error, with ``|g|^2`` the energy of the three gradient taps of a
row and ``|x|^2`` the mean input sample energy. With ``|g|`` near the
initial spike of 4.0 and the interface specification's sample level
(complex RMS about 90), this is about ``0.25 * 2^-s``. With every cycle
valid the delay from a beat's acceptance to the first beat that uses its
update is ``L + 45`` beats (47 at ``P = 8``, 53 at ``P = 2``), and a
first-order loop with a delay of ``D`` updates is stable below
``2 sin(pi / (2 (2D + 1)))``, which is 0.033 at ``P = 8`` and 0.029 at
``P = 2``. A step of 4 or more is therefore needed. The leak moves ``Acc - I`` toward zero by the fraction
``2^-k`` per update.

4.7 Loss at 50 krad/s
---------------------

The losses of the floating-point receiver with the rotator off, with the
former gradient through tap ``C`` alone at its best setting (step 7, leak
8) and with the gradient of section 4.4 at step 7 and leak 12 are listed
below, measured by ``make study-rot`` (P = 8, 11 taps, one subcarrier, six
superframes, timing loop held). Every loss is in dB against the static
channel of the same DGD, modulation and SNR with the rotator off.

.. list-table:: Rotator loss at 50 krad/s, in dB
   :header-rows: 1

   * - Channel
     - SNR (dB)
     - QPSK off
     - QPSK former 7/8
     - QPSK 7/12
     - 16QAM off
     - 16QAM former 7/8
     - 16QAM 7/12
   * - DGD 0, static
     - 14
     - 0.00
     - 0.01
     - 0.02
     - 0.00
     - 0.00
     - 0.00
   * - DGD 0, static
     - 20
     - 0.00
     - 0.01
     - 0.02
     - 0.00
     - 0.01
     - 0.01
   * - DGD T/4, static
     - 14
     - 0.00
     - 0.01
     - 0.02
     - 0.00
     - -0.01
     - 0.00
   * - DGD T/4, static
     - 20
     - 0.00
     - 0.01
     - 0.02
     - 0.00
     - -0.01
     - -0.01
   * - DGD T/2, static
     - 14
     - 0.00
     - 0.01
     - 0.02
     - 0.00
     - -0.05
     - -0.02
   * - DGD T/2, static
     - 20
     - 0.00
     - 0.01
     - 0.01
     - 0.00
     - -0.01
     - -0.06
   * - 50 krad/s before DGD T/2
     - 14
     - 0.12
     - 0.13
     - 0.30
     - 0.22
     - 0.21
     - 0.64
   * - 50 krad/s before DGD T/2
     - 20
     - 0.35
     - 0.34
     - 0.85
     - 0.40
     - 0.32
     - 0.50
   * - 50 krad/s after DGD T/2
     - 14
     - 0.83
     - 0.53
     - 0.10
     - 2.47
     - 1.59
     - 0.77
   * - 50 krad/s after DGD T/2
     - 20
     - 2.22
     - 1.48
     - 0.24
     - 2.29
     - 1.75
     - 0.44

With the three taps the leak can be lowered to 12 at a cost of no more than
0.02 dB on a static channel, and the loss after the DGD falls to 0.24 dB
(QPSK) and 0.44 dB (16QAM) at 20 dB. The same setting costs more on a
rotation before the DGD, 0.85 dB (QPSK) and 0.50 dB (16QAM) at 20 dB
against 0.35 and 0.40 dB with the rotator off. A stronger leak moves both
figures back toward those of the rotator off.

5 Tap banks
===========

5.1 Load and swap
-----------------

The unit keeps two banks of ``4 x NTAPS`` taps, a register ``active`` and a
flag ``swap_pending``. A beat enters the butterfly two cycles after it is
accepted, unless a clear falls in between, and it then uses bank
``active`` of its entry cycle, and ``tag.bank`` is set to it. The rules
below are evaluated in every cycle from the register values at its start.

.. list-table:: Bank requests
   :header-rows: 1

   * - Request
     - Accepted when
     - Effect at the end of the cycle
   * - ``bank_req.load``
     - ``load_ok`` is high and ``ctl.clear`` is low
     - bank ``!active`` takes ``bank_req.taps``, and a load is recorded
   * - ``bank_req.swap``
     - a load was accepted since the last accepted swap (or in this cycle),
       ``swap_pending`` is low and ``ctl.clear`` is low
     - ``active`` inverts, ``swap_pending`` sets and the load record clears

``swap_pending`` clears at the end of the next cycle in which a beat
enters the butterfly, because that beat is the first to use the new bank.
A beat that enters in the cycle of the swap request still uses the old
bank. A request that is not accepted is ignored and leaves no trace.

The response depends on registers only, never on a request of the same cycle.

.. list-table:: Bank response
   :header-rows: 1

   * - Field
     - Value
   * - ``active``
     - ``active``, the bank of the next beat to enter the butterfly
   * - ``swap_pending``
     - ``swap_pending``
   * - ``load_ok``
     - ``swap_pending`` low, and no beat of bank ``!active`` in the
       tap-reading stage

A beat reads the taps of its bank in one stage only, the tap-reading stage
of section 6, in the cycle after it enters the butterfly. A load accepted
in cycle ``t`` writes bank ``!active`` of cycle ``t`` at the end of that
cycle, so it reaches only beats that enter after a later swap. A load and
a swap accepted in one cycle take effect together for the next entering
beat. The gradient taps of section 4.3 are read from bank ``active`` without
regard to loads, so an update may use taps that no beat has used yet.

5.2 Clear
---------

When ``ctl.clear`` is high in a cycle, at the end of that cycle both banks
become zero, ``active`` becomes 0, ``swap_pending`` and the load record
clear, the history becomes zero and every beat in the pipeline, rotator
stages included, is dropped. A beat offered in the same cycle is dropped,
and a same-cycle load or swap is ignored. No ``eq_beat`` or ``win`` is
valid for a dropped beat. Outputs presented in the clear cycle itself are
not affected. The rotator state is handled as in section 4.5.

Reset has the same effect as a clear.

6 Timing
========

The unit has no backpressure and a fixed latency. A beat accepted in cycle
``t`` enters the butterfly in cycle ``t + ROT_LAT`` (``t + 2``), appears on
``win`` in cycle ``t + 3`` and on ``eq_beat`` in cycle
``t + ROT_LAT + MIMO_LAT`` (``t + 10``), with its tag unchanged except
``bank``. Gaps pass through unchanged. The pipeline is shown below.

.. list-table:: Pipeline stages
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``t``
     - beat accepted, ``R`` read, rotator products, raw picks taken,
       control set copied
   * - ``t + 1``
     - rotator sums
   * - ``t + 2``
     - rotator rounding and saturation, beat enters the butterfly, window
       and history formed, bank latched
   * - ``t + 3``
     - extended samples registered, ``win`` valid, taps read
   * - ``t + 4``
     - three real products per complex tap
   * - ``t + 5``
     - complex products, summed over both input polarizations
   * - ``t + 6`` to ``t + 8``
     - adder tree, four terms to one per stage
   * - ``t + 9``
     - rounding
   * - ``t + 10``
     - saturation, ``eq_beat`` valid, pairing buffer written

The update runs in the following cycles after a reference is valid in
cycle ``d``.

.. list-table:: Update stages
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``d``
     - reference valid, pairing buffer read
   * - ``d + 1``
     - tags compared, error formed
   * - ``d + 2``
     - gradient taps read, back-projection products
   * - ``d + 3``
     - back-projection sums
   * - ``d + 4``
     - rounding and saturation of ``eps``
   * - ``d + 5``
     - gradient products
   * - ``d + 6``
     - sums over the picks, one per tap
   * - ``d + 7``
     - sum over the taps
   * - ``d + 8``
     - step shift
   * - ``d + 9``
     - leak and accumulator update
   * - ``d + 10``
     - ``R`` registered

The references of beat ``b`` return in cycle ``t_eq(b + L) + CPR_LAT``,
where ``t_eq(n)`` is the cycle in which beat ``n`` is valid on
``eq_beat``. The update is thus made once per beat, and the pipeline takes
a new reference in every cycle.

Each complex product of the butterfly and of the rotator uses three real
multipliers. For a sample ``a + jb`` and a coefficient ``c + jd`` the unit
forms ``c(a + b)``, ``a(d - c)`` and ``b(c + d)``, and then

.. code-block:: text

   re = c(a + b) - b(c + d) = ac - bd
   im = c(a + b) + a(d - c) = ad + bc

In the butterfly, the pre-added terms ``a + b`` (11 bits), ``d - c`` and
``c + d`` (13 bits) are formed once in the top module in the tap-reading
stage, from the registered samples and the taps of the beat's bank, and
every slice takes them from there. Each of the three products is exact in
23 bits, so the result equals that of the four-product form of section 3.3
bit for bit. In the rotator, ``a + b`` of each input sample is shared by
both rotated polarizations, and ``d - c`` and ``c + d`` (15 bits) are formed
from the ``R`` register in the product stage. The rotator costs ``8P``
complex products per beat, or ``24P`` real multipliers. The update uses
192 real multipliers of 16 bits or less in the plain four-product form.

7 Assertions
============

The unit checks the following properties in simulation.

.. list-table:: Assertions
   :header-rows: 1

   * - Property
     - Meaning
   * - bank write never hits the bank of a beat in the tap-reading stage
     - no filter block mixes tap banks
   * - an accepted load has ``swap_pending`` low and no beat of the inactive
       bank in the tap-reading stage
     - loads only at allowed times
   * - an accepted swap follows an accepted load
     - swap only after a load
   * - an accepted swap has ``swap_pending`` low
     - at most one swap pending
   * - ``eq_beat.valid`` follows an accepted beat by ``ROT_LAT + MIMO_LAT``
       cycles with no clear in between
     - fixed latency
   * - the complex sums of every slice equal the four-product form of its
       inputs two cycles earlier
     - three-product form is exact
   * - the rotator sums equal the four-product form of their inputs
     - three-product form is exact
   * - ``R`` is at identity from an entry to CMA until the first update
     - entry to CMA resets the rotator
   * - ``R`` changes only one cycle after an update of this lane's own
       paired beat, or after reset, a clear or an entry to CMA
     - no other beat, context or state moves ``R``
   * - an update is made only in SYNC or TRACK and with a step above zero
     - gating
   * - a paired read never meets a write of the same entry
     - the pairing buffer is read only where it is defined

8 Verification
==============

The unit testbench (``dv/unit/osd_mimo``, run by ``make unit-osd_mimo``)
runs three configurations side by side: the default build (P = 8, 11 taps),
P = 2 with 7 taps, and P = 4 with 21 taps. Each one drives 20,000 cycles of
random samples, tags and valid gaps, with random tap loads and swap requests
that include requests while ``load_ok`` is low or a swap is pending, clears
and resets in mid-traffic. References are sent for the beats on
``eq_beat`` after a random lag, some with a wrong tag, some dropped and
some after their entry has been overwritten. The lock state, the entries
to CMA, ``rot_step`` (0 to 31) and ``rot_leak`` (0 to 31) are drawn at
random. A reference model written from sections 3 to 5 predicts
``eq_beat``, ``win``, ``bank_rsp`` and ``R`` in every cycle, and the
testbench compares them bit for bit. The traffic changes character every
1,000 cycles (gap rate, request rates, sample, tap and reference ranges),
so both saturated and unsaturated outputs, rotated samples and
accumulators are checked. The results are listed below.

.. list-table:: Unit test results
   :header-rows: 1

   * - Configuration
     - Beats checked
     - Swaps taken
     - Loads refused
     - Clears
     - Resets
     - References paired
     - Updates made
     - Mismatches
   * - P = 8, 11 taps
     - 15,505
     - 1,274
     - 352
     - 36
     - 7
     - 7,967 of 10,084
     - 4,547
     - 0
   * - P = 2, 7 taps
     - 16,684
     - 1,225
     - 255
     - 31
     - 10
     - 7,946 of 9,359
     - 1,680
     - 0
   * - P = 4, 21 taps
     - 15,369
     - 1,173
     - 271
     - 33
     - 8
     - 6,905 of 11,023
     - 4,956
     - 0

The assertions of section 7 were enabled in these runs.

The bank rules are also proved by k-induction (depth 12) with SymbiYosys at
P = 2 and 7 taps (task ``osd_mimo_bank.bank`` of ``make formal``, harness
in ``dv/unit/osd_mimo/formal``). The harness leaves reset, clear, beats,
loads and swaps free after a reset in the first cycle, holds the rotator
off, and proves the following: no load is accepted while a beat of the
target bank is in the tap-reading stage, ``load_ok`` is low while a swap is
pending, every beat uses the bank that was active when it entered the
butterfly, a bank change follows a swap request and an accepted load with
no swap pending, and a pending swap ends only with an entering beat. The
proof passes.
