==========================================
osd_ctx lock state machines and scheduler
==========================================

1 Design
========

``osd_ctx`` holds the round counter and slot scheduler of the shared update
engine and one lock state machine per context. The scheduler
(``osd_ctx_sched``) decides the owner of every engine slot and checks it again
when the slot starts. Each state machine (``osd_ctx_fsm``, one instance per
context) sees only its own context's registers, lane events, engine report and
acquisition results, plus the round tick, so a context's state never depends
on another context.

In this document a cycle is one period of ``clk``, and a signal "in cycle t"
is the value it holds between the rising edges that start and end cycle
``t``. Every output is driven from a register except ``sched``, which is
decoded from registers in the cycle it is valid, ``ctl[c].mode``, which is
decoded from the state register and ``ctx_cfg[c]``, ``ctl[c].clear_pending``,
which is decoded from registers, ``reset_req[c]`` and ``ctx_cfg[c].enable``,
and ``lol[c]`` and ``ctl[c].lol``, which are decoded from the state register
and the inputs of the cycle. ``NSC``, ``SC`` and ``LEAD`` stand for ``CFG.nsc``,
``CFG.slot_cycles`` and ``CFG.lead``.

2 Ports
=======

The ports are listed below. Context-indexed ports have one entry per context.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``glb_cfg``
     - in
     - slot table, caps, acquisition window, backoff base and limit
   * - ``ctx_cfg[c]``
     - in
     - active control set (enable, mod16, thresholds, update counts)
   * - ``reset_req[c]``
     - in
     - one-cycle soft reset request, applied by ``osd_regs`` at a boundary
   * - ``table_take``
     - out
     - one-cycle request to ``osd_regs`` to copy a pending slot table
   * - ``evt[c]``
     - in
     - lane events (``sf_closed``, ``llr_open``, ``hdr_miss``, ``snr_low``,
       ``snr_win_done``, ``snr_win_pass``, ``buf_error``, ``wd_expired``)
   * - ``rpt[c]``
     - in
     - engine report (``slot_done``, ``err_energy``, ``updates``,
       ``spread``, ``freq_done``)
   * - ``foe_rsp``
     - in
     - end of a frequency-estimator service, tagged with its context
   * - ``sync[c]``
     - in
     - header found and applied (``valid``)
   * - ``hdr_sf_miss[c]``
     - in
     - one-cycle pulse for every superframe searched without a header
   * - ``hdr_shift[c]``
     - in
     - row to delay by one symbol (bit 0 X, bit 1 Y), one cycle
   * - ``sing_done[c]``, ``sing_flag[c]``
     - in
     - singularity check result
   * - ``ctl[c]``
     - out
     - state, engine mode, the levels ``clear_pending`` and
       ``search_hold``, the pulses ``clear``, ``cma_entry``,
       ``parity_flip``, ``snr_win_start``, and ``lol``, a copy of ``lol[c]``
   * - ``sched``
     - out
     - slot start, decided owner and rechecked owner
   * - ``cmd[c]``
     - out
     - one-cycle tap commands ``init``, ``orth``, ``apply_freq`` with ``freq``
   * - ``foe_req[c]``
     - out
     - frequency-estimator request, level
   * - ``sing_check[c]``
     - out
     - one-cycle singularity check request
   * - ``cnt[c]``
     - out
     - saturating event counters
   * - ``lol[c]``
     - out
     - loss of lock counted, one cycle
   * - ``foe_word[c]``
     - out
     - last frequency word sent with ``apply_freq``

The commands ``init``, ``orth`` and ``apply_freq`` of ``cmd[c]`` are
one-cycle pulses, and ``freq`` is valid with ``apply_freq``. The engine keeps a
command in its command register until the context's next slot.
``shift_row`` is a one-cycle copy of ``hdr_shift[c]`` from the header
search, issued in SYNC before frame lock. It names the early row when the
two headers lie one symbol apart, and the engine then delays that row or
advances the other one by one symbol.

3 Round counter and scheduler
=============================

3.1 Round counter
-----------------

The round counter is a pair (``slot``, ``cyc``) with ``slot`` from 0 to 15
and ``cyc`` from 0 to ``SC - 1``. It is (0, 0) in the first cycle after
reset release and advances by one cycle every cycle, ``cyc`` first. It has no
other input. A cycle with ``cyc = 0`` is the first cycle of slot ``slot``.
The round tick used by the state machines is the cycle with ``slot = 0`` and
``cyc = 0``.

3.2 Active table and caps
-------------------------

The scheduler keeps an active slot table and active caps. After reset they
hold the default: slot ``s`` and ``s + 8`` reserved for context ``s`` for
every ``s < NSC``, every other slot spare, and every cap 8.

The decision for slot 0 is made in the first cycle of slot ``16 - LEAD``. In
the cycle before it (the last cycle of slot ``15 - LEAD``) ``table_take`` is
high for one cycle. ``osd_regs`` copies a pending table and caps into
``glb_cfg`` at the end of that cycle, so ``glb_cfg`` shows them in the
decision cycle. The decision for slot 0 uses ``glb_cfg.slot_table`` and
``glb_cfg.cap`` of that cycle and loads them into the active copies, which
every later decision uses until the next decision for slot 0.

3.3 Decision
------------

In the first cycle of every slot ``s`` the owner of slot ``n = (s + LEAD) mod
16`` is decided from the table entry ``T[n]`` and the state ``S[c]`` that
``ctl[c].state`` shows in that cycle. A context is acquiring when ``S[c]`` is
CMA, FOE or SYNC. The spare counts ``k[c]`` count spare slots granted since
the last decision for slot 0, and are taken as zero at that decision.

* If ``T[n]`` is reserved for context ``r``, the owner is ``r`` when
  ``r < NSC`` and ``S[r]`` is CMA, FOE, SYNC or TRACK. Otherwise the slot is
  idle.
* If ``T[n]`` is spare, context ``c`` may take it when it is acquiring and
  ``k[c] < cap[c]``. The owner is the first such context in the order
  ``ptr, ptr + 1, ..., ptr + NSC - 1`` (mod ``NSC``). Its ``k`` increments
  and ``ptr`` becomes owner + 1 mod ``NSC``. When no context may take it the
  slot is idle and ``ptr`` is unchanged.

``ptr`` is 0 after reset and is never reloaded otherwise. The decision is
stored in a pending entry for slot ``n`` (owner, valid, spare or reserved)
and shown on ``sched.next_valid`` and ``sched.next_ctx``. Slots 0 to
``LEAD - 1`` of the first round after reset have no decision and are idle.

3.4 Recheck at slot start
-------------------------

In the first cycle of slot ``s`` the pending entry of slot ``s`` is checked
with ``S[c]`` of that cycle. The slot is served (``sched.now_valid``) when the
entry is valid, the owner has not been cleared since the decision, and either
the entry is reserved and ``S[owner]`` is CMA, FOE, SYNC or TRACK, or the
entry is spare and the owner is acquiring. A clear of context ``c`` marks
every pending entry owned by ``c`` as cleared in the cycle ``ctl[c].clear`` is
high. A clear in the decision cycle itself needs no mark, because the state
shows OFF in that cycle.

3.5 Scheduler outputs
---------------------

The scheduler fields below are valid in the first cycle of every slot and
zero in every other cycle.

.. list-table:: ``sched`` fields
   :header-rows: 1

   * - Field
     - Value in the first cycle of slot ``s``
   * - ``slot_start``
     - 1
   * - ``slot_idx``
     - ``s``
   * - ``next_valid``, ``next_ctx``
     - decision for slot ``(s + LEAD) mod 16`` (section 3.3)
   * - ``now_valid``, ``now_ctx``
     - rechecked owner of slot ``s`` (section 3.4), ``now_ctx`` zero when
       idle

4 Lock state machine
====================

4.1 Outputs
-----------

``ctl[c].state`` is the state register. ``ctl[c].mode`` follows it as below.

.. list-table:: Engine mode
   :header-rows: 1

   * - State
     - ``mode``
   * - OFF, BACKOFF
     - IDLE
   * - CMA, FOE
     - CMA
   * - SYNC
     - RDE while ``mod16`` is set and the RDE count is below ``rde_updates``,
       DD otherwise
   * - TRACK
     - DD

``ctl[c].cma_entry`` and ``cmd[c].init`` are high in the first cycle in which
the state shows CMA after any entry to CMA. The counter ``attempts``
increments in that cycle. ``cmd[c].init`` is also high, together with
``ctl[c].parity_flip``, in the cycle after a parity restart (section 4.4).

4.2 Clear, soft reset and disable
---------------------------------

The enable of context ``c`` is ``ctx_cfg[c].enable``, with its value of the
previous cycle kept in a register. A clear is requested by a ``reset_req[c]``
pulse, or by the enable falling while the state is not OFF. The request is
kept pending. ``ctl[c].clear_pending`` is high in every cycle in which a
request is pending, including the cycle of the request, and low in every
other cycle. In every cycle in which ``ctl[c].clear_pending`` is high and
``evt[c].llr_open`` is low, ``ctl[c].clear`` is high in the next cycle and
the request is dropped.

``osd_demap`` opens no superframe in a cycle in which
``ctl[c].clear_pending`` is high (``osd_demap`` unit document, section 7.1).
This closes a race with the next superframe. ``llr_open`` falls in the cycle
of the TLAST beat, and the next superframe's ``sof`` beat can be framed in
that same cycle, one cycle before the clear arrives. Without the gate that
beat would open a superframe which the clear then cuts. With it, a
superframe that is being sent when the request is made ends as it would
without the request, the next one is not sent, and the clear drops its
beats before its last beat, so it has no status record. A clear issued
by this rule therefore never finds a superframe open. The gate sits in
``osd_demap`` because only the framing stage knows when a superframe opens,
and the request enters it in the same cycle as it enters the state machine,
so a request made in a cycle with ``llr_open`` low is also covered.

In the cycle ``ctl[c].clear`` is high the state shows OFF, ``foe_req[c]``,
``sing_check[c]``, ``ctl[c].parity_flip`` and every ``cmd[c]`` field are low, and every internal
register of the state machine (counts, flags including the spread-check
flag, the backoff exponent ``k`` and the counters ``cnt[c]``) is zero. ``foe_word[c]`` keeps its value. In the
next cycle the state is CMA (an entry to CMA) when the enable is high, and
stays OFF otherwise.

An enable that rises while the state is OFF, with no clear pending, is an
entry to CMA in the next cycle. While a clear waits for ``llr_open`` to fall
the state machine keeps running. In the cycle in which the clear is issued
(the cycle before ``ctl[c].clear``) no transition of sections 4.3 to 4.7 is
taken.

4.3 Acquisition window and backoff
----------------------------------

On every entry to CMA the round count ``w`` is set to 0. At every round tick
in CMA, FOE or SYNC, ``w`` increments, and when the new value is at least
``glb_cfg.acq_window`` the attempt fails. The expiry wins over every other
transition of that cycle.

A failed attempt enters BACKOFF, increments ``failures``, sets
``k = min(k + 1, backoff_limit)`` and loads the remaining count
``b = backoff_base << k`` (with the new ``k``). At every round tick in
BACKOFF, the state enters CMA when ``b <= 1``, and ``b`` decrements
otherwise. Reaching TRACK and any clear set ``k`` to 0.

4.4 CMA
-------

The settle count ``u`` (13 bits, saturating) and the spread-check flag
``sc`` are zero on every entry to CMA. A report is taken at every
``rpt[c].slot_done`` in a cycle in which the state shows CMA, no
singularity check is outstanding and the expiry of section 4.3 does not
occur. It is below threshold when ``err_energy < cma_thresh``
(``cma_thresh`` zero-extended to 24 bits). With ``v = min(u + updates,
8191)``, a report above threshold sets ``u`` to 0, and a report below
threshold acts as listed below, the first matching row only. ``H`` is
``cma_updates >> 1``.

.. list-table:: Report below threshold in CMA
   :header-rows: 1

   * - Condition
     - Action
   * - ``sc = 0``, ``v >= H`` and ``spread != 0``
     - parity restart: ``sc`` set, ``u = 0``, ``cmd[c].init`` and
       ``ctl[c].parity_flip`` high in the next cycle
   * - ``sc = 0`` and ``v >= H``, ``spread = 0``
     - ``sc`` set, ``u = v``, and when ``v >= cma_updates``
       ``sing_check[c]`` high in the next cycle and a check outstanding
   * - ``v >= cma_updates``
     - ``u = v``, ``sing_check[c]`` high in the next cycle and a check
       outstanding
   * - otherwise
     - ``u = v``

Reports are ignored while a check is outstanding. The spread check is
therefore made at most once per entry to CMA, at the first report below
threshold that brings ``u`` to ``H`` or more, and it always comes before
the first singularity check of that entry. A parity restart wins over a
singularity check due at the same report. ``spread`` has one bit per row
(``osd_upd`` unit document, section 8.5), and either bit set counts.

A parity restart is not an entry to CMA. ``ctl[c].cma_entry`` stays low,
the round count ``w``, ``attempts`` and every other register keep their
values, and the state stays CMA. ``osd_tr`` turns its sample parity at the
``parity_flip`` pulse, so the ``init`` command places the spike on the other
parity when it executes at the context's next slot. Reports of slots served
before that slot still arrive and count towards ``u``. A clear or an
expiry in the cycle of the report takes precedence, and neither pulse is
issued. Because ``parity_flip`` follows a report taken in CMA, it is never
high together with ``ctl[c].cma_entry`` or ``ctl[c].clear``.

At ``sing_done[c]`` with a check outstanding, the check ends. With
``sing_flag[c]`` set, ``cmd[c].orth`` is high in the next cycle, ``u`` is
zero and the state stays CMA. Otherwise the state enters FOE. ``sc`` is
kept, so a settle after the orthogonalization makes no second spread
check.

4.5 FOE
-------

``foe_req[c]`` is high in every cycle in FOE until the cycle after the
response, which is ``foe_rsp.valid`` with ``foe_rsp.ctx = c``. With
``foe_rsp.ok`` set, ``cmd[c].apply_freq`` is high in the next cycle with
``cmd[c].freq = foe_rsp.freq``, ``foe_word[c]`` takes ``foe_rsp.freq`` and
the edge flag takes ``foe_rsp.at_edge``. With ``ok`` clear the attempt
fails. After an accepted response, ``rpt[c].freq_done`` enters SYNC.
``foe_req[c]`` is low in every state other than FOE.

4.6 SYNC
--------

On entry the RDE count, the DD count, the header miss count, the frame-lock
flag and the window flag are zero. At every ``rpt[c].slot_done`` in SYNC the
report's ``updates`` are added to the RDE count when the mode is RDE and to
the DD count when it is DD (13 bits, saturating).

``sync[c].valid`` sets the frame-lock flag. Before frame lock, every
``hdr_sf_miss[c]`` pulse increments the miss count, except in a cycle with
``sync[c].valid`` high, in which the miss is ignored (the header search
never drives both in one cycle).

* With the edge flag set and not yet used, the first miss issues
  ``cmd[c].apply_freq`` in the next cycle with ``freq = F - 2^29`` when ``F``
  (``foe_word[c]`` as a signed 32-bit word) is zero or positive, and
  ``F + 2^29`` otherwise (modulo 2^32). ``foe_word[c]`` takes the new word,
  the edge flag is used, the miss count returns to 0 and the search hold
  starts.
* Otherwise a miss count of 2 is a failed attempt.

The engine writes the retry word at the context's next slot, tens of cycles
after the miss, and the header search meanwhile still sees beats of the old
word. ``ctl[c].search_hold`` is therefore high from the cycle in which the
retry's ``cmd[c].apply_freq`` is high up to and including the cycle of the
next ``rpt[c].freq_done``, and low in every other cycle. In a cycle in which
``ctl[c].search_hold`` is high the state machine ignores ``sync[c]``,
``hdr_shift[c]`` and ``hdr_sf_miss[c]``, so neither a frame lock, a
``shift_row`` nor a miss comes from beats of the old word. The header search
itself accepts no beats while the hold is high and starts again with an
empty window when it falls (``osd_acq`` unit document, section 3.2). Any
exit from SYNC ends the hold.

When the frame-lock flag is set, the mode is DD, the DD count is at least
``dd_updates`` and no window is running, ``ctl[c].snr_win_start`` is high in
the next cycle and a window is running. At ``evt[c].snr_win_done`` with a
window running, ``snr_win_pass`` enters TRACK. Otherwise
``snr_win_start`` is high again in the next cycle and the window keeps
running.

``evt[c].buf_error`` in SYNC is a failed attempt (section 4.3), because the
flush of the elastic buffer drops input samples and a frame position found
before it no longer holds. The exponential backoff then spaces the attempts
of a leaf whose buffer keeps overflowing. It is not a loss of lock, so
neither ``lol_count`` nor ``lol[c]`` counts it. When several events meet in
one cycle in SYNC, they act in the order below.

1. The expiry of section 4.3 fails the attempt.
2. ``evt[c].buf_error`` fails the attempt. No other rule of this section
   acts in that cycle, so a frame lock, an edge retry, a header miss, a
   window start or a window pass of the same cycle is lost.
3. A header miss that fails the attempt enters BACKOFF.
4. A window that passes enters TRACK.

A failed attempt increments ``failures`` once, whatever the number of
causes in its cycle.

4.7 TRACK
---------

Entering TRACK increments ``lock_count``, sets ``k`` to 0 and zeroes the two
run counts. At every ``evt[c].sf_closed`` in TRACK the header run count
becomes its value + 1 when ``hdr_miss`` is set and 0 otherwise, and the SNR
run count likewise with ``snr_low``. Loss of lock occurs when a run count
reaches ``max(miss_limit, 1)``, or on ``evt[c].buf_error``, or when
``evt[c].wd_expired`` is high. Loss of lock increments ``lol_count`` and
enters CMA. ``lol[c]`` is high in every cycle at whose end a loss of lock is
counted, whether or not ``lol_count`` is saturated, and low in every other
cycle. ``osd_regs`` raises the loss-of-lock interrupt from it.
``ctl[c].lol`` equals ``lol[c]`` in every cycle, so ``osd_demap`` sees the
loss of lock in the cycle before ``ctl[c].cma_entry``.

``osd_demap`` raises ``hdr_miss`` and ``snr_low`` only for a superframe
whose beats were all framed (``osd_demap`` unit document, sections 5 and
6.2). The superframe that ends first after frame lock began before it, so
it adds no miss and no low SNR at any ``miss_limit``, and a superframe that
is not framed sets both run counts to 0.

4.8 Counters
------------

The counters of ``cnt[c]`` are 16 bits, saturate at 65,535 and are zeroed by
a clear and by reset.

.. list-table:: Counters
   :header-rows: 1

   * - Field
     - Increments on
   * - ``lock_count``
     - entry to TRACK
   * - ``lol_count``
     - loss of lock
   * - ``attempts``
     - entry to CMA
   * - ``failures``
     - entry to BACKOFF

5 Assertions
============

The modules carry the concurrent assertions below. The scheduler properties
are written as single-expression properties and are compiled when
``SYNTHESIS`` is not defined or ``FORMAL`` is defined, so that a formal build
can prove them. The properties that use ``|=>`` and the pending-entry check
are left out of formal builds. Every simulation runs them with
``--assert``.

.. list-table:: Assertions
   :header-rows: 1

   * - Property
     - Check
   * - reservation
     - a served slot whose entry is reserved goes to the reserved context, and
       a reserved table entry is never decided for another context
   * - cap
     - ``k[c] <= cap[c]`` at every cycle, and a spare grant is made only below
       the cap
   * - tracking
     - a context whose state is TRACK is never decided or served a spare slot
   * - bounded service
     - a context that is acquiring and below its cap at a spare decision is
       granted within ``NSC`` such decisions (the count of consecutive
       decisions at which it waits stays below ``NSC``)
   * - pointer
     - ``ptr < NSC``, and the wait count of a context plus its round-robin
       distance from ``ptr`` is at most ``NSC - 1``, which makes the bounded
       service property inductive
   * - isolation
     - a context's state enters OFF only in a cycle of its own clear, a clear
       follows only its own request, a clear marks only its own pending
       entries, and a pending entry changes only at the decision for its
       slot or at its owner's clear
   * - pending entry
     - the entry written at a decision holds that decision (owner, valid,
       reserved), which ties a served reserved slot to its table entry
   * - loss of lock
     - ``lol[c]`` is followed by a step of ``lol_count`` or finds it
       saturated, and ``lol_count`` changes only after ``lol[c]`` or at a
       clear
   * - clear pending
     - ``ctl[c].clear`` is high in the cycle after every cycle in which
       ``ctl[c].clear_pending`` is high and ``evt[c].llr_open`` is low, and
       only then
   * - search hold
     - ``ctl[c].search_hold`` is high only in SYNC, before frame lock and
       after the edge retry
   * - parity restart
     - ``ctl[c].parity_flip`` is high only with the state CMA and
       ``cmd[c].init``, at most once between two entries to CMA, and only
       in the cycle after a report taken in CMA with ``spread`` set
