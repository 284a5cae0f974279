=====================================
osd_mimo unit specification
=====================================

1 Design
========

``osd_mimo`` is the T/2-spaced 2x2 butterfly equalizer of one lane. Every
input beat from ``osd_tr`` carries ``2P`` samples per polarization, and the
unit returns ``P`` equalized symbols per polarization, one per even sample.
Each symbol is formed from a causal window of ``NTAPS`` samples per
polarization, so samples before the beat come from a history of earlier
beats and no output waits for a later beat.

The unit holds two tap banks. A filter block is one beat. The bank is
latched when the beat enters and travels with it in ``tag.bank``, so every
product of a beat uses one bank. The engine writes the inactive bank in one
cycle and then requests a swap, which takes effect for the next beat that
enters.

The unit also exports, for every beat, the windows of two symbol positions
to the update engine.

The arithmetic is split into ``2P`` slices (``osd_mimo_slice``), one for each
output polarization and symbol position. A slice holds the ``2 x NTAPS``
complex products of one output symbol, its adder tree, the rounding and the
saturation. The top module keeps the tap banks, the sample history, the
window export, the tag pipeline and the terms that the slices share.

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
   * - ``ctl``
     - in
     - ``osd_ctx_ctl_t``
     - context control, only ``clear`` is used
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
     - engine windows of two symbol positions per beat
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

3.1 Sample window
-----------------

Let ``H = NTAPS - 1``. For an input beat, the extended sample sequence of
polarization ``q`` (``x`` or ``y``) is ``e[n]`` for ``n = 0`` to
``H + 2P - 1``, where ``e[0]`` to ``e[H-1]`` are the last ``H`` samples of
that polarization from earlier accepted beats (oldest first) and
``e[H + i]`` is sample ``i`` of the beat. Sample ``2j - k`` of the beat is
``e[H + 2j - k]``. After the beat, the history becomes ``e[2P]`` to
``e[2P + H - 1]``.

The history is zero after reset and after a clear, and it advances only on
accepted beats (``tr_beat.valid`` high and ``ctl.clear`` low).

3.2 Butterfly
-------------

For symbol position ``j`` (0 to ``P - 1``) the unit computes the exact
complex sums

.. code-block:: text

   AX[j] = sum_{k=0}^{NTAPS-1} hxx[k]*x(2j-k) + hxy[k]*y(2j-k)
   AY[j] = sum_{k=0}^{NTAPS-1} hyx[k]*x(2j-k) + hyy[k]*y(2j-k)

where ``hxx``, ``hxy``, ``hyx`` and ``hyy`` are filters 0, 1, 2 and 3 of the
bank carried by the beat, and the product is the plain complex product
without conjugation: ``(a + jb)(c + jd) = (ac - bd) + j(ad + bc)``. Samples
are 10-bit integers and taps are 12-bit with 8 fraction bits, so every real
product fits 22 bits and each sum is kept exactly (30 bits are carried).

3.3 Rounding and saturation
---------------------------

Each real and imaginary part ``A`` of ``AX[j]`` and ``AY[j]`` is brought
back to the sample scale by dropping the ``TAP_FRAC = 8`` fraction bits,
rounding half up, and is then saturated to the 12-bit symbol range.

.. code-block:: text

   r   = floor((A + 128) / 256)
   out = min(max(r, -2048), 2047)

A tap of 256 (1.0) on ``hxx[0]`` with all other taps zero therefore gives
``X[j] = x(2j)`` exactly.

3.4 Engine windows
------------------

For every accepted beat the unit exports the windows of the positions
``j0 = beat_idx mod (P/2)`` and ``j1 = j0 + P/2``. The element
``win.win[pick][pol][k]`` is ``e[H + 2j - k]`` of polarization ``pol``
(0 for ``x``, 1 for ``y``) with ``j = j0`` for ``pick = 0`` and ``j = j1``
for ``pick = 1``. ``win.tag`` is the beat tag with ``bank`` set as in
section 4.

4 Tap banks
===========

4.1 Load and swap
-----------------

The unit keeps two banks of ``4 x NTAPS`` taps, a register ``active`` and a
flag ``swap_pending``. A beat that is accepted in a cycle uses bank
``active`` of that cycle, and ``tag.bank`` is set to it. The rules below
are evaluated in every cycle from the register values at its start.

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

``swap_pending`` clears at the end of the next cycle in which a beat is
accepted, because that beat is the first to use the new bank. A beat
accepted in the cycle of the swap request still uses the old bank. A
request that is not accepted is ignored and leaves no trace.

The response depends on registers only, never on a request of the same cycle.

.. list-table:: Bank response
   :header-rows: 1

   * - Field
     - Value
   * - ``active``
     - ``active``, the bank of the next accepted beat
   * - ``swap_pending``
     - ``swap_pending``
   * - ``load_ok``
     - ``swap_pending`` low, and no beat of bank ``!active`` in the
       tap-reading stage

A beat reads the taps of its bank in one stage only, the multiplier stage
of section 5, in the cycle after it is accepted. A load accepted in cycle
``t`` writes bank ``!active`` of cycle ``t`` at the end of that cycle, so it
reaches only beats accepted after a later swap. A load and a swap accepted
in one cycle take effect together for the next accepted beat.

4.2 Clear
---------

When ``ctl.clear`` is high in a cycle, at the end of that cycle both banks
become zero, ``active`` becomes 0, ``swap_pending`` and the load record
clear, the history becomes zero and every beat in the pipeline is dropped.
A beat offered in the same cycle is dropped, and a same-cycle load or swap
is ignored. No ``eq_beat`` or ``win`` is valid for a dropped beat. Outputs
presented in the clear cycle itself are not affected.

Reset has the same effect as a clear.

5 Timing
========

The unit has no backpressure and a fixed latency. A beat accepted in cycle
``t`` appears on ``win`` in cycle ``t + 1`` and on ``eq_beat`` in cycle
``t + MIMO_LAT`` (``t + 8``), with its tag unchanged except ``bank``.
Gaps pass through unchanged. The pipeline is shown below.

.. list-table:: Pipeline stages
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``t``
     - beat at the input, window and history formed
   * - ``t + 1``
     - extended samples registered, ``win`` valid, taps read
   * - ``t + 2``
     - three real products per complex tap
   * - ``t + 3``
     - complex products, summed over both input polarizations
   * - ``t + 4`` to ``t + 6``
     - adder tree, four terms to one per stage
   * - ``t + 7``
     - rounding
   * - ``t + 8``
     - saturation, ``eq_beat`` valid

Each complex product uses three real multipliers. For a sample
``a + jb`` and a tap ``c + jd`` the slice forms ``c(a + b)``, ``a(d - c)``
and ``b(c + d)``, and then

.. code-block:: text

   re = c(a + b) - b(c + d) = ac - bd
   im = c(a + b) + a(d - c) = ad + bc

The pre-added terms ``a + b`` (11 bits), ``d - c`` and ``c + d`` (13 bits)
are formed once in the top module in the tap-reading stage, from the
registered samples and the taps of the beat's bank, and every slice takes
them from there. Each of the three products is exact in 23 bits, so the
result equals that of the four-product form of section 3.2 bit for bit.

6 Assertions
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
   * - ``eq_beat.valid`` follows an accepted beat by ``MIMO_LAT`` cycles with
       no clear in between
     - fixed latency
   * - the complex sums of every slice equal the four-product form of its
       inputs two cycles earlier
     - three-product form is exact

7 Verification
==============

The unit testbench (``dv/unit/osd_mimo``, run by ``make unit-osd_mimo``)
runs three configurations side by side: the default build (P = 8, 11 taps),
P = 2 with 7 taps, and P = 4 with 21 taps. Each one drives 20,000 cycles of
random samples, tags and valid gaps, with random tap loads and swap requests
that include requests while ``load_ok`` is low or a swap is pending, clears
and resets in mid-traffic. A reference model written from sections 3 and 4
predicts ``eq_beat``, ``win`` and ``bank_rsp`` in every cycle, and the
testbench compares them bit for bit. The traffic changes character every
1,000 cycles (gap rate, request rates, sample and tap ranges), so both
saturated and unsaturated outputs are checked.

.. list-table:: Unit test results
   :header-rows: 1

   * - Configuration
     - Beats checked
     - Swaps taken
     - Loads refused
     - Clears
     - Resets
     - Mismatches
   * - P = 8, 11 taps
     - 15,374
     - 1,355
     - 327
     - 57
     - 10
     - 0
   * - P = 2, 7 taps
     - 16,364
     - 1,331
     - 270
     - 31
     - 9
     - 0
   * - P = 4, 21 taps
     - 16,309
     - 947
     - 142
     - 38
     - 14
     - 0

The assertions of section 6 were enabled in these runs.

The bank rules are also proved by k-induction (depth 12) with SymbiYosys at
P = 2 and 7 taps (task ``osd_mimo_bank.bank`` of ``make formal``, harness
in ``dv/unit/osd_mimo/formal``). The harness
leaves reset, clear, beats, loads and swaps free after a reset in the first
cycle and proves the following: no load is accepted while a beat of the
target bank is in the tap-reading stage, ``load_ok`` is low while a swap is
pending, every beat uses the bank that was active when it entered, a bank
change follows a swap request and an accepted load with no swap pending,
and a pending swap ends only with an entering beat. The proof passes.
