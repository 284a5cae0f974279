.. ============================================================================
.. formal.rst : formal proofs of the scheduler, banks and isolation
.. ============================================================================

Formal proofs
=============

1 Design
--------

The formal flow proves with SymbiYosys, at small sizes, the control rules
that random simulation reaches least often: the scheduler's reservations,
caps and bounded service, the MIMO tap bank swap, the isolation of one
context from a clear or any other behaviour of another, and the pairing of
engine windows with their references. Every proof reads the RTL unchanged
through ``read_slang`` and states its properties as immediate assertions or
as clocked ``assert property`` of one expression, because the Yosys flow
accepts nothing else. Every proved property also exists as a concurrent
assertion that Verilator runs (section 5).

``make formal`` runs every task below with a limit of ``FORMAL_TIME``
(600 s) each, prints one line per task with its result and run time, and
ends with the line ``N passed, N failed``. A task passes only when sby ends
with ``DONE (PASS)`` inside the limit. FAIL, UNKNOWN, ERROR and a time-out
are failures. Work folders and logs are written to ``build/formal/``, and
the make fragment is ``dv/formal/formal.mk``.

2 Harnesses
-----------

The proof files are listed below. Paths are relative to the repository root,
where sby is started.

.. list-table:: Proof files
   :header-rows: 1

   * - sby file
     - Harness
     - Design under proof
   * - ``dv/formal/osd_ctx_sched.sby``
     - ``dv/unit/osd_ctx/formal_osd_ctx_sched.sv``
     - ``osd_ctx_sched``, lock states and clears left free
   * - ``dv/formal/osd_mimo_bank.sby``
     - ``dv/unit/osd_mimo/formal/fv_osd_mimo_bank.sv``
     - ``osd_mimo``, clear, beats, loads and swaps left free
   * - ``dv/formal/osd_ctx_iso.sby``
     - ``dv/formal/fv_osd_ctx_iso.sv``
     - two copies of ``osd_ctx`` (miter)
   * - ``dv/formal/osd_upd_cap.sby``
     - ``dv/formal/fv_osd_upd_cap.sv``
     - ``osd_upd_cap``, two copies in task ``iso``

Each harness holds reset in its first cycle and leaves ``rst_n`` free
afterwards. The isolation miters drive both copies with the same inputs,
except that every input of the isolated context ``ISO`` (configuration,
soft reset request, lane events, engine report, frame sync, header results
and singularity result in ``osd_ctx``, and clear, window, current flag,
tap change and reference in ``osd_upd_cap``) is a separate free input for
the second copy. A clear, a
disable, a reset or any other behaviour of ``ISO`` is therefore covered.
The miter tasks read the RTL with ``SYNTHESIS`` defined, which leaves out
the units' own simulation checks.

The capture buffer harness makes the following simplifications.

* Slot starts come every ``SC`` cycles from a counter reset with the block,
  as ``osd_ctx_sched`` gives them.
* Only two bits of every window and reference payload are free and the rest
  are zero. The buffer moves the payload without looking at it, so a wider
  payload adds no behaviour.
* The read bank index stays below ``LEAD + 1``, as in ``osd_upd``, and a
  read never addresses the bank being filled, as ``osd_upd`` guarantees and
  the assertion ``a_read_bank`` of ``osd_upd_cap`` checks in simulation.
* The window RAM behind ``osd_ram_1r1w`` is a packed flop array when
  ``FORMAL`` is defined, because the proof front end cannot reference words
  of an unpacked memory. Its ports and read latency are those of the RAM,
  and ``a_iso_read_win`` compares the read data of the two copies one cycle
  after each read.
* In tasks ``pair`` and ``pair_jump`` each reference is its window delayed
  by 3 cycles (``REF_DELAY``, below ``LEAD`` x ``SC``). In task ``pair``
  the window ``beat_idx`` of every lane steps by one per valid window. In
  task ``pair_jump`` each lane may jump once to any ``beat_idx``, as a frame
  lock does, and steps by one otherwise. Windows and references from the
  jump on carry ``framed`` set, as the frame-lock preset gives them.

3 Properties and results
------------------------

The table below gives every task, its size and its result on the reference
machine. All tasks use the smtbmc engine, with yices or bitwuzla as given,
and k-induction (sby mode ``prove``) with the stated depth. The size fields
are ``NSC``, ``SC`` (slot cycles), ``LEAD``, ``P`` and ``NTAPS``.

.. list-table:: Proof tasks
   :header-rows: 1

   * - Task
     - Size
     - Solver
     - Depth
     - Result
     - Time
   * - ``osd_ctx_sched.nsc2``
     - 2, 1, 2, 2, 7
     - yices
     - 40
     - proved
     - 5 s
   * - ``osd_ctx_sched.nsc3``
     - 3, 2, 3, 2, 7
     - yices
     - 40
     - proved
     - 5 s
   * - ``osd_ctx_sched.nsc4``
     - 4, 1, 4, 2, 7
     - yices
     - 40
     - proved
     - 6 s
   * - ``osd_mimo_bank.bank``
     - 1, 1, 1, 2, 7
     - yices
     - 12
     - proved
     - 3 s
   * - ``osd_ctx_iso.nsc2``
     - 2, 1, 2, 2, 7, ``ISO`` = 0
     - yices
     - 4
     - proved
     - 22 s
   * - ``osd_ctx_iso.nsc4``
     - 4, 2, 3, 2, 7, ``ISO`` = 2
     - yices
     - 4
     - proved
     - 69 s
   * - ``osd_upd_cap.iso``
     - 4 lanes, 2, 2, 2, 7, ``ISO`` = 1
     - bitwuzla
     - 4
     - proved
     - 25 s
   * - ``osd_upd_cap.pair``
     - 4 lanes, 2, 2, 2, 7
     - bitwuzla
     - 12
     - proved
     - 10 s
   * - ``osd_upd_cap.pair_jump``
     - 4 lanes, 2, 2, 2, 7
     - bitwuzla
     - 12
     - proved
     - 9 s

3.1 Scheduler
^^^^^^^^^^^^^

The lock state and clear of every context are free inputs, and
``glb_cfg`` (slot table and caps) is free in every cycle. The properties
are listed below.

.. list-table:: Scheduler properties
   :header-rows: 1

   * - Property
     - Assertions
   * - A reserved slot is decided and served only for its owner, so it is
       never lent.
     - ``a_decide_reserved``, ``a_serve_reserved``
   * - The spare slots granted to a context in one round never exceed its
       cap, and a grant is made only below the cap.
     - ``a_cap``, ``a_grant_below_cap``
   * - A context in TRACK is never decided or served a spare slot.
     - ``a_decide_track_spare``, ``a_serve_track_spare``
   * - An acquiring context below its cap waits at most ``NSC - 1``
       consecutive spare-slot decisions, so it is granted a spare slot
       within ``NSC`` of them.
     - ``a_bounded``, with ``a_wait_distance`` and ``a_pointer_range`` to
       make it inductive
   * - A served slot was decided and its owner not cleared since.
     - ``a_served_not_cleared``

3.2 Tap bank swap
^^^^^^^^^^^^^^^^^

The properties of ``fv_osd_mimo_bank`` are listed below. The harness also
carries three assertions that tie internal state to the observed history,
which make the rules inductive.

.. list-table:: Bank properties
   :header-rows: 1

   * - Property
     - Meaning
   * - No load is accepted while a window of the inactive bank is in the
       filter.
     - no filter block mixes tap banks
   * - No load is allowed while a swap is pending.
     - the inactive bank is never written under a pending swap
   * - Every window uses the bank that was active when its beat entered.
     - a beat never changes bank inside the filter
   * - The active bank flips only after a load, on a request, and never over
       a pending swap.
     - swap order
   * - A pending swap ends only with an entering beat.
     - the swap lands on a beat boundary

3.3 Context isolation in osd_ctx
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

For every context ``d`` other than ``ISO`` the miter proves the properties
below. They hold in every cycle.

.. list-table:: osd_ctx isolation properties
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_iso_fsm``
     - the whole state register of the lock state machine of ``d`` is equal
       in both copies
   * - ``a_iso_outputs``
     - ``ctl[d]``, ``cmd[d]``, ``foe_req[d]``, ``sing_check[d]``,
       ``cnt[d]`` and ``foe_word[d]`` are equal
   * - ``a_iso_reserved_decision``, ``a_iso_reserved_service``
     - the reserved slots decided for and served to ``d`` are equal
   * - ``a_iso_track_service``
     - while ``d`` is in TRACK, the slots served to it are equal
   * - ``a_iso_pend_a``, ``a_iso_pend_b``
     - every valid reserved pending entry owned by ``d``, with its cleared
       mark, is equal
   * - ``a_iso_round``, ``a_iso_table``
     - the round counter, ``table_take``, the active slot table and the caps
       are equal

The spare slots of an acquiring context ``d`` are not isolated. They depend
on which other contexts are acquiring, through the shared round-robin
pointer, which the architecture allows because only a tracking context's
service must be independent of the others.

3.4 Capture buffer isolation and pairing
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Task ``iso`` proves, for every slot buffer whose context is not ``ISO``,
that its active flag, entry count, and every entry below the count (window,
``beat_idx``, ``nco_epoch``, paired flag, current flag, and reference once
paired) are
equal in both copies (``a_iso_bank``, ``a_iso_entry``), as is the read port
for such a buffer (``a_iso_read``). The bank pointer, the capture context
and the buffer contexts are equal (``a_iso_ptr``), and so is the capture
enable while the capture context is not ``ISO`` (``a_iso_cap_on``).
``a_cap_bank_ctx`` is the invariant that the capture bank carries the
capture context.

Tasks ``pair`` and ``pair_jump`` prove the properties below on one copy.

.. list-table:: Pairing properties
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_pair_ctx``
     - a reference is stored only in an entry captured from its own lane, so
       pairing never crosses contexts
   * - ``a_pair_once``
     - an entry that is already paired is never paired again
   * - ``a_pair_one_window``
     - a reference is stored in at most one buffer entry
   * - ``a_pair_order``
     - entry ``i`` of a buffer holds beat ``b0 + i`` (task ``pair`` only)

4 Failure found and fixed
-------------------------

Task ``pair_jump`` first failed ``a_pair_one_window`` at step 5. In the
counterexample, lane 3 owned two consecutive capture slots and sent windows
with ``beat_idx`` 0, then 4095 after a jump, then 0 again, all in
``nco_epoch`` 0. The first slot buffer held beats 0 and 4095 and the second
held beat 0. The reference for the first beat 0 was stored in both buffers,
so the window captured after the jump was paired with the reference of a
different symbol. The pairing key now includes the ``framed`` tag bit,
which the frame-lock preset sets together with the jump, and the task is
proved.

5 Concurrent assertions in Verilator
------------------------------------

Every proved property has a concurrent form that Verilator runs, as listed
below.

.. list-table:: Concurrent forms
   :header-rows: 1

   * - Proof
     - Concurrent assertions
     - Run by
   * - scheduler
     - the same assertions in ``rtl/osd_ctx_sched.sv``, compiled in every
       build that does not define ``SYNTHESIS``
     - ``make unit-osd_ctx``
   * - bank swap
     - ``a_bank_unmixed``, ``a_load_allowed``, ``a_swap_after_load`` and
       ``a_one_swap_pending`` in ``rtl/osd_mimo.sv``, and
       ``a_beat_entry_bank`` and ``a_swap_on_beat`` in the bind file
       ``dv/formal/osd_mimo_sva.sv``
     - ``make unit-osd_mimo`` with the bind file in its source list
   * - pairing
     - ``a_pair_ctx``, ``a_pair_once`` and ``a_pair_one_window`` in the bind
       file ``dv/formal/osd_upd_cap_sva.sv``
     - ``make unit-osd_upd`` with the bind file in its source list
   * - isolation and pairing miters
     - the clocked assertions of ``fv_osd_ctx_iso.sv`` and
       ``fv_osd_upd_cap.sv``, which are concurrent assertions of one
       expression
     - ``tb_fv_iso.verilator`` in ``make formal``, random stimulus for
       200,000 cycles

The testbench ``dv/formal/tb_fv_iso.sv`` drives both miters and the in-order
pairing harness with seeded random stimulus, using settings that let the
state machines reach TRACK. It fails unless a context reached TRACK, the
isolated context was cleared and windows were paired.

6 Limits
--------

The proofs hold only at the sizes in section 3. The engine ``osd_upd`` as a
whole is not proved. Its smallest size that elaborates needs ``LEAD`` x
``SC`` of at least 41 at ``P`` = 2. A bounded miter of two copies at
``NSC`` = 2, ``SC`` = 14, ``LEAD`` = 3 and ``NTAPS`` = 7 took 1 minute to
elaborate and reached step 11 after 2.5 minutes, at about 30 s a step and
rising, while the first served slot lies more than 42 cycles after reset.
The isolation proof therefore covers the capture and pairing module
``osd_upd_cap`` alone. The tap, command and post-slot isolation of the engine is checked
only by ``a_owner_taps`` and ``a_no_land_cleared`` in simulation. The
scheduler proof leaves the lock states free and does not check that the
state machines reach them.
