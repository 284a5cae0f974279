=====================================
osd implementation
=====================================

1 Design
========

``osd_top`` is synthesized with Yosys (``read_slang`` front end) onto the
ASAP7 RVT standard cells and timed with OpenSTA at the slow corner (SS,
0.63 V, 100 C) against one 400 MHz clock. The figures below are after
synthesis and before placement, with ideal clocks and no wire load, so they
show the logic depth of each pipeline stage and not the final layout.

Every unit takes its lane structs as type parameters, so a unit cannot be
elaborated alone. ``make synth-unit`` elaborates ``osd_top`` at the requested
size, keeps the first instance of the unit (lane 0 for a lane unit) and
synthesizes it flattened. ``make synth`` keeps the hierarchy and points every
lane at the module of lane 0, so the lane is synthesized once.

Modules named in ``SYN_KEEP`` are treated the same way in both targets.
Every instance is pointed at one module, which is kept as a level of
hierarchy and mapped once, also inside a flattened unit. The default is
``osd_mimo_slice``, so the 2P slices of ``osd_mimo`` are built as one.

2 Constraints
=============

The constraints are in ``syn/constraint.sdc`` and are the same for the full
build and for every unit alone. Times are in picoseconds.

.. list-table:: Timing constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk`` period
     - 2,500
   * - Clock uncertainty, setup and hold
     - 50
   * - Input delay, maximum and minimum
     - 500 and 50
   * - Output delay, maximum and minimum
     - 500 and -50
   * - Output load
     - 3.898 fF

There is no timing exception. Before placement the reset net is unbuffered,
so recovery and removal checks are switched off in the synthesis report and
are left to the layout run. Hold is reported with ideal clocks and is fixed
in layout.

3 Flow
======

The synthesis steps follow the OpenROAD flow scripts for ASAP7 with
``SYNTH_ARGS = -noabc`` and no adder map file, as listed below.

.. list-table:: Synthesis steps
   :header-rows: 1

   * - Step
     - Command
   * - Elaboration
     - ``read_slang --keep-hierarchy --ignore-assertions -D SYNTHESIS``
   * - Generic synthesis
     - ``synth -booth -noabc -extra-map lcu_kogge_stone.v``
   * - Flop mapping
     - ``dfflibmap`` on the SS libraries, platform dont-use list
   * - Logic mapping
     - ``abc`` with the flow's speed script and ``-D 2500``
   * - Timing
     - OpenSTA, SS libraries, register data pins and outputs

The make targets and their variables are listed below. Results go to
``$(BUILD)/synth/<unit>_nsc<NSC>_p<P>_t<NTAPS>``.

.. list-table:: Make targets
   :header-rows: 1

   * - Target
     - Measures
   * - ``make synth``
     - full build, hierarchy kept
   * - ``make synth-unit UNIT=osd_mimo``
     - one unit alone, flattened
   * - ``NSC=1 P=2 NTAPS=7``
     - build size (defaults 4, 8 and 11)
   * - ``SYN_ABC=fast``
     - one-pass ABC mapping for units too large for the speed script
   * - ``SYN_STUBS="osd_tr ..."``
     - full build with the named units linked from their own runs
   * - ``SYN_KEEP="osd_mimo_slice ..."``
     - modules built once and kept as hierarchy (default ``osd_mimo_slice``)

4 Results per unit
==================

Each unit was synthesized alone at the default size (four subcarriers, P = 8,
11 taps) with ``make synth-unit UNIT=<unit>`` and timed at 2,500 ps at the
slow corner. The lane units (``osd_tr``, ``osd_mimo``, ``osd_demap``) and
``osd_regs`` are the committed RTL, ``osd_ctx`` the committed RTL before its
latest changes. ``osd_mimo`` was run with its slices kept as one module
(``SYN_KEEP`` default) and the other units flattened. Cells are mapped
standard cells, area is the cell area in square micrometres and slack is
the worst setup slack over register data pins and outputs. The results are
listed below.

.. list-table:: Synthesis results at WC, 2,500 ps
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Flops
     - Worst slack (ps)
     - Yosys run time, peak memory
   * - ``osd_tr``
     - not finished
     -
     -
     -
     - 511,343 generic cells before mapping, mapping not finished after 60 min
   * - ``osd_mimo``
     - 1,140,729
     - 136,891
     - 42,076
     - +287.0
     - 28 min 27 s, 1,973 MB
   * - ``osd_tr_interp`` (part of ``osd_tr``, ``SYN_ABC=fast``)
     - 192,411
     - 24,647
     - 11,822
     - +825.9
     - 9 min 45 s, 1,286 MB
   * - ``osd_demap``
     - 91,857
     - 11,812
     - 7,114
     - +1,002.5
     - 13 min 54 s, 708 MB
   * - ``osd_ctx``
     - 9,238
     - 1,175
     - 1,134
     - +868.5
     - 1 min 11 s, 328 MB
   * - ``osd_regs``
     - 8,972
     - 1,241
     - 1,578
     - +920.5
     - 0 min 49 s, 328 MB
   * - ``osd_cpr``
     - not run to the end
     -
     -
     -
     -
   * - ``osd_upd``
     - not run to the end
     -
     -
     -
     -
   * - ``osd_acq``
     - not run
     -
     -
     -
     -

The ``osd_mimo`` figures split into the top module and its 16 slices as
listed below. The top module holds the tap banks, the sample history, the
window export and the shared pre-added terms. The reduced build (one
subcarrier, P = 2, 7 taps) is given for scale and was measured with
``make synth-unit UNIT=osd_mimo NSC=1 P=2 NTAPS=7``.

.. list-table:: osd_mimo by module at WC, 2,500 ps
   :header-rows: 1

   * - Build
     - Module
     - Instances
     - Cells each
     - Area each
     - Flops each
   * - default
     - ``osd_mimo_slice``
     - 16
     - 69,737
     - 8,322
     - 2,352
   * - default
     - ``osd_mimo`` without slices
     - 1
     - 24,937
     - 3,742
     - 4,444
   * - default
     - ``osd_mimo``, one lane
     - 1
     - 1,140,729
     - 136,891
     - 42,076
   * - reduced
     - ``osd_mimo_slice``
     - 4
     - 44,555
     - 5,342
     - 1,550
   * - reduced
     - ``osd_mimo``, one lane
     - 1
     - 192,782
     - 23,426
     - 8,316

The worst ``osd_mimo`` path runs from the bank select of the tap-reading
stage through the tap multiplexer and the tap pre-add into a slice
multiplier. Every tap bit there drives the multipliers of eight slices and
is not buffered before placement, so this path is the first to check after
layout. The reduced build times at +642.1 ps. STA of the default build took
2 min 27 s and 4,113 MB.

No setup path fails in the units that finished. The worst path of each is
given below.

.. list-table:: Worst setup paths
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Logic
     - Slack (ps)
   * - ``osd_tr_interp``
     - input ``win_beat``
     - ``step_a_q``
     - position compare of the window step
     - +825.9
   * - ``osd_mimo``
     - ``stage_tag[1].bank``
     - ``u_slice.prod_by_re``
     - bank select of the taps, tap pre-add, 10 x 13 multiply
     - +287.0
   * - ``osd_demap``
     - ``u_sym.scale_q``
     - ``u_sym.product_q``
     - scale multiply, flop shared by all 16 symbol slices
     - +1,002.5
   * - ``osd_ctx``
     - input ``ctx_cfg``
     - output ``ctl``
     - combinational control decode
     - +868.5
   * - ``osd_regs``
     - input ``paddr``
     - output ``prdata``
     - combinational APB read multiplexer
     - +920.5

Hold is negative (-18.9 ps) on paths from input ports straight into flops,
because the minimum input delay (50 ps) is below the clock uncertainty plus
the flop hold time. These paths are repaired by the layout flow.

5 Full build
============

``make synth`` was run on the full default build with the lane and the
MIMO slices each built once (``SYN_KEEP`` default). Elaboration, the coarse
generic synthesis and the memory report finished after 31 minutes at a
peak of 3.1 GB. The run was stopped after 59 minutes in the technology
mapping of the generic synthesis (the ``techmap`` step before flop mapping
and ABC), when its memory passed 11 GB, so it gives no cell counts or
paths per unit. Every other repeated module (the symbol slices of
``osd_demap`` and the sums of ``osd_upd``, for example) is still mapped
once per instance in this target. ``make synth SYN_STUBS="<units>"``
links the full build from the unit netlists instead, and has not been run.

6 Layout split
==============

The figures above decide the split for ``make pnr``. ``osd_mimo`` and
``osd_tr`` (its interpolator alone is 192,000 cells) are each far above
40,000 cells at the default size and go to
layout at the reduced size (one subcarrier, P = 2, 7 taps) or alone.
``osd_mimo`` holds 1.14 million cells per lane at the default size, and one
of its slices alone (70,000 cells) is above the limit too.
``osd_demap`` at 92,000 cells is also above the limit at full size, while
``osd_ctx`` and ``osd_regs`` fit in one layout run together.
