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

Each unit was synthesized alone at the default size (four subcarriers,
P = 8, 11 taps, 16 slot cycles, lead 4) and timed at 2,500 ps at the slow
corner. The lane units (``osd_tr``, ``osd_mimo``, ``osd_demap``) and
``osd_regs`` are the committed RTL, ``osd_ctx`` the committed RTL before its
latest changes. ``osd_mimo`` was run with its slices kept as one module
(``SYN_KEEP`` default) and the other units flattened. Cells are mapped
standard cells, area is the cell area in square micrometres and slack is
the worst setup slack over register data pins and outputs. Run time is the
wall-clock time of Yosys and its peak resident memory, both from
``yosys.time``. The results are listed below, each with the target that
measured it.

.. list-table:: Synthesis results at WC, 2,500 ps
   :header-rows: 1

   * - Unit
     - Make target
     - Cells
     - Area
     - Flops
     - Worst slack (ps)
     - Yosys run time, peak memory
   * - ``osd_mimo``
     - ``make synth-unit UNIT=osd_mimo``
     - 1,140,729
     - 136,891
     - 42,076
     - +287.0
     - 28 min 27 s, 1,973 MB
   * - ``osd_tr_interp``
     - ``make synth-unit UNIT=osd_tr_interp SYN_ABC=fast``
     - 192,411
     - 24,647
     - 11,822
     - +825.9
     - 9 min 45 s, 1,286 MB
   * - ``osd_demap``
     - ``make synth-unit UNIT=osd_demap``
     - 91,857
     - 11,812
     - 7,114
     - +1,002.5
     - 13 min 54 s, 708 MB
   * - ``osd_ctx``
     - ``make synth-unit UNIT=osd_ctx``
     - 9,238
     - 1,175
     - 1,134
     - +868.5
     - 1 min 11 s, 328 MB
   * - ``osd_regs``
     - ``make synth-unit UNIT=osd_regs``
     - 8,972
     - 1,241
     - 1,578
     - +920.5
     - 0 min 49 s, 328 MB
   * - ``osd_tr``
     - ``make synth-unit UNIT=osd_tr``
     - not finished
     -
     -
     - not timed
     - stopped after 60 min in mapping, 511,343 generic cells
   * - ``osd_upd``
     - ``make synth-unit UNIT=osd_upd``
     - not finished
     -
     -
     - not timed
     - stopped after 76 min 50 s in ABC, 7,070 MB
   * - ``osd_acq``
     - ``make synth-unit UNIT=osd_acq``
     - not finished
     -
     -
     - not timed
     - stopped after 32 min 21 s in ABC, 6,443 MB
   * - ``osd_cpr``
     - ``make synth-unit UNIT=osd_cpr``
     - not run
     -
     -
     - not timed
     -

``osd_cpr`` was not run and ``osd_tr`` was not run again, because the two
runs above took the time that was available. Each run was started alone
under ``taskset -c 4-7`` with a 12 GB limit on virtual memory and stopped
by hand.

4.1 Runs stopped in mapping
---------------------------

The ``osd_upd`` and ``osd_acq`` runs passed every generic step and flop
mapping and were stopped in the ABC mapping, which held 1,981,148 and
837,913 generic gates in one flat netlist. No cell count, area or path is
known for either unit. The time of each step is listed below, read from the
log while the runs went on, so the times are accurate to about five
minutes.

.. list-table:: Synthesis steps at the default size, time from the start
   :header-rows: 1

   * - Step
     - ``osd_upd``
     - ``osd_acq``
   * - Elaboration of ``osd_top``, coarse generic synthesis, memory report
     - 13 min
     - 10 min
   * - Fine generic synthesis up to ``techmap``
     - 30 min
     - 11 min
   * - ``techmap``
     - 35 min
     - 13 min
   * - Flop mapping (``dfflibmap``) and the optimization after it
     - 70 min
     - 24 min
   * - ABC with the speed script, stopped
     - 77 min
     - 32 min
   * - Peak memory of Yosys
     - 7,070 MB
     - 6,443 MB

4.2 osd_upd contents
--------------------

The size comes from the arithmetic of one update per cycle and of the tap
rotation, and from the capture RAM. The main contents are listed below,
counted from the RTL.

.. list-table:: osd_upd contents at the default size
   :header-rows: 1

   * - Part
     - Count
   * - 16 x 10 multipliers, output and gradient products
     - 704
   * - 16 x 16 multipliers, tap rotation (176), squares and error products (24)
     - 200
   * - 12 x 12 squares of the rounded taps
     - 88
   * - Capture RAM, 80 words of 880 bits, flops in this target
     - 70,400 bits
   * - Master taps, four contexts
     - 8,448 flops
   * - Sine and cosine tables, 256 x 16 each
     - 22

The capture RAM is a register file in layout (``OSD_RAM_MACRO``), but the
synthesis scripts do not define that macro, so the RAM is built here from
flops and a read multiplexer of 880 bits by 80 words.

4.3 osd_acq tables
------------------

The memory report of ``osd_acq`` holds 11 read-only memories of 256 words
by 32 bits (8,192 bits each), one per read of the twiddle table in
``osd_acq_fft`` and ``osd_acq_sdf``. The generic synthesis turns each into
logic, but the layout flow checks memories against its 4,096-bit limit
before that step, so these tables must be split, narrowed or allowed for in
the layout configuration before ``osd_acq`` goes to layout.

4.4 osd_mimo by module
----------------------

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

4.5 Worst paths
---------------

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
once per instance in this target.

``make synth SYN_STUBS="<units>"`` leaves the named units as black boxes
and links their ``synth-unit`` netlists for timing. It has not been run,
because it needs a netlist of every large unit and none exists for
``osd_tr``, ``osd_upd`` or ``osd_cpr``. The full build therefore has no
figure yet.

6 Layout split
==============

The figures above decide the split for ``make pnr``. ``osd_mimo`` and
``osd_tr`` (its interpolator alone is 192,000 cells) are each far above
40,000 cells at the default size and go to
layout at the reduced size (one subcarrier, P = 2, 7 taps) or alone.
``osd_mimo`` holds 1.14 million cells per lane at the default size, and one
of its slices alone (70,000 cells) is above the limit too.
``osd_upd`` reached ABC with about two million generic gates and is far
above the limit as well.
``osd_demap`` at 92,000 cells is also above the limit at full size, while
``osd_ctx`` and ``osd_regs`` fit in one layout run together.

7 Layout
========

``make pnr`` lays the design out with the OpenROAD flow scripts on ASAP7
from ``syn/config.mk`` and ``syn/constraint.sdc``, at the layout size of
one subcarrier, P = 2, 7 taps, 16 slot cycles and lead 4. Timing is
signed off after extraction at two corners, WC (SS, 0.63 V, 100 C) and
BC (FF, 0.77 V, 25 C), with the constraints of section 2. The whole
block at this size is far above 40,000 cells (``osd_mimo`` alone is
192,782), so it is laid out piece by piece from the same configuration
and constraints.

A piece is one module named by ``PNR_PIECE``. A unit whose ports carry
lane structs is laid out through ``syn/<unit>_pnr.sv``, which fixes the
struct types for the layout size. ``osd_ctx``, ``osd_regs`` and
``osd_mimo_slice`` take only ``CFG`` and are laid out directly. The
pieces of ``make pnr`` are listed below.

.. list-table:: Layout pieces
   :header-rows: 1

   * - Piece
     - Module laid out
     - Wrapper
   * - ``osd_regs``
     - ``osd_regs``
     - none
   * - ``osd_ctx``
     - ``osd_ctx``
     - none
   * - ``osd_demap``
     - ``osd_demap``
     - ``syn/osd_demap_pnr.sv``
   * - ``osd_tr_interp``
     - ``osd_tr_interp``
     - ``syn/osd_tr_interp_pnr.sv``
   * - ``osd_mimo_slice``
     - one slice of ``osd_mimo``
     - none

7.1 Flow settings
-----------------

The settings that differ from the platform defaults are listed below.

.. list-table:: Flow settings
   :header-rows: 1

   * - Setting
     - Value
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 %, 0.60
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
   * - Hold buffer budget (``PNR_HOLD_BUFFER_PERCENT``)
     - 100 % of the instances
   * - ``SYNTH_HIERARCHICAL``, ``SYNTH_ARGS``
     - 1, ``-noabc``
   * - ``VERILOG_DEFINES``
     - ``-D OSD_RAM_MACRO``

Hold is repaired against two demands. The clock uncertainty of 50 ps
applies to hold as well, so a flop-to-flop path faster than that at BC
needs buffers (154 flop inputs of ``osd_ctx`` before clock tree synthesis,
none with the hold uncertainty set to zero). Port paths are timed against
the ideal clock, while the flops that take them see the whole clock
insertion delay (68 ps at BC and 132 ps at WC on the worst paths of
``osd_ctx``), so every registered input needs buffers as well. Together
these exceed the flow's default budget of 20 % of the instances in
``osd_ctx``, and ``syn/pnr_hold.tcl`` raises it. The hold margin covers
the change from estimated to extracted parasitics at BC, where hold is
not repaired again after detailed routing. Without the margin
``osd_regs`` ended at -3.2 ps of hold slack at BC.

7.2 Register files
------------------

``osd_ram_1r1w`` maps a RAM over 4,096 bits to the platform's 1R1W
register files when ``OSD_RAM_MACRO`` is defined. The depth picks the
macro and the width is split across macros side by side, as listed below.
Write enable, read enable and every mask bit are active high. Their
simulation models are in ``dv/macro`` and are tested through the wrapper
by ``make unit-osd_ram_1r1w``.

.. list-table:: Register files per RAM
   :header-rows: 1

   * - RAM
     - Build
     - Words x bits
     - Macro
     - Macros
   * - capture, ``osd_upd_cap``
     - layout (7 taps)
     - 80 x 560
     - ``fakeregfile_128x64``
     - 9
   * - capture, ``osd_upd_cap``
     - default (11 taps)
     - 80 x 880
     - ``fakeregfile_128x64``
     - 14
   * - periodogram, ``osd_acq_foe``
     - P = 2
     - 128 x 62
     - ``fakeregfile_128x64``
     - 1
   * - periodogram, ``osd_acq_foe``
     - P = 4
     - 64 x 124
     - ``fakeregfile_64x64``
     - 2
   * - periodogram, ``osd_acq_foe``
     - P = 8
     - 32 x 248
     - ``fakeregfile_32x46``
     - 6

7.3 Results
-----------

Each piece was laid out alone with ``make pnr-piece PNR_PIECE=<piece>``
on three cores under a 7 GB limit on virtual memory, and read with
``scripts/pnr_report.py``. Cells are the placed standard cells without
fill and tap cells, area is their area in square micrometres, and a net
counts as routed when it has wires. Slack is the worst over every
endpoint after extraction, in picoseconds. Run time is the sum of the
flow's steps and memory the peak of any one step. The results are listed
below.

.. list-table:: Layout results at 2,500 ps
   :header-rows: 1

   * - Piece
     - Cells
     - Area
     - Nets routed
     - DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Run time, peak memory
   * - ``osd_ctx``
     - 4,089
     - 475
     - 4,661 of 4,661
     - 0
     - +882.5
     - +39.8
     - +1,195.9
     - +6.6
     - 30.9 min, 4,339 MB
   * - ``osd_regs``
     - 4,775
     - 579
     - 5,518 of 5,518
     - 0
     - +699.6
     - +42.5
     - +1,096.1
     - +6.6
     - 26.2 min, 2,429 MB

Both pieces meet every goal. Hold buffers are a large share of their
cells: 1,119 in ``osd_ctx`` (2,827 cells after synthesis) and 1,039 in
``osd_regs`` (3,361 cells after synthesis).

7.4 Pieces not laid out
-----------------------

The other pieces have no layout result yet, as listed below.

.. list-table:: Pieces without a result
   :header-rows: 1

   * - Piece
     - State
   * - ``osd_demap``
     - stopped in detailed routing when the time ran out. It has 30,968
       cells after synthesis (3,936 square micrometres), and clock tree
       synthesis inserted 5,373 hold buffers for 2,338 endpoints, the
       worst at -266.8 ps before repair.
   * - ``osd_tr_interp``
     - not run, for time
   * - ``osd_mimo_slice``
     - not run. It has 44,555 cells after synthesis at the layout size
       (section 4.4), above the 40,000 cells that one run takes, and
       detailed routing already needs 4.3 GB for the 4,000 cells of
       ``osd_ctx``.
   * - rest of ``osd_mimo``, ``osd_tr``, ``osd_upd``, ``osd_acq``,
       ``osd_cpr``
     - not run. No wrapper exists for them yet, and the register files
       of ``osd_upd`` and ``osd_acq`` have not been placed in a layout.

7.5 Gate-level check
--------------------

``make pnr-gl-reset`` simulates the routed netlist of each piece that
drives a top-level control output in Icarus, with the platform's cell
models and the register-file models. Every flop starts unknown, the
inputs are held idle, and reset is asserted after two cycles. The check
passes when every control output is known in each of the 16 cycles after
reset. The results are listed below.

.. list-table:: Gate-level reset check
   :header-rows: 1

   * - Piece
     - Outputs checked
     - Result
   * - ``osd_regs``
     - ``pready``, ``pslverr``, ``irq``
     - passed, ``irq`` unknown before reset
   * - ``osd_demap``
     - ``tvalid`` and ``tlast`` of both streams, six events
     - not run, no routed netlist

No top-level test has been run on a netlist, because ``osd_top`` has not
been synthesized at the layout size.
