Memories and synthesis
======================

Every array that is read one entry at a time sits behind one of two RAM wrappers, ``gv_ram_1r1w``
(one read port and one write port) and ``gv_ram_1rw`` (one port). Fields that are compared in
parallel, such as the CAM of the miss slots, stay in flops in their own unit and do not use the
wrappers. In simulation and lint without ``GV_ASAP7_MACROS`` both wrappers are plain flop arrays.
With ``GV_ASAP7_MACROS`` defined, which synthesis always does, an array of 32 entries or more is
built from the ASAP7 platform's memory macros. So is any array over 4,096 bits, because the flow
refuses a larger memory that is not mapped to a macro. Smaller arrays stay in flops.

RAM wrappers
------------

Both wrappers behave the same way in every form. A read takes one cycle, ``o_rdata`` holds its word
until the next read (or the next access of ``gv_ram_1rw``), and a read of the address written in
the same cycle returns the old word. Nothing is reset, so a user must not read an entry before it
has written it.

A wrapper picks one macro shape and tiles the array with it in rows and columns. Rows split the
address (the row of a read is registered and selects the output in the next cycle) and columns split
the word. The shape is the one with the least total area, counted in whole square microns, then the
one with the fewest tiles. Rounding to whole square microns matters: the 256-deep one-port macros
have the same area per bit to within a thousandth of a square micron, so the tile count decides
between them. For example, a 1,024 x 20 ``gv_ram_1r1w`` takes eight 128x64 register files
(2,200 um²), because 32 tiles of 32x46 would take 2,624 um².

.. list-table:: Macro shapes
   :header-rows: 1
   :widths: 20 30 25 25

   * - Wrapper
     - Macro
     - Depth x width
     - Area (um²)
   * - ``gv_ram_1r1w``
     - ``fakeregfile_32x46``
     - 32 x 46
     - 82
   * - ``gv_ram_1r1w``
     - ``fakeregfile_64x64``
     - 64 x 64
     - 229
   * - ``gv_ram_1r1w``
     - ``fakeregfile_128x64``
     - 128 x 64
     - 275
   * - ``gv_ram_1rw``
     - ``fakeram_32x46``
     - 32 x 46
     - 62
   * - ``gv_ram_1rw``
     - ``fakeram_64x20``, ``fakeram7_64x21``, ``fakeram_64x22``, ``fakeram7_64x25``,
       ``fakeram7_64x28``
     - 64 x 20 to 64 x 28
     - 54 to 75
   * - ``gv_ram_1rw``
     - ``fakeram7_128x64``
     - 128 x 64
     - 344
   * - ``gv_ram_1rw``
     - ``fakeram7_256x32``, ``fakeram7_256x34``, ``fakeram_256x64``, ``fakeram_256x128``,
       ``fakeram7_256x256``
     - 256 x 32 to 256 x 256
     - 344 to 2,752
   * - ``gv_ram_1rw``
     - ``fakeram_512x8``
     - 512 x 8
     - 172
   * - ``gv_ram_1rw``
     - ``fakeram7_2048x39``
     - 2,048 x 39
     - 3,354

The platform also has ``fakeram7_64x256``, which we leave out because it is never the least area:
64 x 256 bits cost 1,517 um² in that macro and 734 um² in thirteen 64x21 tiles. The macros have no
Verilog of their own in the platform, so ``rtl/macros`` holds one simulation model per macro, built
on ``gv_macro_1rw_model`` and ``gv_macro_1r1w_model``. Synthesis reads the macros' Liberty views
instead, and treats them as black boxes.

The unit tests in ``dv/unit/gv_ram_1r1w`` and ``dv/unit/gv_ram_1rw`` build one wrapper per shape
side by side with ``GV_ASAP7_MACROS`` defined, plus one that stays in flops and one that is too wide
for flops. They check the shape, rows and columns each wrapper chose against a Python version of the
rule above, and every read against a dictionary, with reads and writes of one address in the same
cycle. ``dv/unit/gv_fifo`` runs the FIFO in its flop form and in its RAM form over flops and over
macros.

FIFOs
-----

``gv_fifo`` keeps its entries in flops below 32 entries and up to 4,096 bits, and reads the head
entry combinationally. A larger FIFO keeps its entries in a ``gv_ram_1r1w`` and prefetches up to two
words into a flop buffer, so ``o_rdata`` still comes from flops and one push and one pop are taken
every cycle. Its flops are the two-word buffer and the pointers and counts, so the flop count grows
with the logarithm of the depth and not with the depth.

Running synthesis
-----------------

``make synth`` runs the ORFS synthesis of the large build (``SYNTH_BUILD=small`` for the other) in
``SYNTH_DIR``, and then the timing step below. The configuration is ``syn/config.mk`` and the
constraints are ``syn/constraints.sdc``. Yosys reads the RTL through slang and runs its generic
synthesis without ABC (``-noabc``), so adders and comparators become ripple chains of MAJ cells, and
ABC then maps the netlist to ASAP7 cells. The module hierarchy is kept, so that cells and slack can
be told apart by unit (``SYNTH_HIERARCHICAL=0`` flattens). One module can be synthesized alone with
``SYNTH_TOP``. It gets its default parameters, which are those of the large build, unless
``SYNTH_PARAMS`` gives others, and its ports get the same input and output delays as the block.

.. list-table:: Targets
   :header-rows: 1
   :widths: 45 55

   * - Command
     - Result
   * - ``make synth SYNTH_DIR=/tmp/gv-synth``
     - Synthesis of the large build, then its timing and the unit table
   * - ``make synth SYNTH_TOP=gv_order_queue``
     - One module alone, with the large build's parameters
   * - ``make synth SYNTH_TOP=gv_fifo SYNTH_PARAMS="WIDTH 40 DEPTH 64"``
     - One module alone, with other parameters
   * - ``make synth-timing SYNTH_DIR=/tmp/gv-synth``
     - The timing step and the table again, on the synthesis already in ``SYNTH_DIR``

Use a separate ``SYNTH_DIR`` for each module and parameter set, because a run overwrites the last
one of the same module.

Timing after synthesis
----------------------

The timing step (``syn/synth_timing.tcl``, run by the ORFS ``run`` target) reads ``1_synth.odb`` and
``1_synth.sdc`` with the slow-corner Liberty files only, which are the RVT SS standard cells and the
macros. It buffers high-fanout nets and fixes slew and capacitance with ``repair_design
-pre_placement``, and then times every endpoint at 600 MHz (1,667 ps). The plain ``repair_design``
would insert no buffers here, because every cell still sits at the origin. On the large build the
step takes about 11 minutes. Inputs arrive and outputs are required at 30% of the
period. The reset port is not timed, because the synchronous reset is not buffered until placement.
There is no placement, and the ASAP7 Liberty files have no wire-load model, so nets carry only their
pin loads. The numbers are therefore optimistic, and a path needs margin to survive placement.

``syn/synth_report.py`` then prints the standard cells without macros (and how many of them are
flops), the macro count, the worst slack, the total negative slack and the number of violating
endpoints, followed by one row per unit and the 20 worst endpoints. A unit is an instance directly
below the top, as the netlist names it. A unit with no timed endpoint of its own, such as a purely
combinational one, shows no slack. The step fails when a report, a section of it or a line in it is
missing or cannot be read, when the unit cells do not add up to the stat report's total, or when the
unit violations do not add up to the timer's count. The reports it writes are in
``SYNTH_DIR/reports/asap7/<design>/base``.

.. list-table:: Reports of the timing step
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``synth_timing.txt``
     - Summary and unit table, read by ``synth_report.py``
   * - ``synth_paths.txt``
     - The 20 worst endpoints with their slack
   * - ``synth_worst_path.txt``
     - The worst path in full, with fanout, load and slew at every stage

Results
-------

The last full run is a hierarchical ``make synth`` of the large build on the final design of this
round (the CE-mark exemption, the registered order counts, the light slot's issue window, the
paused-class walk, the sweeper's lateness timing and the register and command changes). It has
284,484 standard cells without macros (30,154 of them flops), 592 macros, and ``repair_design``
added 48,324 buffers. The worst slack is -947 ps, with 5,677 violating endpoints and a
total negative slack of -2.7 us. Both figures miss their targets. Before the redesign of an
earlier round the same flow gave 347,117 cells and -1,784 ps with 15,980 violating endpoints, after
its two rounds 280,814 cells and -1,194 ps with 8,808, then 273,060 cells and -1,341 ps with 5,526,
and the previous round's final run 274,704 cells and -1,373 ps with 5,799. The worst path now runs
from lane T's issue views through the hazard unit's check of the cut queue heads, the cut path, the
bank grant and lane T's issue to the read enable of the main slot's tag copy. The table lists the
units of the last run by size. Cells are counted before ``repair_design``, and a unit name with a
dot is a unit whose parent was flattened into the top. The table is refreshed after every full
run. The small build, synthesized from the same design with ``make synth SYNTH_BUILD=small``, has
266,566 cells and a worst slack of -928 ps with 4,881 violating endpoints, almost all of them in the
context cache (254,235 cells, -1,389 ps and 4,548 in the run before this round). In this run the
flow kept the context cache and the wheel as single units and
flattened their parts into them, so the table has no rows for the miss unit, the lanes or the slot
lists. Their figures alone come from ``make synth SYNTH_TOP=<module>``.

.. list-table:: Large build per unit, slow corner, 1,667 ps
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Cells
     - Worst slack (ps)
     - Violating endpoints
   * - ``u_ctx_cache``
     - 192,663
     - -947
     - 5,310
   * - ``u_wheel``
     - 61,253
     - -90
     - 20
   * - ``u_regs``
     - 12,465
     - -676
     - 2
   * - ``u_tc_arb``
     - 9,753
     - -236
     - 216
   * - ``u_tombstones``
     - 2,843
     - 131
     - 0
   * - ``(top)``
     - 1,643
     - -211
     - 127
   * - ``u_cmd``
     - 1,548
     - 181
     - 0
   * - ``u_sweeper``
     - 1,483
     - -659
     - 2
   * - ``u_timer_recip``
     - 831
     - 738
     - 0

The wrappers and the FIFO were also synthesized alone, at sizes the units use, to check the macro
choice and the flop count. All of them meet 1,667 ps with at least 740 ps to spare, and the flop
count of the FIFO grows only with its pointers.

.. list-table:: Wrappers and FIFO alone
   :header-rows: 1
   :widths: 34 18 16 16 16

   * - Module and size
     - Macros
     - Cells
     - Flops
     - Worst slack (ps)
   * - ``gv_fifo`` 40 x 16
     - none
     - 3,501
     - 657
     - 741
   * - ``gv_fifo`` 40 x 64
     - 2 x 32x46
     - 772
     - 111
     - 758
   * - ``gv_fifo`` 40 x 512
     - 4 x 128x64
     - 1,093
     - 124
     - 770
   * - ``gv_ram_1r1w`` 46 x 32
     - 1 x 32x46
     - 1
     - 0
     - 949
   * - ``gv_ram_1r1w`` 20 x 1,024
     - 8 x 128x64
     - 296
     - 3
     - 851
   * - ``gv_ram_1rw`` 64 x 512
     - 2 x 256x64
     - 147
     - 1
     - 887
   * - ``gv_ram_1rw`` 39 x 4,096
     - 2 x 2048x39
     - 92
     - 1
     - 893

The units changed in this round were synthesized alone before and after their change with
``make synth SYNTH_TOP=<module>`` and the large build's parameters. Their inputs arrive at the
default input delay, so a path that in the full chip starts late in another unit shows here only as
far as it lies inside the unit. Runs of the same logic move by up to a few hundred cells and about
40 ps.

.. list-table:: Changed units alone, slow corner, 1,667 ps
   :header-rows: 1
   :widths: 28 24 24 24

   * - Module
     - Before: cells, slack (ps), violating
     - After: cells, slack (ps), violating
     - Change
   * - ``gv_ctx_cache``
     - 187,107, -1,431, 5,554
     - 181,044, -1,121, 5,536
     - Lane T checks against the inputs removed, order counts registered (before the light window)
   * - ``gv_lane_t_light``
     - 10,993, -7, 1
     - 12,881, -27, 6
     - Four-entry doorbell issue window
   * - ``gv_bank_sched``
     - 3,486, 25, 0
     - 3,497, 14, 0
     - Light slot first after one refused cycle
   * - ``gv_ready_lists``
     - 14,621, 199, 0
     - 16,677, 160, 0
     - Paused-class walk
   * - ``gv_wheel``
     - 59,215, 86, 0
     - 61,682, 13, 0
     - Pause input and expiry hold for the walk
   * - ``gv_tc_arb``
     - 9,936, -123, 180
     - 9,860, -70, 67
     - Head allowance added last
   * - ``gv_sweeper``
     - 839, 524, 0
     - 1,490, 395, 0
     - Lateness per visit, ready into two flops
   * - ``gv_cmd``
     - 1,458, 645, 0
     - 1,515, 645, 0
     - Lane F's ready into one flop
   * - ``gv_regs``
     - 13,027, 283, 0
     - 12,926, 283, 0
     - Counter strobes per source, rule multiplexer
