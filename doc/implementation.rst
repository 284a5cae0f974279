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

The full size is synthesized hierarchically. The design is elaborated once
at the build size with ``OSD_RAM_MACRO`` defined, so the capture RAM of
``osd_upd`` and the periodogram RAM of ``osd_acq`` are register-file macros
as in layout. The front end gives every instance its own module, and
``syn/share.py`` then merges the modules whose bodies are identical. Every
lane is therefore one module, and so is every module repeated inside a unit
(the MIMO slices, the symbol slices of ``osd_demap``, the lanes and sums of
``osd_upd``, the FFT stages and correlator lanes of ``osd_acq``, the
test-phase metrics of ``osd_cpr``). Each unit is then synthesized as its own
job with every level of its hierarchy kept, so each merged module is mapped
once.

``osd_top`` and ``osd_lane`` hold no flops but those of the reset
synchronizer, and little logic besides wiring. They are synthesized with the eight units as black boxes, and OpenSTA times
this glue netlist with a timing model of each unit, written from the unit's
own netlist and timing. The paths that cross unit boundaries and the ports
of the block are timed this way, while the paths inside a unit are timed in
the unit's own run.

2 Constraints
=============

The constraints are in ``syn/constraint.sdc`` and are the same for the top
and for every unit alone. Times are in picoseconds.

.. list-table:: Timing constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk`` period
     - 2,500
   * - Clock uncertainty, setup and hold
     - 50
   * - Virtual port clock ``clk_port``, period and latency
     - 2,500 and 68
   * - Ideal latency of ``clk`` before clock tree synthesis
     - 68
   * - Input delay against ``clk_port``, maximum and minimum
     - 500 and 32
   * - Output delay against ``clk_port``, maximum and minimum
     - 500 and 18
   * - Output load
     - 3.898 fF

Ports are timed against a virtual clock that stands for the neighbouring
unit's clock. Its latency is the insertion delay at BC of the clock tree
that layout built for ``osd_ctx``, the smallest measured, so a port path no
longer sees the whole insertion delay of the receiving flop as hold demand.
The minimum input delay is the fastest clock-to-output of the sequential
cells at BC (32.2 ps for ``DFFHQNx1``), and the minimum output delay returns
the hold uncertainty that the receiving side counts. The layout results of
section 9 were made with these constraints. There is no timing exception. Before placement the reset net is unbuffered,
so recovery and removal checks are switched off in the synthesis report and
are left to the layout run. Hold is reported with ideal clocks and is fixed
in layout.

A unit alone sees the port delays of the block on its own ports, which is
far from the real budget of an internal port. Its run therefore reports the
paths between registers and RAM macros (path group ``clk``) apart from the
paths through its ports (groups ``in2reg``, ``reg2out`` and ``in2out``). The
register-to-register figure of a unit is the one the clock must meet, and
the paths through unit ports are judged in the run of the top.

3 Flow
======

The synthesis steps follow the OpenROAD flow scripts for ASAP7 with
``SYNTH_ARGS = -noabc`` and no adder map file, as listed below.

.. list-table:: Synthesis steps
   :header-rows: 1

   * - Step
     - Command
   * - Elaboration
     - ``read_slang --keep-hierarchy --ignore-assertions -D SYNTHESIS -D OSD_RAM_MACRO``
   * - Module merging
     - ``syn/share.py``, one design file per module
   * - Generic synthesis
     - ``synth -booth -noabc -extra-map lcu_kogge_stone.v``, hierarchy kept
   * - Flop mapping
     - ``dfflibmap`` on the SS libraries, platform dont-use list
   * - Logic mapping
     - ``abc`` with the flow's speed script and ``-D 2500``, per module
   * - Timing of a unit
     - OpenSTA, SS libraries and macro libraries, then ``write_timing_model``
   * - Timing of the top
     - OpenSTA on the glue netlist with the timing model of every unit

The make targets and their variables are listed below. Results go to
``$(BUILD)/synth/nsc<NSC>_p<P>_t<NTAPS>/<module>``. Each unit is its own
make target, so ``make -j2 synth`` runs two units at a time and times the
top when all of them are done. A unit whose design file has not changed
since its last run is not synthesized again.

.. list-table:: Make targets
   :header-rows: 1

   * - Target
     - Measures
   * - ``make synth``
     - every unit, the glue of ``osd_top``, and the top timed as a whole
   * - ``make synth-units``
     - every unit alone
   * - ``make synth-unit UNIT=osd_mimo``
     - one unit, or any merged module (``UNIT=osd_mimo_slice``)
   * - ``NSC=1 P=2 NTAPS=7``
     - build size (defaults 4, 8 and 11)
   * - ``SYN_FAST="osd_tr_interp"``
     - modules mapped with Yosys's one-pass ABC script (default
       ``osd_tr_interp``, section 4)
   * - ``SYN_MEM=6000000000``
     - address-space limit of each Yosys and OpenSTA job in bytes (the
       default)

Each run writes ``summary.txt`` with the figures of section 4,
``multipliers.txt`` with every multiplier before Booth mapping (module,
instances in the unit, operand widths, constant operands),
``memories.txt`` with the memories built from flops, and the path reports.

4 Results per unit
==================

Each unit was synthesized alone at the default size (four subcarriers, P =
8, 11 taps, 16 slot cycles, lead 4) and timed at 2,500 ps at the slow
corner. The commit is the last one that changed the unit's RTL in the
synthesized tree. Cells are the mapped standard cells and macros of one
instance, submodules included. Area is the standard-cell area in square
micrometres, and the register-file macros of ``osd_upd`` add 3,853 and those
of ``osd_acq`` 494 from their Liberty files. RAM bits are the bits of the
register-file macros, and of any memory built from flops. The first slack is
the worst over the paths between registers and macros, the second the worst
over every path with the port delays of section 2 on the unit's own ports.
Run times are wall-clock times on a shared machine, and peak memory is the
peak resident memory of the job. The results are listed below.

.. list-table:: Synthesis results per unit at WC, 2,500 ps
   :header-rows: 1

   * - Unit
     - Commit
     - Make target
     - Cells
     - Area (um2)
     - Flops
     - RAM bits
     - Slack, registers (ps)
     - Slack, with ports (ps)
     - Yosys run time, peak memory
     - OpenSTA run time, peak memory
   * - ``osd_tr``
     - ``11c53ce``
     - ``make synth-unit UNIT=osd_tr``
     - 571,735
     - 70,014
     - 29,944
     - 23,143 in flops
     - +906.1
     - +898.9
     - 134 min 59 s, 2,237 MB
     - 1 min 52 s, 2,064 MB
   * - ``osd_mimo``
     - ``11c53ce``
     - ``make synth-unit UNIT=osd_mimo``
     - 1,132,622
     - 135,899
     - 42,076
     - 0
     - +349.2
     - +349.2
     - 19 min 25 s, 448 MB
     - 3 min 16 s, 4,013 MB
   * - ``osd_cpr``
     - ``11c53ce``
     - ``make synth-unit UNIT=osd_cpr SYN_FAST="osd_tr_interp osd_cpr*"``
     - 1,207,101
     - 159,381
     - 107,408
     - 0
     - +321.4
     - +321.4
     - 113 min 56 s, 3,405 MB
     - 11 min 58 s, 4,290 MB
   * - ``osd_demap``
     - ``11c53ce``
     - ``make synth-unit UNIT=osd_demap``
     - 123,613
     - 15,367
     - 7,870
     - 136 in flops
     - +857.1
     - +491.7
     - 6 min 20 s, 203 MB
     - 17 min 58 s, 585 MB
   * - ``osd_upd``
     - ``11c53ce``
     - ``make synth-unit UNIT=osd_upd``
     - 1,407,718
     - 168,615
     - 66,912
     - 114,688 in 14 macros
     - +88.1
     - +88.1
     - 69 min 20 s, 1,704 MB
     - 5 min 16 s, 5,236 MB
   * - ``osd_acq``
     - ``11c53ce``
     - ``make synth-unit UNIT=osd_acq``
     - 782,058
     - 98,207
     - 49,857
     - 8,832 in 6 macros, 2,820 in flops
     - +784.4
     - +625.9
     - 32 min 35 s, 541 MB
     - 2 min 55 s, 2,833 MB
   * - ``osd_ctx``
     - ``11c53ce``
     - ``make synth-unit UNIT=osd_ctx``
     - 9,779
     - 1,235
     - 1,142
     - 0
     - +1,415.1
     - +963.3
     - 22 min 13 s, 172 MB
     - 0 min 10 s, 184 MB
   * - ``osd_regs``
     - ``11c53ce``
     - ``make synth-unit UNIT=osd_regs``
     - 9,724
     - 1,425
     - 1,882
     - 0
     - +1,910.8
     - +939.4
     - 2 min 46 s, 170 MB
     - 0 min 8 s, 183 MB

Every unit was synthesized from the tree of commit ``11c53ce``. The RTL has changed since then in
``osd_tr`` (derotator in three-product form), ``osd_mimo`` (input rotator),
``osd_cpr`` (slip repair, test-phase constants by shifts and adds),
``osd_demap`` (repaired-slip count), ``osd_upd`` (window RAM of 64 words,
row shift) and ``osd_acq`` (FFT constants by shifts and adds), and none of
these changes has been synthesized at the default size except the phase
search metric alone (section 5). No unit has a failing path between
registers at 2,500 ps. Run times were taken on a machine shared with
simulation builds, so they are upper bounds (``osd_ctx`` took 1 min 38 s
alone in an earlier run).

The flow's speed script maps every module but those of ``SYN_FAST``. In
``osd_tr_interp`` it ran 29 minutes in ABC without finishing, so that module
is mapped with Yosys's one-pass script (the default ``SYN_FAST``). In
``osd_cpr`` the speed script did not finish twice: after 94 minutes in ABC
in an earlier run, and after 25 minutes in generic synthesis on a loaded
machine in this one, which was stopped in favour of the one-pass script on
every ``osd_cpr`` module (``SYN_FAST="osd_tr_interp osd_cpr*"``). The
one-pass script gives a slightly pessimistic timing. ``osd_cpr`` holds
107,408 flops per lane, most of them in the window line and carried terms
of the phase search (``osd_cpr_window``, 367,888 cells).

The top is timed from the units' timing models in section 6.

5 Contents against the specification
====================================

The specification fixes the arithmetic and the state of every unit, and the
table below sets what it requires next to what was built, per instance of
the unit. Required multipliers are counted from the unit specifications,
and built multipliers are those left by ``wreduce`` before Booth mapping,
from ``multipliers.txt`` of the unit's run (section 4), corrected by hand
for the changes made since that run where the row says so. A width is given
as the two operand widths in bits.

.. list-table:: Arithmetic and storage per unit instance
   :header-rows: 1

   * - Unit
     - Multipliers required
     - Multipliers built
     - Storage required
     - Storage built
   * - ``osd_tr``
     - 192 Farrow products (three Horner steps for each of 64 sample
       components), 32 complex derotation products, 32 Gardner products
     - 192 (128 of 15 x 9, 64 of 14 x 9), 96 derotation products in
       three-product form since the run (32 of 12 x 10, 64 of 9 x 13), 224
       clock-tone products (128 of 10 x 10, 64 of 10 x 11, 32 of 11 x 10)
       and one 16 x 16 for the determinant
     - elastic buffer
     - 29,944 flops, 23,143 bits of flop arrays (elastic buffer and
       sample history)
   * - ``osd_mimo``
     - 352 complex products (4 P NTAPS)
     - 1,056 real products in three-product form (352 of 10 x 12, 704 of
       9 x 13)
     - two tap banks (2,112 bits), sample history (360 bits)
     - 42,076 flops, of which 37,632 are the pipeline of the 16 slices
   * - ``osd_cpr``
     - 16 test phases for each of 16 symbol positions and polarizations,
       fourth power for Viterbi-Viterbi, 96 complex tracker products, 16
       complex derotation products
     - test-phase constants by shifts and adds since the run (480 constant
       products in the run), 96 squares (11 x 11 and 8 x 8),
       288 tracker products in three-product form (12 x 17, 16 x 13), 64 of
       12 x 12 (derotation in four-product form), 16 of 12 x 12 (output),
       68 gradient products (12 x 14, 13 x 13)
     - window line of the phase search, slip delay line of 32 + K P
       symbols
     - 107,408 flops in the run, before the delay line was added
   * - ``osd_demap``
     - LLR scale products and symbol energies of 16 symbol positions
     - 96 (64 of 14 x 9, 32 of 12 x 12)
     - accumulators and counters
     - 7,870 flops, no RAM
   * - ``osd_upd``
     - 176 complex products per update (16 NTAPS), 44 complex rotation
       products of apply-frequency, error products
     - 528 of 16 x 11 and 10 x 17 (three-product form), 132 rotation
       products (16 x 16, 17 x 16), 24 error and step products of 16 x 16,
       88 squares of 12 x 12 for the tap energy, none with a constant operand
       since the tap offsets became shifted adds (11 in the run)
     - master taps of four contexts (8,448 bits), window RAM of 64 words of
       880 bits (56,320 bits)
     - 66,912 flops and 114,688 macro bits in 14 register files of 128 words
       in the run, 14 register files of 64 words (57,344 bits) since
   * - ``osd_acq``
     - fourth power of P samples, 256-point FFT at P samples per cycle,
       periodogram power, header correlation by counts (no products)
     - 99 in the 33 FFT complex products since the run (three-product
       form, 66 of 16 x 16, 33 of 17 x 16), 48 for the fourth power (24 of 12 x 12, 24 of 16 x 16), 16
       periodogram squares, 2 threshold products, 84 in the singularity
       check (64 of 7 x 7), and 4 constant products removed since the run
     - periodogram of 256 bins, 32 words of 248 bits (7,936 bits)
     - 49,857 flops, 8,832 macro bits in 6 register files, 2,820 bits of
       flop arrays
   * - ``osd_ctx``
     - none
     - none
     - lock state of four contexts, slot table
     - 1,142 flops
   * - ``osd_regs``
     - none
     - none
     - registers and shadow registers
     - 1,674 flops

The window RAM of ``osd_upd`` is now 64 words deep (four banks of 16
entries, the served and the captured slot sharing one) and is built from 14
register files of 64 words by 64 bits, so 1,024 of its 57,344 macro bits
are unused, against 44,288 of 114,688 with the former depth of 80. The periodogram RAM of ``osd_acq`` is six register files of
32 words by 46 bits (8,832 bits for 7,936). The ROMs that Yosys finds in the
sine and cosine tables and in the demapper's logarithm tables are constant
tables mapped to logic and are not counted as RAM.

Logic that the specification does not need is listed below. Each item is
for the owner of the unit to decide.

.. list-table:: Logic beyond the specification
   :header-rows: 1

   * - Unit
     - Logic
     - Size
   * - ``osd_cpr``
     - The derotation and output products use the four-product form of a
       complex product, where the rest of the design uses three.
     - 80 products of 12 x 12 per lane, 20 of them avoidable
   * - ``osd_tr``
     - The NCO holds 32 copies of the 256-entry sine table as logic, two
       lookups per sample.
     - part of ``osd_tr_nco`` (141,885 cells per lane)

The test-phase constants of ``osd_cpr``, the derotator of ``osd_tr``, the
window RAM depth of ``osd_upd``, the constant tap-offset products of
``osd_upd`` and the FFT products of ``osd_acq`` were listed here before and have been changed. The phase search
metric alone went from 17,949 cells (2,302 um2, 1,468 flops, +1,358.7 ps)
to 12,952 cells (1,817 um2, 1,484 flops, +1,407.8 ps), about 7,770 um2 less
per lane (``make synth-unit UNIT=osd_cpr_metric``).

6 Full build
============

``make synth`` runs every unit of section 4, synthesizes the glue of
``osd_top`` and ``osd_lane`` with the units as black boxes, and times the
top with the timing model of every unit. It was run on the tree of
``11c53ce`` with ``osd_upd`` synthesized again from that tree (1,407,718
cells, 168,615 um2, 66,912 flops, +88.1 ps between registers, Yosys 69 min
20 s at 1,704 MB, OpenSTA 5 min 16 s at 5,236 MB with a 14 GB limit), with
the constraints of that tree (ports against ``clk``, section 2 before the
virtual clock). The glue has the figures below.

.. list-table:: Glue of osd_top at the default size
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - Cells of the glue, the 19 unit instances left out
     - 37 (two flops of the reset synchronizer)
     - ``make synth``, glue netlist
   * - Unit instances
     - four each of ``osd_tr``, ``osd_mimo``, ``osd_cpr`` and
       ``osd_demap``, one each of the shared units
     - ``make synth``, glue netlist
   * - Yosys run time, peak memory
     - 0 min 8 s, 369 MB
     - ``make synth``, glue netlist

The top as a whole has the timing below (``make synth``, ``osd_top``).

.. list-table:: Timing of osd_top from the unit models at WC, 2,500 ps
   :header-rows: 1

   * - Path group
     - Worst slack (ps)
     - Note
   * - between registers, across units
     - -203,078.8
     - one path, from the reset synchronizer into ``osd_regs``
   * - between registers, across units, the reset net left out
     - +333.3
     - ``osd_ctx`` to ``osd_upd`` (slot decision into the engine)
   * - registers to outputs
     - -203,493.1
     - 35 endpoints: ``prdata``, ``pslverr`` and ``pready``
   * - inputs to registers, inputs to outputs
     - +939.4
     - ``paddr`` to ``prdata`` through the read multiplexer

Every failing path starts at the output of the reset synchronizer. Before placement that net is one unbuffered flop output that
drives the reset pins of about 869,000 flops, so its slew is meaningless,
and layout builds a buffer tree for it. ``pready`` is the released reset
itself and the read path of ``osd_regs`` depends on it, so the APB outputs
hang on the global reset net. Since that run ``osd_regs`` has a
synchronizer of its own with a duplicated last stage, which takes them off
that net, but the top has not been timed again. Apart from the
reset net the top meets 2,500 ps with +333.3 ps. Hold is met at +4.1 ps
with ideal clocks.

The cells of the units add up as follows, each counted once per instance:
4 x 571,735 (``osd_tr``) + 4 x 1,132,622 (``osd_mimo``) + 4 x 1,207,101
(``osd_cpr``) + 4 x 123,613 (``osd_demap``) + 1 x 1,407,718 (``osd_upd``) +
1 x 782,058 (``osd_acq``) + 1 x 9,779 (``osd_ctx``) + 1 x 9,724
(``osd_regs``) and the glue = 14,349,580 cells and 1,792,131 um2 of
standard cells, with 868,987 flops, 123,520 bits in 20 register-file
macros and 95,936 bits in flop arrays. The four lanes are 84 % of the
cells, and ``osd_cpr`` is the largest unit of a lane.

7 Worst paths
=============

No path between registers fails in any unit. The worst path
of each unit is listed below, with its start and end named by the RTL
register (the mapped netlist names its flops after their input logic).

.. list-table:: Worst register-to-register setup path per unit
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Logic
     - Slack (ps)
   * - ``osd_tr``
     - ``u_interp.frac_e_q`` (fractional delay of a sample)
     - interpolator output beat
     - last Horner step of the Farrow interpolator, 15 x 9 multiply and add
     - +906.1
   * - ``osd_mimo``
     - ``stage_tag[0].bank``
     - ``u_slice.prod_by_im`` (slice ``g_out[1].g_sym[0]``)
     - bank select of the 2 x 44 taps, tap pre-add, 9 x 13 multiply
     - +349.2
   * - ``osd_cpr``
     - tracker tap ``jtap_re``
     - ``g_track[k].u_track.prod_c_q``
     - tap pre-add of the three-product form and its 16 x 13 multiply
     - +321.4
   * - ``osd_demap``
     - ``u_gain.gain_next`` (output gain)
     - ``u_sym.gain_term`` of every symbol slice
     - gain update and the 16QAM level product of each slice
     - +857.1
   * - ``osd_acq``
     - ``u_hdr.best_q`` (header search best count)
     - ``u_hdr.row_q``
     - comparison of the best count and the row-shift decision
     - +784.4
   * - ``osd_upd``
     - ``post_ctx_q`` (post-slot context)
     - ``g_rot[k].u_rot.im_q`` (tap rotation)
     - context select of the master taps, 16 x 16 rotation product and its sum
     - +88.1
   * - ``osd_ctx``
     - ``u_sched`` slot decision
     - ``g_fsm[0].u_fsm`` state
     - slot grant into the lock state machine
     - +1,415.1
   * - ``osd_regs``
     - APB access register
     - global register word
     - address decode and write enable
     - +1,953.2

The paths through unit ports are timed in the run of the top (section 6).
In the runs of the units alone, where every port carries the block's port
delays, none of them fails.

Hold is negative (about -19 ps) on paths from input ports straight into
flops, because the minimum input delay (50 ps) is below the clock
uncertainty plus the flop hold time. These paths are repaired by the layout
flow.

8 Layout split
==============

The cell counts per instance below decide the split for ``make pnr``, whose
limit is about 40,000 cells per run. They are the counts of section 4 and of
the merged modules inside each unit, from the same runs.

.. list-table:: Cells per instance for the layout split
   :header-rows: 1

   * - Unit
     - Instances
     - Cells per instance
     - Largest modules inside, cells each (instances)
   * - ``osd_tr``
     - 4
     - 571,735
     - ``osd_tr_interp`` 192,764 (x1), ``osd_tr_ted`` 150,456 (x1),
       ``osd_tr_nco`` 141,885 (x1), ``osd_tr_buf`` 33,346 (x1)
   * - ``osd_mimo``
     - 4
     - 1,132,622
     - ``osd_mimo_slice`` 69,023 (x16)
   * - ``osd_cpr``
     - 4
     - 1,207,101
     - ``osd_cpr_window`` 367,888 (x1), ``osd_cpr_phase`` 153,045 (x1),
       ``osd_cpr_track`` 40,921 (x8), ``osd_cpr_metric`` 15,892 (x16)
   * - ``osd_demap``
     - 4
     - 123,613
     - ``osd_demap_sym`` 6,572 (x16), ``osd_demap_gain`` 4,134 (x1),
       ``osd_demap_acc`` 2,099 (x1)
   * - ``osd_upd``
     - 1
     - 1,407,718
     - ``osd_upd_lane`` 97,425 (x4), ``osd_upd_out`` 89,562 (x4),
       ``osd_upd_post`` 84,239 (x1), ``osd_upd_cap`` 62,363 (x1)
   * - ``osd_acq``
     - 1
     - 782,058
     - ``osd_acq_foe`` 40,090 (x1), ``osd_acq_sing`` 15,432 (x4),
       ``osd_acq_fft`` 15,102 (x1), ``osd_acq_hdr`` 10,633 (x4)
   * - ``osd_ctx``
     - 1
     - 9,779
     - ``osd_ctx_fsm_0`` 2,185 (x1), ``osd_ctx_fsm_3`` 2,136 (x1), ``osd_ctx_fsm_2`` 2,126 (x1)
   * - ``osd_regs``
     - 1
     - 9,724
     - none

Only ``osd_ctx`` and ``osd_regs`` fit one layout run together at the default
size. ``osd_demap`` at about 124,000 cells is above the limit, but its symbol
slice (6,572 cells) and its accumulator are small pieces. The MIMO slice
alone is 69,023 cells, so ``osd_mimo`` goes to layout at the reduced size
(one subcarrier, P = 2, 7 taps) or as its top module with one slice. Every
unit of a lane is above the limit at the default size, and so are
``osd_upd`` and ``osd_acq``.

9 Layout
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

9.1 Flow settings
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

9.2 Register files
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

9.3 Results
-----------

Each piece was laid out alone with ``make pnr-piece PNR_PIECE=<piece>`` on
two or three cores under a limit on virtual memory (``PNR_MEMORY``, 14 GB
by default), with the constraints of section 2, and read with
``scripts/pnr_report.py``. ``osd_ctx`` and ``osd_regs`` were laid out from
RTL that this revision leaves unchanged, and ``osd_demap`` from the RTL of
this revision. Cells are the placed standard cells without fill and tap
cells, area is their area in square micrometres, and a net counts as
routed when it has wires. Slack is the worst over every endpoint after
extraction, in picoseconds. Run time is the sum of the flow's steps and
memory the peak of any one step. The results are listed below.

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
     - 4,414
     - 499
     - 4,994 of 4,994
     - 0
     - +916.4
     - +55.9
     - +1,208.3
     - +7.5
     - 11.1 min, 1,899 MB
   * - ``osd_demap``
     - 42,768
     - 5,229
     - 43,649 of 43,649
     - 0
     - +11.4
     - +69.4
     - +1,057.2
     - +1.8
     - 47.2 min, 11,730 MB
   * - ``osd_regs``
     - 5,221
     - 638
     - 6,035 of 6,035
     - 0
     - +677.3
     - +74.1
     - +1,074.3
     - +6.4
     - 12.1 min, 2,622 MB

The three pieces meet every goal. ``osd_demap`` needed the limit of 14 GB
on three cores and peaked at 11.7 GB in detailed routing. Hold buffers are
a large share of the cells: 1,407 in ``osd_ctx``, 1,213 in ``osd_regs``
(3,611 cells after synthesis) and 6,377 in ``osd_demap``. Under the former
port constraints the same pieces took 1,119, 1,039 and 5,884
(``osd_demap`` of an earlier revision), so the virtual clock did not lower
the count. The rise was not analysed.

9.4 Pieces not laid out
-----------------------

The other pieces have no layout result yet, as listed below.

.. list-table:: Pieces without a result
   :header-rows: 1

   * - Piece
     - State
   * - ``osd_tr_interp``
     - ended in detailed routing, out of the run's 7 GB limit at 10 % of
       the first routing iteration (5.5 GB resident), after clock tree
       synthesis had inserted 8,206 hold buffers. The piece has 61,177
       cells after synthesis (7,422 square micrometres), above the 40,000
       cells of one run.
   * - ``osd_mimo_slice``
     - not run. It has 44,555 cells after synthesis at the layout size
       (section 4.4), above the 40,000 cells that one run takes, and
       detailed routing already needs 4.3 GB for the 4,000 cells of
       ``osd_ctx``.
   * - rest of ``osd_mimo``, ``osd_tr``, ``osd_upd``, ``osd_acq``,
       ``osd_cpr``
     - not run. No wrapper exists for them yet, and the register files
       of ``osd_upd`` and ``osd_acq`` have not been placed in a layout.

9.5 Gate-level check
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
     - passed, every output unknown before reset

``make gl-netlist`` maps ``osd_top`` at the layout size in one Yosys job,
keeping every module, with the steps of section 3 except that ABC uses the
one-pass script. It writes ``generic.v`` (generic gates and flops, just
before cell mapping) and ``netlist.v`` (ASAP7 cells and register files).
``make gl-smoke`` runs the ``smoke`` test on the netlist in Verilator, with
``tb_osd`` in its netlist mode (no probes into the RTL, the chained model
stepped from the ports). ``make gl-reset`` runs ``dv/gl/tb_gl_osd_top.v`` in
Icarus with every flop unknown, the inputs idle and reset held for three
cycles, and fails unless the valids, both TLAST outputs, PREADY, PSLVERR and
``irq`` are known in reset and in each of the 32 cycles after it, and a read
then completes with known PRDATA. ``GL_MODE=generic`` runs either test on
``generic.v``. The results are listed below.

.. list-table:: Gate-level runs of osd_top at the layout size
   :header-rows: 1

   * - Make target
     - Result
   * - ``make gl-netlist``
     - ``generic.v`` written after 17.5 min at 3.39 GB peak, with 95,335
       flops and about 1.16 million gates. Cell mapping had mapped 11 of 61
       modules after 26 min and was stopped to free memory, so there is no
       mapped netlist.
   * - ``make gl-smoke GL_MODE=generic``
     - not run to the end in two attempts. Verilator was killed by the
       out-of-memory killer at 5.1 GB after 5.5 min on a machine shared
       with other builds, and on the generic netlist of this revision
       (written in 21 min at 3.9 GB) its front end had reached 12.6 GB
       after 8 min and was stopped so that a layout run could finish.
   * - ``make gl-reset GL_MODE=generic``
     - not run to the end. The Icarus compile was killed by the
       out-of-memory killer at 9.5 GB after about 31 min.

The ASAP7 cell models, the flops with asynchronous reset included, compile
and simulate in Verilator 5.052 on a small netlist, so only the size of the
flat design stands in the way.
