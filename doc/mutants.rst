.. ============================================================================
.. mutants.rst : mutant table, drawing rule and results
.. ============================================================================

Mutants
=======

.. note::

   Every row of the mutant table is a deliberate test bug. A row is applied
   to a copy of ``rtl/`` under the build folder and never to the product
   sources, and no product file carries a switch that enables it.

1 Design
--------

The mutant flow measures whether the unit tests notice a fault in the RTL.
It holds 30 one-line faults in one table (``dv/mutants/mutants.tsv``), drawn
once by ``scripts/mutants_draw.py`` across the units and split evenly
between control and data logic. ``scripts/mutants_run.sh`` copies ``rtl/``,
replaces the row's line in the copy with its new text, builds the row's unit
test against the copy and runs it. A row is killed when the test fails, and
the sign-off needs every row killed.

A surviving row gets a new test, or is shown equivalent to the product with
eqy or mcy. At most two rows may be waived instead, each with a reason in
section 7. The table is committed before any row is run. A row leaves the
table only if it does not build or its line is gone, and a later draw only
appends rows.

2 Drawing rule
--------------

2.1 Candidate lines
^^^^^^^^^^^^^^^^^^^

A candidate is a line of logic in ``rtl/osd_*.sv`` that belongs to a unit
with its own unit test and to which at least one operator of section 3
applies. Files are assigned to units by name, so ``osd_tr_loop.sv`` belongs
to ``osd_tr``. Packages (``*_pkg.sv``), ``osd_types.svh``, ``osd_lane.sv``
and ``osd_top.sv`` are excluded, because they have no unit test of their own.

A line of logic lies in a module body and is one of the following: the
condition of an ``if`` or ``else if``, an ``assign`` or procedural
assignment, a ``return`` statement, or a continuation line of one of these.
Comments, banners, declarations, ``for`` and ``case`` headers, block
keywords, port connections, ``if (!rst_n)`` headers and everything between
``ifdef``/``ifndef`` and ``endif`` are excluded. The assertion section, from
its ruled title to ``endmodule``, is excluded too.

2.2 Control and data
^^^^^^^^^^^^^^^^^^^^

A line is control when it is a branch condition, when it contains a ``?``
selection, or when it assigns a signal that is declared as a single bit in
its file or whose name or field names a handshake, state, counter, pointer,
enable, request, flag or interrupt (``valid``, ``ready``, ``state``,
``count``, ``ptr``, ``pending``, ``clear``, ``enable``, ``irq`` and the
similar words listed in the script). Every other line is data. A
continuation line takes the class of its statement.

2.3 Shares and the draw
^^^^^^^^^^^^^^^^^^^^^^^

The 30 rows are shared among the units in proportion to their candidate
lines, by largest remainder. The 15 control rows are shared the same way
over the unit shares, capped by each unit's control candidates, and the
rest of each share is data.

All candidates of all units are listed as ``file:line``, sorted, and put in
one order by ``shuf``. The random source of ``shuf`` is 1 MiB of AES-256-CTR
key stream made by ``openssl enc`` from a constant in the script and the
number of rows already in the table, so the draw repeats exactly without a
committed seed file. The order is walked from the top, and a line is taken
while its unit and class still have room.

Each taken line gets one fault. The operators of section 3 that apply to it
are listed in the order of that table, and the one at index CRC-32 of
``file:old text`` modulo their number is used, on its first match in the
line.

3 Operators
-----------

The operator list is fixed. An operator acts only on the condition of an
``if`` line, on the right-hand side of an assignment or ``return``, or on a
whole continuation line, and always on its first match there.

.. list-table:: Mutation operators
   :header-rows: 1
   :widths: 18 30 52

   * - Operator
     - Fault
     - Change
   * - ``cond_invert``
     - invert a condition
     - ``if (a)`` becomes ``if (!(a))``
   * - ``logic_swap``
     - swap a logical operator
     - ``&&`` and ``||`` are exchanged, and so are ``&`` and ``|``
   * - ``cmp_change``
     - change a comparison
     - ``<`` and ``<=``, ``>`` and ``>=``, ``==`` and ``!=`` are exchanged
   * - ``const_plus1``
     - off-by-one on a constant
     - the first literal is incremented, a sized literal wrapping within its
       width. The upper bound of a range ``[a:b]`` is skipped, because its
       increment is truncated away and the mutant would be equivalent.
   * - ``bit_invert``
     - invert a right-hand side bit
     - ``1'b0`` and ``1'b1`` are exchanged, or ``~`` is placed before a
       one-bit signal
   * - ``drop_reset``
     - drop a reset or clear assignment
     - ``x <= v;`` in a reset or clear branch becomes ``x <= x;``
   * - ``arith_swap``
     - swap ``+`` and ``-``
     - a binary ``+`` becomes ``-`` and the reverse

4 Runs
------

A row is run by ``scripts/mutants_run.sh ID`` from the repository root. The
copy is placed in ``build/mut/ID/rtl`` (or under ``MUT_BUILD``), and the test
is built with exactly the Verilator and C++ options of the Makefile's unit
tests (C++ at ``-O0`` in two groups), with one job. The build dominates the
cost of a row, and with the same options every group that the fault leaves
unchanged comes from the compiler cache (section 6.2). The test runs with the Makefile's plusargs
(``+verilator+rand+reset+2 +verilator+seed+1``) under a wall-clock limit of
600 s.

The outcome of a run is one of the following.

.. list-table:: Run outcomes
   :header-rows: 1
   :widths: 18 82

   * - Outcome
     - Meaning
   * - killed
     - the test failed by a model mismatch, an assertion, ``$fatal`` or the
       testbench's cycle watchdog
   * - survived
     - the test printed ``TEST PASSED``
   * - build-error
     - the copy did not build. This is no kill, and the row leaves the table.
   * - timeout
     - the wall-clock limit stopped the build or the run. This is no kill.
   * - line-gone
     - the old text is no longer in the file. The row leaves the table.

When the line number no longer holds the old text but exactly one line of
the file does, the fault is applied there.

A row that has a proof file ``dv/mutants/equiv/ID.eqy`` or ``ID.sby`` is
not run against its test. ``scripts/mutants_equiv.sh`` writes the mutated
copy under ``build/equiv/ID`` with ``dv/mutants/equiv/apply_row.sh`` and
runs the proof, and the row counts as equivalent only when the tool ends
with ``DONE (PASS)``.

``make mutants`` runs the rows of the units listed in
``dv/mutants/ci_units.txt``, and ``make mutants-all`` runs every row. Both
first run each unit's test on an unchanged copy, which must pass, and both
fail unless every row is killed, proved equivalent or waived in
``dv/mutants/waivers.tsv``. The equivalence proofs take about a quarter of
the mutant time on two cores, so ``make mutants``, which CI runs, records
each row with a proof file as ``not-run`` and prints their number in its
summary line. ``make mutants-equiv`` runs the proofs alone, and
``make mutants-all`` runs them with the other rows. A unit is added to ``ci_units.txt`` in the
landing where its own unit test first passes. The targets run rows in
parallel with ``make -j``, each build using one job.

5 Table
-------

The table is included below as committed. Its columns are the row
identifier, the unit, the file and line, the class, the operator, the old
and new text of the line without its indentation, and the test that must
catch the row.

.. include:: ../dv/mutants/mutants.tsv
   :literal:

6 Results
---------

6.1 Outcomes
^^^^^^^^^^^^

The table was first run in full after it was committed. Four rows survived
that run. Row M07 was then killed by a new case of ``unit-osd_cpr`` (a
reset in mid-traffic with a control set away from the reset values), and
rows M01, M10 and M13 were proved equivalent by the proof files named in
the table.

The outcomes below are those of the latest ``make mutants``, after the
MIMO slice, the three-tap tracker and the register changes. Row M06 left
the table because its line moved into the MIMO slice, and a draw for
``osd_mimo`` appended row M31. Row M30 names its line again after five
register lines were added above it. Row M11 survived the three-tap tracker
change and was killed by a new case of ``unit-osd_cpr`` (a second clear
followed by QPSK windows of 32 symbols that reach back past it), whose
outcome is the one listed. The times are the build and run wall-clock
seconds of each row on a loaded machine with the compiler cache warm, or
the proof time for an equivalent row. After the soft-reset, orthogonalize
and twiddle-table changes, ``make mutants`` killed the same 27 rows and
recorded the three proved rows as not run, and ``make mutants-equiv``
proved M01, M10 and M13 again. Rows M22, M23 and M24 are found by their
text eight lines lower in ``osd_acq_foe.sv``. The outcomes and times in the
table are those of the earlier run.

When ``osd_upd`` was split into its output, error and gradient lanes, the
lines of rows M18 and M19 were rewritten into the three-product form of
``osd_upd_out``, so both rows left the table, and a draw for ``osd_upd``
appended rows M32 and M33. Rows M07 to M17, M20, M22 to M24, M26, M29 and
M30 name their lines again where the split, the clock-tone detector and
the 16QAM steps moved them (M20 now in ``osd_upd_err.sv``). On that
revision ``make mutants`` killed 27 rows, M32 and M33 among them, and
``make mutants-equiv`` proved M01, M10 and M13 again.

The three-product derotator of ``osd_tr`` rewrote the line of row M05, and
the slip repair of ``osd_cpr`` removed the line of row M08, so both rows
left the table, and draws for ``osd_tr`` and ``osd_cpr`` appended rows M34
and M35. Rows M03, M04, M07, M12 to M17, M20, M29 to M33 and M35 name
their lines again where the derotator, the status record, the window RAM,
the row shift, the rotator register and the tracker saturation moved them. In this revision's ``make mutants``
every row but M35 was killed or recorded as a proof not run. Row M35 drops
the reset of the tracker step of ``osd_cpr``, whose reset value is never
read because the first beat after reset always loads it, and it is waived
with that reason in ``dv/mutants/waivers.tsv``. The outcomes of M34 and M35
are listed below, and the other rows keep the outcomes of the run in which
they were first listed.

.. list-table:: Mutant outcomes
   :header-rows: 1
   :widths: 7 13 9 13 10 34 7 7

   * - Row
     - Unit
     - Class
     - Operator
     - Outcome
     - Caught by
     - Build s
     - Run s
   * - M01
     - ``osd_tr``
     - control
     - ``drop_reset``
     - equivalent
     - ``dv/mutants/equiv/M01.eqy``
     - -
     - 142
   * - M02
     - ``osd_tr``
     - data
     - ``bit_invert``
     - killed
     - ``unit-osd_tr``, ERROR cycle 1: sf_boundary got 1 expected 0
     - 86
     - 0
   * - M03
     - ``osd_tr``
     - data
     - ``drop_reset``
     - killed
     - ``unit-osd_tr``, ERROR cycle 1011: x[3].re got -112 expected -111
     - 90
     - 0
   * - M04
     - ``osd_tr``
     - control
     - ``cond_invert``
     - killed
     - ``unit-osd_tr``, ERROR cycle 20: x[7].re got -76 expected 129
     - 89
     - 0
   * - M07
     - ``osd_cpr``
     - control
     - ``drop_reset``
     - killed
     - ``unit-osd_cpr``, [12003] ERROR ft_word 13006848, expected 0
     - 96
     - 17
   * - M09
     - ``osd_cpr``
     - data
     - ``const_plus1``
     - killed
     - ``unit-osd_cpr``, [34] ERROR tap -1 [0][0] (47,-152), expected (-35,-153)
     - 93
     - 1
   * - M10
     - ``osd_cpr``
     - control
     - ``bit_invert``
     - equivalent
     - ``dv/mutants/equiv/M10.sby``
     - -
     - 249
   * - M11
     - ``osd_cpr``
     - data
     - ``drop_reset``
     - killed
     - ``unit-osd_cpr``, [11215] ERROR ft_word 532, expected 2156
     - 134
     - 13
   * - M12
     - ``osd_demap``
     - control
     - ``logic_swap``
     - killed
     - ``unit-osd_demap``, status mismatch cycle 33474: dut 1 79231808218111324737982169089
     - 32
     - 22
   * - M13
     - ``osd_demap``
     - data
     - ``bit_invert``
     - equivalent
     - ``dv/mutants/equiv/M13.eqy``
     - -
     - 407
   * - M14
     - ``osd_demap``
     - control
     - ``const_plus1``
     - killed
     - ``unit-osd_demap``, status mismatch cycle 1111: dut 1 79231813069578838980741038082
     - 27
     - 22
   * - M15
     - ``osd_demap``
     - data
     - ``drop_reset``
     - killed
     - ``unit-osd_demap``, end mismatch cycle 32: dut 1 miss 1 low 0 snr 9451, model 1 miss 1 low 0 snr 4286
     - 29
     - 21
   * - M16
     - ``osd_upd``
     - control
     - ``cond_invert``
     - killed
     - ``unit-osd_upd``, MISMATCH cycle 224 taps[1][0][2]: got 0 expected 4194304 (line moved to 463)
     - 27
     - 59
   * - M17
     - ``osd_upd``
     - control
     - ``drop_reset``
     - killed
     - ``unit-osd_upd``, [35] %Error: osd_upd.sv:670: Assertion failed in tb_osd_upd.u_dut.g_sva[1].a_swap_after_l...
     - 30
     - 0
   * - M20
     - ``osd_upd``
     - data
     - ``const_plus1``
     - killed
     - ``unit-osd_upd``, MISMATCH cycle 89 rpt[1]: got 7fff800000000000027fffdffff80004000040087381c expected 0000...
     - 47
     - 61
   * - M21
     - ``osd_acq``
     - control
     - ``cmp_change``
     - killed
     - ``unit-osd_acq``, ERROR: cycle 10888: estimator response 146841600, expected 68719476736
     - 76
     - 43
   * - M22
     - ``osd_acq``
     - control
     - ``bit_invert``
     - killed
     - ``unit-osd_acq``, ERROR: cycle 7489: estimator response 72978145280, expected 77309411328
     - 80
     - 42
   * - M23
     - ``osd_acq``
     - control
     - ``cmp_change``
     - killed
     - ``unit-osd_acq``, ERROR: cycle 9235: estimator response 85630910464, expected 85630902272
     - 82
     - 43
   * - M24
     - ``osd_acq``
     - data
     - ``arith_swap``
     - killed
     - ``unit-osd_acq``, ERROR: cycle 7489: estimator response 68719476736, expected 77309411328
     - 84
     - 39
   * - M25
     - ``osd_acq``
     - data
     - ``const_plus1``
     - killed
     - ``unit-osd_acq``, ERROR: cycle 6761 ctx 1: sing 1/0, expected 1/1
     - 83
     - 38
   * - M26
     - ``osd_ctx``
     - control
     - ``cond_invert``
     - killed
     - ``unit-osd_ctx``, fsm mismatch ctx 1 t=145: dut ctl 121 cmd.apply 0 foe_req 0 sing 0 cnt 65536 (line moved ...
     - 16
     - 29
   * - M27
     - ``osd_ctx``
     - data
     - ``cmp_change``
     - killed
     - ``unit-osd_ctx``, sched mismatch nsc=2 t=0: dut 1056 take 0 tick 1, model 1024 take 0 tick 1
     - 16
     - 0
   * - M28
     - ``osd_ctx``
     - control
     - ``const_plus1``
     - killed
     - ``unit-osd_ctx``, [95] %Error: osd_ctx_sched.sv:296: Assertion failed in tb_osd_ctx.u_sched_d.u_dut.a_point...
     - 32
     - 0
   * - M29
     - ``osd_regs``
     - data
     - ``const_plus1``
     - killed
     - ``unit-osd_regs``, 666 mismatch: read 0x150 data 0x00010000 expected 0x00000000 (line moved to 320)
     - 24
     - 1
   * - M30
     - ``osd_regs``
     - control
     - ``const_plus1``
     - killed
     - ``unit-osd_regs``, 5786 mismatch: write 0x154 pslverr 0 expected 1
     - 24
     - 0
   * - M31
     - ``osd_mimo``
     - data
     - ``const_plus1``
     - killed
     - ``unit-osd_mimo``, [tb_osd_mimo.u_default.fail] 120 mismatch: eq symbol 0: x 0,0 y -1013,4240486967 expecte...
     - 69
     - 35
   * - M32
     - ``osd_upd``
     - data
     - ``const_plus1``
     - killed
     - ``unit-osd_upd``, MISMATCH cycle 501 tr_ctl[0]: got 33b369730000 expected 3aedfdfa2000
     - 45
     - 57
   * - M33
     - ``osd_upd``
     - control
     - ``cond_invert``
     - killed
     - ``unit-osd_upd``, MISMATCH cycle 81 rpt[0]: got ...400144004 expected ...400995820
     - 29
     - 59
   * - M34
     - ``osd_tr``
     - data
     - ``bit_invert``
     - killed
     - ``unit-osd_tr``, ERROR cycle 661: MU got 627336 expected 483080
     - 70
     - 0
   * - M35
     - ``osd_cpr``
     - data
     - ``drop_reset``
     - survived, waived
     - ``unit-osd_cpr`` passes, the reset value is never read
     - 76
     - 20


6.2 Cost per row
^^^^^^^^^^^^^^^^

The C++ optimization level was chosen from the unchanged unit tests, built
with one job on a lightly loaded machine. The run times of ``osd_regs`` are
below one second.

.. list-table:: Baseline build and run times
   :header-rows: 1
   :widths: 30 20 20 30

   * - C++ flags
     - ``osd_mimo`` build s
     - ``osd_mimo`` run s
     - ``osd_regs`` build s
   * - ``-O2``, two jobs (Makefile)
     - 193
     - 3
     - 121
   * - ``-O1``, one job
     - 193
     - not measured
     - 127
   * - ``-O0``, one job
     - 82 to 98
     - 25 to 28
     - 54 to 63

At ``-O0`` a row of ``osd_mimo`` cost about two minutes and a row of
``osd_regs`` about one minute on an idle machine when every row compiled
from scratch. The unit tests now build with the same options, so the
baseline of each unit comes from the compiler cache that ``make test``
fills, and a row recompiles only the group that its fault changes.
Verilator would group the C++ by the job count, which differs between the
unit tests and the rows, so both fix two groups. Alone on two cores with
the cache of ``make test``, the baseline of ``osd_ctx`` then built in 4 s,
M26 of ``osd_ctx`` in 7 s and M31 of ``osd_mimo`` in 27 s.

6.3 Test bug in the slip repair
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

One more deliberate test bug, outside the drawn table, checks that the unit
test of ``osd_cpr`` sees a repair that starts one symbol late. It changes
the range test of ``repair_q`` in ``osd_cpr_repair.sv`` from ``<=`` to
``<``, so the crossing symbol itself is left unrepaired. It was applied to
a copy with ``scripts/mutants_run.sh`` and a one-row table, and
``unit-osd_cpr`` killed it: ERROR beat 229 lane 7, x (94,158) against the
expected (158,-94). It is not part of ``make mutants``.

7 Waivers
---------

One row is waived, as listed below. The rule allows two at most.

.. list-table:: Waived rows
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Reason
   * - M35
     - The reset value of ``cfg_trk_step`` is never read. The same reset
       clears ``cfg_taken``, so the first valid beat loads the step before
       any tracker update uses it. No equivalence proof was written.
