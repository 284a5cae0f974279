=====================================
osd_upd shared tap-update engine
=====================================

1 Design
========

``osd_upd`` adapts the equalizer taps of every context. It keeps one master
copy of each context's taps, ``4 x NTAPS`` complex values in Q4.20, and makes
at most one update per cycle for the owner of the current scheduler slot. An
update takes the two symbol windows of one beat and the matching CPR
references, recomputes both equalizer outputs from the master taps, forms the
error of the context's mode and adds the step times the gradient to the
master taps at the end of the pipeline. The engine is therefore a delayed LMS
of the pipeline depth.

Windows are captured for the owner decided ``LEAD`` slots ahead, paired with
the CPR reference of the same beat, and consumed in the owner's slot. After
each owned slot, at fixed cycles, the engine rounds the taps into the
context's inactive MIMO bank, requests the swap, and reports the error
energy, the update count, the filter tap sums, the tap energy centroid and
a spread flag per row.
Nothing in the engine waits on a lane.

The unit is built from the modules listed below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Instances
     - Function
   * - ``osd_upd``
     - 1
     - slot issue, master taps, commands, reports
   * - ``osd_upd_cmd``
     - ``NSC``
     - tap commands of one context (section 7.2)
   * - ``osd_upd_rot``
     - ``N``
     - apply-frequency rotation of one tap index (section 7.4)
   * - ``osd_upd_cap``
     - 1
     - capture buffer tags, pairing, window RAM
   * - ``osd_ram_1r1w``
     - 1
     - window RAM of the capture buffer (section 4.5)
   * - ``osd_upd_grad``
     - 1
     - update pipeline, stage control and error energy
   * - ``osd_upd_out``
     - 4
     - output ``y`` of one pick and output (section 6.1)
   * - ``osd_upd_err``
     - 4
     - error of one pick and output (section 6.2)
   * - ``osd_upd_lane``
     - 4
     - gradient and step of one filter (section 6.3)
   * - ``osd_upd_post``
     - 1
     - post-slot rounding, tap sums, energy centroid, divider and spread
       flags
   * - ``osd_upd_sum``
     - 2 in each ``osd_upd_out``, ``3 N + 12`` in ``osd_upd_post``
     - pipelined adder tree, four terms per stage
   * - ``osd_upd_pkg``
     - package
     - formats, saturation and adder-tree depth

Every instance of ``osd_upd_cmd``, ``osd_upd_rot``, ``osd_upd_out``,
``osd_upd_err`` and ``osd_upd_lane`` has the same parameters, so synthesis
can build each of them once. The sum of a landing update and the master
taps is formed once for the landing context, not per context. Each complex
product of sections 6.1, 6.3 and 7.4 is formed from three real products and
pre-added operands (for example ``c (a + b) - b (c + d)`` and ``c (a + b) +
a (d - c)`` for ``(a + jb)(c + jd)``), which gives exactly the values of the
plain products.

In this document ``N`` is ``CFG.ntaps``, ``SC`` is ``CFG.slot_cycles``,
``NS = ceil(log4(N))`` (2 for ``N`` up to 15, 3 for 17 to 21) and ``C`` is
the centre tap ``2 * floor(N / 4)``. ``C`` is the even tap nearest the
middle, so the centre tap multiplies a symbol-centre sample. A register
written at the end of cycle ``t`` is visible in cycle ``t + 1``. Conditions
"in cycle ``t``" use the inputs of cycle ``t`` and the registers visible in
it.

2 Ports
=======

The ports are listed below. Every output except ``bank_req[c].load`` is
driven from a register.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``ctx_cfg[c]``
     - in
     - ``osd_ctx_cfg_t``
     - ``mod16``, ``step_cma``, ``step_rde``, ``step_dd``,
       ``step_cma_16qam``, ``step_dd_16qam``
   * - ``ctl[c]``
     - in
     - ``osd_ctx_ctl_t``
     - ``mode``, ``clear``, ``cma_entry`` (word and pending commands)
   * - ``sched``
     - in
     - ``osd_sched_t``
     - slot start, decided owner, rechecked owner
   * - ``cmd[c]``
     - in
     - ``osd_cmd_t``
     - one-cycle command requests
   * - ``ted_parity[c]``
     - in
     - 1
     - symbol-centre parity from the lane's ``osd_tr``, places the
       initial spike
   * - ``win[c]``
     - in
     - ``win_t``
     - symbol windows ``[pick][pol][tap]`` and the bank tag
   * - ``dd_ref[c]``
     - in
     - ``dd_ref_t``
     - references ``[pick][pol]``
   * - ``bank_req[c]``
     - out
     - ``bank_req_t``
     - bank load and swap
   * - ``bank_rsp[c]``
     - in
     - ``bank_rsp_t``
     - ``load_ok``, ``active``
   * - ``tr_ctl[c]``
     - out
     - ``osd_tr_ctl_t``
     - NCO acquisition word, centroid
   * - ``rpt[c]``
     - out
     - ``osd_upd_rpt_t``
     - slot report and command completion

3 Number formats
================

The formats used inside the engine are given below. ``sat_n(v)`` clamps
``v`` to the signed ``n``-bit range, ``>>>`` is an arithmetic shift right
(rounding toward minus infinity) and all sums are exact before the shift.

.. list-table:: Number formats
   :header-rows: 1

   * - Quantity
     - Width
     - Format
   * - window sample ``x``
     - 10 + 10
     - integer, input scale
   * - reference ``r``
     - 12 + 12
     - integer, symbol scale ``D = 128``
   * - master tap ``h``
     - 24 + 24
     - Q4.20
   * - product tap ``g = h >>> 8``
     - 16 + 16
     - Q4.12, the upper 16 bits of ``h``
   * - output ``y``
     - 16 + 16
     - symbol scale, 4 fraction bits
   * - error ``e``
     - 16 + 16
     - symbol scale, 4 fraction bits
   * - bank tap
     - 12 + 12
     - Q4.8
   * - centroid
     - 12
     - Q5.6 taps from ``C``, signed
   * - error energy
     - 24
     - unsigned, section 6.4

The constellation scale at the MIMO output is ``D = CONST_D = 128``. 16QAM
levels are ``+-D`` and ``+-3D``, and QPSK sits at ``(+-3D, +-3D)``. The radii
squared derived from it are listed below, in symbol scale squared.

.. list-table:: Radii
   :header-rows: 1

   * - Name
     - Value
     - Origin
   * - ``RC_QPSK``
     - 294912
     - CMA radius, ``E|s|^4 / E|s|^2 = 18 D^2``
   * - ``RC_16``
     - 216269
     - CMA radius, ``132 D^4 / 10 D^2 = 13.2 D^2``, rounded
   * - ``RR_1``, ``RR_2``, ``RR_3``
     - 32768, 163840, 294912
     - RDE rings ``2 D^2``, ``10 D^2``, ``18 D^2``
   * - ``TR_12``, ``TR_23``
     - 85788, 224595
     - RDE ring boundaries, squares of the mean of adjacent radii, rounded

4 Capture and pairing
=====================

4.1 Capture
-----------

Each slot ``m`` of the scheduler is a capture slot for slot ``m + LEAD``. In
every cycle of slot ``m`` (``SC`` cycles from the cycle with
``sched.slot_start``), when ``sched.next_valid`` was high at that slot's
start, a valid ``win[d]`` of the decided owner ``d = sched.next_ctx`` is
stored as the next buffer entry of slot ``m + LEAD``, with its
``beat_idx``, its ``nco_epoch`` and whether it is current (section 7.5). At most ``SC`` entries are stored per slot,
one per cycle, so the buffer of a slot cannot overflow. No window is stored
in a cycle with ``ctl[d].clear`` high, and a clear of ``d`` stops the
capture for the rest of the slot. Windows of other
contexts, and windows of ``d`` outside slot ``m``, are not captured. The
engine holds ``LEAD + 1`` slot buffers, the ``LEAD`` decided slots and the
slot being served, because every window must wait ``PAIR_LAT`` cycles for
its reference. The tags and references of the ``LEAD + 1`` buffers are kept
in flip-flops and the windows in a RAM of ``LEAD`` banks (section 4.5).

4.2 Pairing
-----------

In every cycle without ``ctl[c].clear``, a valid ``dd_ref[c]`` is offered to
every slot buffer that was captured for context ``c`` and not dropped by a
clear. Let ``b0`` be the ``beat_idx`` of the
buffer's entry 0 and ``n`` its entry count at the start of the cycle. The
reference is stored with entry ``i = (ref.beat_idx - b0) mod (8192 / P)``
when ``i < n`` and the entry's ``beat_idx``, ``nco_epoch`` and ``framed``
all equal the reference's. The entry is then paired. A reference that
matches no entry is ignored. Because both streams are in beat order, entry
``i`` normally holds beat ``b0 + i``. The one jump of ``beat_idx``, at the
frame-lock preset, also sets ``framed``, so a reference from before the
jump never pairs with a window from after it, even when their beat indices
are equal. Entries past the jump do not pair and are dropped at their
update cycle.

4.3 NCO epoch
-------------

The engine keeps a 3-bit current epoch ``E[c]`` per context. It is zero
after reset and after ``ctl[c].clear``, and increments modulo 8 in the cycle
in which an apply-frequency command of ``c`` executes (section 7.4). It
assumes that ``osd_tr`` increments ``nco_epoch`` at every ``tr_ctl.nco_wr``
and at nothing else, and zeroes it at a clear.

4.4 Pairing latency
-------------------

The engine relies on the pairing latency ``PAIR_LAT = MIMO_LAT + CPR_LAT +
ceil(15 / P)`` cycles (34 at ``P = 8``, 40 at ``P = 2``) from a window
export to the reference of the same beat with back-to-back beats. An
elaboration assertion requires ``LEAD * SC >= PAIR_LAT + 1``. A reference
delayed further by a gap inside the CPR lookahead may arrive after its
entry's update cycle, and the entry is then dropped.

4.5 Storage
-----------

The windows of all slot buffers share one 1R1W RAM, ``osd_ram_1r1w``, with
one word per entry at address ``{RAM bank, i}``. A word is the whole window
of ``80 N`` bits, and the RAM has ``LEAD x 2^ceil(log2(SC))`` words. RAM
banks are handed out in turn at every slot start, so the slot captured in
slot ``m`` for slot ``m + LEAD`` uses the RAM bank of the slot served in
slot ``m``. ``LEAD`` must be at least 2, which an elaboration check
enforces.

A captured window is registered and written one cycle later, so at most one
word is written per cycle. An update issued in slot cycle ``i`` reads entry
``i`` in that cycle, and the read data arrives one cycle later, in the cycle
of the output products (section 5.2). The RAM output register therefore
takes the place of the first window register of the update pipeline, and
nothing changes at the ports. Entry ``i`` of the new slot is captured in
slot cycle ``i`` or later and written one cycle after that, so every entry
of the served slot is read before it is overwritten, and a read never meets
a write of the same word. The beat index, NCO epoch, ``framed`` and paired
bits and the references stay in flip-flops for all ``LEAD + 1`` buffers,
because pairing compares the tags of every entry in every cycle and a
reference can be stored up to the cycle before its update.

The layout flow takes a memory of more than 4,096 bits only as a macro.
With ``OSD_RAM_MACRO`` defined, ``osd_ram_1r1w`` places the register-file
macros of the ASAP7 platform side by side across the word width, and keeps
a RAM of 4,096 bits or less in flip-flops. The macro is chosen by depth as
listed below. A RAM deeper than 128 words stops elaboration.

.. list-table:: Register-file macros
   :header-rows: 1

   * - Words
     - Macro
     - Slice width
   * - up to 32
     - ``fakeregfile_32x46``
     - 46
   * - 33 to 64
     - ``fakeregfile_64x64``
     - 64
   * - 65 to 128
     - ``fakeregfile_128x64``
     - 64

The window RAM of each build is given below. The layout build must name the
macro's LEF and LIB files in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``.

.. list-table:: Window RAM per build
   :header-rows: 1

   * - Build
     - Words
     - Word width
     - Macros
   * - default (``N = 11``, ``SC = 16``, ``LEAD = 4``)
     - 64
     - 880
     - 14 ``fakeregfile_64x64``
   * - reduced (``N = 7``, ``SC = 16``, ``LEAD = 4``)
     - 64
     - 560
     - 9 ``fakeregfile_64x64``

Without ``OSD_RAM_MACRO`` the wrapper is a behavioral model. Simulation and
the proofs use it, and ``make synth-unit`` maps it to flip-flops and lists
it in ``memories.txt``, so a flip-flop count from that target includes the
RAM. The register files leave a word undefined when it is read in the cycle
it is written, so the model asserts that this never happens.

The flip-flops of the engine at the default build are listed below. The
80-word RAM figures are the ``$dff`` bits of a Yosys elaboration of
``osd_upd`` with ``proc``, ``flatten``, ``opt`` and ``memory -nomap``, so the
window RAM is counted as memory, and they do not hold the current flags
of section 7.5. The 64-word figures are derived from them by adding the
899 bits of the write register (880 data, 6 address, 1 enable), the RAM
bank of every tag bank (10), the RAM bank pointer (2) and the 96 bits of
the current flags (80 entry flags and 4 per context), and by removing 16
words of RAM. They were not elaborated again. Neither
count is a make target, and ``make synth-unit UNIT=osd_upd`` has not been
run to the end.

.. list-table:: Engine flip-flops, default build
   :header-rows: 1

   * - Storage of the windows
     - Flip-flop bits
     - RAM bits
   * - flip-flops, 80 words (elaborated)
     - 144,471
     - 0
   * - RAM, 80 words (elaborated)
     - 73,191
     - 70,400
   * - flip-flops, 64 words (derived)
     - 131,386
     - 0
   * - RAM, 64 words (derived)
     - 74,186
     - 56,320

5 Slot service
==============

5.1 Issue
---------

A slot is owned when ``sched.now_valid`` is high in its first cycle ``T``,
and its owner is ``c = sched.now_ctx``. In slot cycle ``i`` (cycle ``T +
i``, ``0 <= i < SC``) the engine issues an update from entry ``i`` of the
slot's buffer when all of the following hold:

* the slot is owned and the buffer was captured for ``c``,
* entry ``i`` exists, is paired and has ``nco_epoch == E[c]`` in cycle
  ``T + i``,
* ``ctl[c].mode`` is not IDLE and ``ctl[c].clear`` is low in cycle ``T + i``,
* ``ctl[c].mode`` is not DD in cycle ``T + i``, or entry ``i`` is current,
* ``i > 0`` or no command executes at ``T``.

Otherwise the cycle makes no update. The mode, ``mod16`` and the step of the
mode are sampled in the issue cycle and travel with the update, together
with the context index.

5.2 Delayed update
------------------

An update issued in cycle ``t`` reads the master taps of ``c`` as visible in
cycle ``t``, and its tap increment is added at the end of cycle ``t + L``,
with ``L = 12 + NS`` (14 at ``N = 11``). The update therefore sees exactly
the updates of ``c`` issued in cycles up to ``t - L - 1``, a delayed LMS of
depth ``L + 1``. The running error energy and the landed-update count of
``c`` change at the same edge as the taps.

The stages of an update issued in cycle ``t`` are listed below. Each row is
the cycle in which the step is computed, with its result registered at the
end of that cycle.

.. list-table:: Update pipeline
   :header-rows: 1

   * - Cycle
     - Step
   * - ``t``
     - tags, reference and master taps read, ``g = h >>> 8``, window read
       issued to the RAM
   * - ``t + 1``
     - output products ``g * x`` from the RAM read data
   * - ``t + 2``
     - complex products, both inputs of a tap added
   * - ``t + 3`` to ``t + 2 + NS``
     - tap sums, four terms per stage
   * - ``t + 3 + NS``
     - ``y``
   * - ``t + 4 + NS``
     - squares of ``y``, DD error
   * - ``t + 5 + NS``
     - ``P``
   * - ``t + 6 + NS``
     - radius and ``d``
   * - ``t + 7 + NS``
     - ``y * d``
   * - ``t + 8 + NS``
     - error ``e`` of the mode
   * - ``t + 9 + NS``
     - gradient products ``e * conj(x)``, energy squares
   * - ``t + 10 + NS``
     - gradient ``G`` of both picks
   * - ``t + 11 + NS``
     - step shift and ``U``
   * - ``t + 12 + NS``
     - taps, ``EN[c]`` and the landed count updated

5.3 Dropped updates
-------------------

``ctl[c].clear`` in cycle ``t`` drops every update of ``c`` in flight
(none of them lands at the end of ``t`` or later). A command of ``c``
executing in cycle ``t`` drops the same set. Updates of other contexts are
never touched.

6 Arithmetic of one update
==========================

6.1 Outputs
-----------

With ``x[q][p][k]`` the window sample of pick ``q``, polarization ``p`` and
tap ``k``, and ``g_f[k] = h_f[k] >>> 8`` per part for filter ``f`` (0 xx,
1 xy, 2 yx, 3 yy, first letter the output), the outputs of pick ``q`` are

.. code-block:: text

   SX[q] = sum_k g_0[k]*x[q][0][k] + g_1[k]*x[q][1][k]
   SY[q] = sum_k g_2[k]*x[q][0][k] + g_3[k]*x[q][1][k]
   y[q][o] = sat_16(S[q][o] >>> 8)        per real part, o = X, Y

with the plain complex product ``(a + jb)(c + jd) = (ac - bd) + j(ad +
bc)``. ``S`` has 12 fraction bits and is exact.

6.2 Errors
----------

For output ``o`` of pick ``q``, with ``y = y[q][o]`` and the reference ``r =
dd_ref.ref_rot[q][o]``, the error is formed as below. All values are integers
in the formats of section 3.

.. code-block:: text

   P   = (y.re*y.re + y.im*y.im) >>> 8           symbol scale squared
   CMA: R = RC_16 if mod16 else RC_QPSK
   RDE: R = RR_1 if P < TR_12, RR_2 if P < TR_23, RR_3 otherwise
   d   = sat_16((R - P) >>> 5)
   e   = sat_16((y * d) >>> 13)                  per real part (CMA, RDE)
   DD:  e = sat_16(16*r - y)                     per real part

The CMA and RDE errors equal ``y (R - |y|^2) / 2^18`` up to rounding, so
they have the scale of ``y``.

6.3 Gradient and step
---------------------

The increment of tap ``k`` of filter ``f`` sums the two picks:

.. code-block:: text

   G_0[k] = sum_q e[q][X] * conj(x[q][0][k])
   G_1[k] = sum_q e[q][X] * conj(x[q][1][k])
   G_2[k] = sum_q e[q][Y] * conj(x[q][0][k])
   G_3[k] = sum_q e[q][Y] * conj(x[q][1][k])
   s      = step of the mode (table below)
   inc    = G                                    when s = 0
   inc    = (G + 2^(s-1)) >>> s                  when s > 0, per real part
   h_f[k] = sat_24(h_f[k] + sat_24(inc))

``conj(a + jb) = a - jb``. The step ``s`` gives ``mu = 2^-(s + 16)`` in the
units of taps per symbol per sample. It is read from ``ctx_cfg[c]`` of the
update's context when the update is issued, as listed below.

.. list-table:: Step of an update
   :header-rows: 1

   * - Mode
     - ``mod16`` clear
     - ``mod16`` set
   * - CMA
     - ``step_cma``
     - ``step_cma_16qam``
   * - RDE
     - ``step_rde``
     - ``step_rde``
   * - DD
     - ``step_dd``
     - ``step_dd_16qam``

6.4 Error energy
----------------

Each landed update of ``c`` updates the running energy ``EN[c]`` (24 bits,
zero after reset and clear). In CMA and RDE the energy is taken from the
radius distance ``d`` of section 6.2, and in DD from the error ``e``:

.. code-block:: text

   CMA, RDE: U = min((sum over q, o of d^2) >>> 12, 2^24 - 1)
   DD:       U = min((sum over q, o of e.re^2 + e.im^2) >>> 12, 2^24 - 1)
   EN[c]     = EN[c] + ((U - EN[c]) >>> 6)       25-bit signed difference

The CMA energy must not be taken from ``e``. Because ``e`` scales with
``y``, a 16QAM output whose gain is still low has a smaller ``|e|^2`` than a
converged one, so no threshold could tell a settled equalizer from one that
has not converged. ``d`` depends on the output power alone. With the
constellation scale of section 3 a converged CMA equalizer gives ``EN`` of
about 5,800 for QPSK and 12,100 for 16QAM at 14 dB SNR, and an output that
mixes both polarizations gives more than 19,000 and 15,000.

7 Commands
==========

7.1 Pending register
--------------------

Each context has a pending register with the bits ``init``, ``orth``,
``apply_freq`` (with a 32-bit word) and ``shift_row[1:0]``. A high bit of
``cmd[c]`` in cycle ``t`` sets its pending bit at the end of ``t``, and
``apply_freq`` also stores ``cmd[c].freq`` (a later request overwrites the
word). ``ctl[c].clear`` in cycle ``t`` zeroes the register and wins over a
request in the same cycle.

``ctl[c].cma_entry`` in cycle ``t`` zeroes the ``orth``, ``apply_freq`` and
``shift_row`` bits at the end of ``t`` and wins over a request of those
commands in the same cycle, so no command issued before an entry to CMA is
executed in CMA or FOE. ``init`` is kept, and ``osd_ctx`` requests it in
the same cycle. The stored word keeps its value but is not used until the
next request. An apply-frequency that executed before ``t`` completes its
rotation and its ``nco_wr`` (section 7.4), because ``E[c]`` has already
stepped at its execution and the lane's epoch must follow it.

7.2 Execution
-------------

In the first cycle ``T`` of an owned slot of ``c``, every pending bit of
``c`` executes, unless ``ctl[c].clear`` is high in ``T`` or an
apply-frequency of ``c`` executed in cycles ``T - 4`` to ``T - 1`` and was
not dropped by a clear, in which case all bits stay pending for the next
slot. A request arriving in cycle ``T`` itself waits for the next slot.
Execution drops the in-flight updates of ``c`` (section 5.3) and suppresses
the update of slot cycle 0.

The tap transforms below are applied in this order in cycle ``T``, each to
the result of the previous one, and the result is visible in ``T + 1``.

.. list-table:: Tap commands
   :header-rows: 1

   * - Command
     - Result
   * - ``init``
     - every tap zero, then ``h_0[C + s] = h_3[C + s] = 4.0`` (``0x400000
       + j0``), with ``s`` the lane's ``ted_parity[c]`` in cycle ``T``
   * - ``orth``
     - ``h_2[k] = -conj(h_1[2C-k])`` and ``h_3[k] = conj(h_0[2C-k])`` where
       ``2C - k`` lies in ``0..N-1``, and ``h_2[k] = h_3[k] = 0`` elsewhere
   * - ``shift_row``
     - row X (``h_0``, ``h_1``) or row Y (``h_2``, ``h_3``) delayed or
       advanced by two taps, as given below

The orthogonalize rule is the time-reversed conjugate of the X row about
the centre tap (``h_yx[k] = -conj(h_xy[2C-k])``, ``h_yy[k] =
conj(h_xx[2C-k])``). An X row centred on ``C`` therefore gives a Y row
centred on ``C``, and both outputs keep the same delay. For ``N = 4m + 3``
the centre lies one tap before the middle, so the last two taps of the Y
row are zero and the last two of the X row are not used. A mirror about the
middle of the array would delay the Y output by one symbol against X at
these sizes, and the header search would then see the two headers one
symbol apart. Negation saturates to 24 bits, so ``-(-2^23)`` becomes
``2^23 - 1``.

Bit ``r`` of ``shift_row`` names row ``r`` as one symbol early (bit 0 row X,
bit 1 row Y). The direction is taken from ``m``, the value of
``tr_ctl[c].centroid`` visible in cycle ``T`` (section 8.4), against the
middle of the span ``D = 64 ((N - 1) / 2 - C)`` in the same Q5.6 units
(64 for ``N = 4k + 3`` such as 7 and 11, 0 for ``N = 4k + 1``), as listed
below. A row is delayed by ``h_f[k] = h_f[k-2]`` for ``k >= 2`` with taps 0 and 1
zero, and advanced by ``h_f[k] = h_f[k+2]`` for ``k <= N-3`` with taps
``N-2`` and ``N-1`` zero, for both filters ``f`` of the row.

.. list-table:: Row shift
   :header-rows: 1

   * - ``shift_row``
     - ``m <= D``
     - ``m > D``
   * - ``01``
     - row X delayed
     - row Y advanced
   * - ``10``
     - row Y delayed
     - row X advanced
   * - ``11``
     - both rows delayed
     - both rows advanced

The early row sits about two taps before the late one, and ``m`` is the
energy-weighted mean of the two row centroids. Delaying the early row leaves
both rows near ``m + 64`` (one tap later) and advancing the late row leaves
both near ``m - 64``, so comparing ``m`` with ``D`` picks the outcome nearer
the middle of the span, tap ``(N - 1) / 2``. The middle is used rather than ``C``
because ``C`` lies one tap before it at ``N = 4k + 3``, and an advance from
``C`` leaves a row on tap 0 of a 7-tap span. A tie (``m = D``) delays the
early row. The centroid held in ``T`` comes from the last report of ``c``
and does not see an ``init`` or ``orth`` of the same execution.

The spike sits one tap later when ``osd_tr`` holds odd samples on symbol
centres, so that CMA starts from outputs taken at symbol centres. An
``init`` issued by a parity restart (``osd_ctx`` unit document, section
4.4) finds ``ted_parity[c]`` already turned, so it moves the spike by one
tap. The
spike value 4.0 matches the channel level of the interface
specification (complex RMS about 90) to the CMA radius (about 465 for 16QAM
and 543 for QPSK), so CMA starts close to its radius.

7.3 Completion
--------------

``rpt[c].cmd_done`` is high for one cycle in ``T + 1`` when no
apply-frequency executed at ``T``, and in ``T + 5`` otherwise.

7.4 Apply-frequency
-------------------

The engine keeps the last acquisition word ``W[c]`` it wrote. It is zero
after reset and after ``ctl[c].clear``. It also becomes zero after
``ctl[c].cma_entry`` (because ``osd_tr`` clears the word on every entry to
CMA), except when an apply-frequency of ``c`` executes in the same cycle. Executing apply-frequency
with the pending word ``F`` in cycle ``T``:

* sets ``W[c] = F`` and increments ``E[c]`` at the end of ``T``,
* registers ``dw = (F - W[c])[31:16]`` at the end of ``T``,
* in ``T + 1`` forms for every tap ``k`` the index
  ``a[k] = (((dw * (k - C)) mod 2^16 + 128) >> 8) mod 256``,
* in ``T + 2`` reads ``COS[a]`` and ``SIN[a]``, where
  ``COS[i] = floor(16384 cos(2 pi i / 256) + 0.5)`` and likewise ``SIN``,
* in ``T + 3`` reads the taps visible in ``T + 3`` as ``g = h >>> 8`` and
  multiplies,
* at the end of ``T + 4`` writes every tap as

.. code-block:: text

   h.re = sat_24((g.re*COS[a] + g.im*SIN[a]) >>> 6)
   h.im = sat_24((g.im*COS[a] - g.re*SIN[a]) >>> 6)

that is ``h[k] exp(-j 2 pi dw (k - C) / 2^16)``. The engine assumes that
``osd_tr`` multiplies input sample ``n`` by ``exp(-j 2 pi word n / 2^32)``,
so this rotation keeps the equalizer matched to the new word. In ``T + 5``
``tr_ctl[c].nco_wr`` is high for one cycle with ``nco_word = F``, together
with ``rpt[c].freq_done`` and ``rpt[c].cmd_done``.

7.5 Windows after a tap change
------------------------------

A DD error compares the engine's output with ``dd_ref``, a decision on the
lane's output of the same beat, and ``osd_mimo`` formed that output with
the bank its beat used. A command or an apply-frequency rotation rewrites
the master taps at once, but the lane keeps its old bank up to the swap
after the next load, and the windows of the next ``LEAD`` slots are
already captured. After a row shift the old bank places the shifted row's
output one symbol away from the engine's, so its references belong to the
neighbouring symbols, and DD updates from those windows pull the row back
to its old place and shrink its main tap. Each entry therefore records
whether its window is current, and DD takes only current entries (section
5.1). CMA and RDE form their error from the engine's own output and take
every entry.

A tap change of ``c`` occurs in a cycle in which a command of ``c``
executes (section 7.2) and in the cycle ``T + 4`` in which a rotation
writes the taps of ``c`` (section 7.4). Each context has a stale flag
``S[c]``, an armed flag ``A[c]`` and a bank bit ``B[c]``, all zero after
reset and after ``ctl[c].clear``. At the end of every cycle ``t`` they are
updated as below.

* A tap change of ``c`` in ``t`` sets ``S[c]`` and clears ``A[c]``.
* Without a tap change of ``c`` in ``t`` or ``t - 1`` and with ``S[c]``
  set, a load of ``c`` in ``t`` (``bank_req[c].load`` high) sets ``A[c]``
  and takes ``B[c] = !bank_rsp[c].active``, the bank being loaded. The
  taps of a load made in ``t`` were rounded in ``t - 1``, so they hold
  every tap change up to ``t - 2``.
* Without a tap change of ``c`` in ``t`` and with ``S[c]`` and ``A[c]``
  set, a valid ``win[c]`` with ``tag.bank == B[c]`` clears ``S[c]``. It is
  compared with the values visible in ``t``, also in a cycle with a load.

A valid ``win[c]`` in cycle ``t`` is current when no tap change of ``c``
occurs in ``t`` and either ``S[c]`` is clear or ``A[c]`` is set and
``tag.bank == B[c]``, with the values visible in ``t``. A tap change of
``c`` in ``t`` also makes every entry then buffered for ``c`` not current
from ``t + 1`` on.

The swap follows its load in the next cycle, and ``osd_mimo`` gives bank
``B[c]`` to every beat that enters its butterfly after the swap and shows
the window one cycle after the entry (``osd_mimo`` unit document, sections
5 and 6). Beats that used ``B[c]`` before had entered before the previous
swap of ``c``, at least ``SC`` cycles earlier, so their windows have
already left. The first window with ``tag.bank == B[c]`` after the load
therefore comes from the new taps, and so does every later window. A
later load while ``S[c]`` is still set moves ``B[c]`` to its own bank,
which keeps the rule true when no window arrives between two loads.

8 Post-slot work
================

8.1 Timing
----------

For an owned slot of ``c`` starting in cycle ``T``, let ``P0 = T + SC + L``,
the first cycle in which all of the slot's updates are visible. The actions
below happen at fixed cycles. A ``ctl[c].clear`` in any cycle from ``T`` to
``P0 + 16 + NS`` drops the post-slot work of ``c`` that has not yet
happened, including a load in the cycle of the clear. A swap already due
in the cycle of a clear is still driven, and ``osd_mimo`` ignores it.

.. list-table:: Post-slot cycles
   :header-rows: 1

   * - Cycle
     - Action
   * - ``P0``
     - taps of ``c`` rounded (section 8.2) and registered, ``EN[c]`` and the
       landed count of ``c`` taken, the landed count restarts
   * - ``P0 + 1``
     - ``bank_req[c].load`` high with the rounded taps when
       ``bank_rsp[c].load_ok`` is high in this cycle, otherwise no load
   * - ``P0 + 2``
     - ``bank_req[c].swap`` high when the load was made in ``P0 + 1``
   * - ``P0 + 17 + NS``
     - ``rpt[c].slot_done`` and ``tr_ctl[c].cent_valid`` high for one cycle

The landed count of ``c`` counts updates of ``c`` that landed, so the count
taken at ``P0`` is the number of updates of the slot that landed (at most
``SC``), as an 8-bit value. An update landing at the end of ``P0`` counts
toward the next report. ``bank_req[c].taps`` may change in cycles without a
load of ``c``.

8.2 Rounding
------------

Each part of each tap is rounded to Q4.8 as
``t = sat_12((h + 2048) >>> 12)`` with a 25-bit sum.

8.3 Report
----------

The report fields below are visible from cycle ``P0 + 17 + NS`` and hold
until the next report of ``c``. All are zero after reset and after
``ctl[c].clear``.

.. list-table:: Report fields
   :header-rows: 1

   * - Field
     - Value
   * - ``rpt[c].err_energy``
     - ``EN[c]`` taken at ``P0``
   * - ``rpt[c].updates``
     - landed count taken at ``P0``
   * - ``rpt[c].dc[f]``
     - ``sum_k t_f[k]`` per part, 18 bits
   * - ``tr_ctl[c].centroid``
     - section 8.4
   * - ``rpt[c].spread[r]``
     - spread flag of row ``r`` (bit 0 X, bit 1 Y), section 8.5

8.4 Centroid
------------

The centroid uses the rounded taps ``t``:

.. code-block:: text

   A[k] = sum_f t_f[k].re^2 + t_f[k].im^2
   AS   = sum_k A[k]
   M    = sum_k (k - C) * A[k]
   Q    = floor(|M| * 64 / AS), computed by a 10-stage restoring divider
   centroid = 0 when AS = 0, else sign(M) * Q

``Q`` is below 1024 because ``|k - C| <= 10``. No divide operator is used.
A positive centroid means the energy lies after the centre tap (older
samples).

8.5 Spread flag
---------------

The spread flag tells ``osd_ctx`` that a row of the taps has settled with
its energy shared between neighbouring taps rather than on one tap, which
happens when CMA started on the wrong sample parity. It uses the same
squares of the rounded taps as the centroid, summed per row:

.. code-block:: text

   E_r[k]    = sum over f = 2r, 2r+1 of t_f[k].re^2 + t_f[k].im^2
   MX_r      = max over k of E_r[k]
   ES_r      = sum over k of E_r[k]
   spread[r] = (4 * MX_r < 3 * ES_r)

Row 0 is X (filters 0 and 1) and row 1 is Y (filters 2 and 3). All values
are exact unsigned integers. ``E_r[k]`` is at most ``2^24`` (25 bits),
``MX_r`` is 25 bits, ``ES_r`` is at most ``21 x 2^24`` (29 bits), and the
compare is made at 31 bits. A row whose taps are all zero has
``spread[r] = 0``. The flag is the integer form of ``MX_r < 0.75 ES_r``.

The stages are listed below, each with its result registered at the end of
the cycle. The flags wait in a delay line and go out with the report of
section 8.3.

.. list-table:: Spread flag pipeline
   :header-rows: 1

   * - Cycle
     - Step
   * - ``P0 + 1``
     - squares of the rounded taps (shared with the centroid)
   * - ``P0 + 2``
     - ``E_r[k]``, four squares per row and tap
   * - ``P0 + 3`` to ``P0 + 2 + NS``
     - ``MX_r`` by a compare tree and ``ES_r`` by an adder tree, both over
       four values per stage
   * - ``P0 + 3 + NS``
     - ``4 MX_r`` and ``3 ES_r = ES_r + 2 ES_r``
   * - ``P0 + 4 + NS``
     - the compare
   * - ``P0 + 17 + NS``
     - ``rpt[c].spread`` with ``rpt[c].slot_done``

9 Clear
=======

``ctl[c].clear`` in cycle ``t`` sets every master tap of ``c`` to zero at
the end of ``t``, drops the updates, buffered windows (including the
capture in progress for ``c``), pending commands, rotation and post-slot
work of ``c``, and zeroes ``E[c]``, ``W[c]``, ``EN[c]``, the landed count,
``S[c]``, ``A[c]``, ``B[c]`` and the held report of ``c``. Nothing of another context changes. Reset has
the same effect on every context.

10 Assertions
=============

The module carries the assertions below.

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Property
   * - ``a_pair_lat``
     - elaboration, ``LEAD * SC >= PAIR_LAT + 1``
   * - ``a_owner_taps``
     - the taps of ``c`` change only by a landing update issued in a slot of
       ``c``, a command of ``c``, a rotation of ``c`` or a clear of ``c``
   * - ``a_issue_owner``
     - an update is issued only in an owned slot for its owner
   * - ``a_issue_current``
     - a DD update is issued only from a current entry
   * - ``a_no_land_cleared``
     - no update of ``c`` lands within ``L`` cycles after a clear of ``c``
   * - ``a_load_ok``
     - ``load`` only with ``load_ok``
   * - ``a_swap_after_load``
     - ``swap`` only in the cycle after a ``load`` of the same context
   * - ``a_cma_entry_drops``
     - no ``orth``, ``apply_freq`` or ``shift_row`` of ``c`` is pending in
       the cycle after ``ctl[c].cma_entry``
   * - ``a_buf_count``
     - a slot buffer never holds more than ``SC`` entries
   * - ``a_read_bank``
     - the tag bank being filled is never read
   * - ``a_read_ahead``
     - a read of the RAM bank being captured is of an entry not yet captured
   * - ``a_no_read_during_write``
     - in ``osd_ram_1r1w``, no read of the word written in the same cycle
   * - ``a_cmd_idle``, ``a_cmd_spike``
     - in ``osd_upd_cmd``, the taps pass unchanged without a command, and an
       ``init`` alone leaves the two spikes and nothing else
   * - ``a_cmd_delay_edge``, ``a_cmd_advance_edge``, ``a_cmd_direction``
     - a delayed row has taps 0 and 1 zero, an advanced row taps ``N-2`` and
       ``N-1``, and the early row is delayed unless the centroid is late
   * - ``a_out_tap_sum``, ``a_out_plain``
     - in ``osd_upd_out``, the pre-added tap operand is the sum of the tap
       parts, and ``y`` equals the four-product form of section 6.1
   * - ``a_err_dd``, ``a_err_dist_range``
     - in ``osd_upd_err``, the DD error is ``sat_16(16 r - y)`` of its
       output, and the CMA and RDE energy term is real and at most
       ``RC_QPSK / 32``
   * - ``a_lane_grad``, ``a_lane_sign``
     - in ``osd_upd_lane``, the gradient equals the four-product form of
       section 6.3, and the step never turns the sign of a gradient part
   * - ``a_grad_land_issue``, ``a_grad_flush``, ``a_grad_energy_zero``
     - in ``osd_upd_grad``, every landing was issued ``L`` cycles before for
       its context, a flush of ``c`` stops every landing of ``c`` for ``L``
       cycles, and a zero error gives a zero energy term
   * - ``a_rot_plain``
     - in ``osd_upd_rot``, the rotation equals the four-product form of
       section 7.4
   * - ``a_post_clear``
     - in ``osd_upd_post``, a clear drops the load of its context
   * - ``a_post_remainder``, ``a_post_centroid_range``
     - the divider remainder is below the divisor, and the centroid lies
       within ``64`` times the largest tap offset from ``C``
   * - ``a_post_spread_bounds``, ``a_post_spread_single``
     - the largest row energy lies between ``ES_r / N`` and ``ES_r``, and a
       row with its energy on one tap is never flagged
   * - ``a_sum_total``
     - in ``osd_upd_sum``, the tree gives the plain sum of its terms
