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
step takes about 11 minutes. Inputs arrive and outputs are required at 30% of the period, and the
minimum input and output delays are 20 ps, which only hold checks use. The SDC has no timing
exception, so ``i_rst_n`` is timed like every other input. It reaches only two flops, the pin flop
and the port gate of ``gv_reset_tree``, and the high-fanout reset nets start at the unit copies,
which the repair step buffers like any other net. A unit's reset pins are among its endpoints in the
unit table, and the copies and the gate are counted in the top's row.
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

The last full run is a hierarchical ``make synth`` of the large build on the present design, after
the timing work for the unit-by-unit layout: the registered present flags of the ready lists, the
node pool's parallel quota compares, the arrays' compares against the landed write in the output
cycle, the main slot's registered configuration and carry-save products, and the glue of the top
and most of the cache's glue moved into units. It has 241,368 standard cells without macros
(27,918 of them flops) and 819 macros. The worst slack is -713 ps, with 4,265 violating endpoints
and a total negative slack of -2.0 us. Both figures miss their targets, and the worst slack is no
better than before. Every unit outside the context cache now meets the clock with at least 100 ps
to spare: the ready lists have 156 ps and the arbiter 182 ps, against -70 ps and -20 ps before, with
the arbiter's logic unchanged. In this run the flow kept ``gv_ctx_cache`` whole, so its parts share
one row (189,682 cells, -713 ps, every violating endpoint). The worst path starts at the main slot's
issue window, runs through the hazard checks, the picks and the bank scheduler's grant, and ends in
the cut queue's backlog. The lane T issue loop behind it was not changed. Two runs in between, with
a different arbiter pick that was taken out again (see below), gave -682 ps and -700 ps on the same
cache logic. The small build was not synthesized again after these changes.

The run before these changes had 233,873 cells, a worst slack of -695 ps and 3,708 violating
endpoints (the small build 220,982 cells, -695 ps and 3,305). Its worst path ran from the light
slot's issue window through the hazard checks, the light slot's pick and the bank scheduler into the
main slot's issue window, and paths into the cut queue and the arrays' NP copy 2 read selects
followed within 50 ps. Runs of unchanged logic moved by up to about 100 ps when other units changed,
so differences of that size between runs are not traced to a cause here.

The table lists the units of that earlier run by size. Cells are counted before ``repair_design``, and a unit
name with a dot is a unit whose parent was flattened into the top. The logic of ``gv_ctx_cache``
outside its parts, the wheel's own logic, the reset tree, the intake, the CNP queue, the timebase and
the glue fall into the top's row. ``u_ctx_cache.u_miss`` holds the miss unit's table and read side,
the write-back and the ordering queue, ``u_ctx_cache.u_main.u_lane_t`` the byte step, and
``u_ctx_cache.u_cut_path`` the cut queue.

.. list-table:: Large build per unit, slow corner, 1,667 ps
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Cells
     - Worst slack (ps)
     - Violating endpoints
   * - ``u_ctx_cache.u_miss``
     - 39,114
     - 11
     - 0
   * - ``u_ctx_cache.u_hazard``
     - 25,241
     - no endpoint
     - 0
   * - ``u_ctx_cache.u_cut_path``
     - 18,673
     - -691
     - 1,427
   * - ``u_ctx_cache.u_lane_light``
     - 14,035
     - -677
     - 481
   * - ``u_scheduler.u_wheel.u_levels``
     - 13,983
     - 236
     - 0
   * - ``u_ctx_cache.u_main.u_lane_t``
     - 13,189
     - -695
     - 584
   * - ``u_ctx_cache.u_arrays``
     - 12,786
     - -647
     - 1,188
   * - ``u_scheduler.u_wheel.u_ready``
     - 12,340
     - -70
     - 11
   * - ``u_ctx_cache.u_rp_cut.u_link``
     - 10,983
     - 25
     - 0
   * - ``u_ctx_cache.u_park``
     - 10,321
     - 298
     - 0
   * - ``u_ctx_cache.u_main.u_catchup``
     - 9,869
     - 80
     - 0
   * - ``u_ctx_cache.u_rp_cut.u_catchup``
     - 9,405
     - 21
     - 0
   * - ``u_regs``
     - 8,439
     - 150
     - 0
   * - ``u_ctx_cache.u_main.u_pacer``
     - 6,530
     - 173
     - 0
   * - ``u_scheduler.u_tc_arb``
     - 5,410
     - -20
     - 3
   * - ``(top)``
     - 3,603
     - 8
     - 0
   * - ``u_scheduler.u_wheel.u_pool``
     - 2,904
     - 249
     - 0
   * - ``u_ctx_cache.u_sched``
     - 2,893
     - -104
     - 9
   * - ``u_ctx_cache.u_lane_f``
     - 2,877
     - 393
     - 0
   * - ``u_tombstones``
     - 2,840
     - 113
     - 0
   * - ``u_ctx_cache.u_rp_cut.u_alpha``
     - 2,463
     - 210
     - 0
   * - ``u_ctx_cache.u_tags``
     - 2,054
     - 200
     - 0
   * - ``u_sweeper``
     - 1,485
     - 575
     - 0
   * - ``u_cmd``
     - 1,192
     - 801
     - 0
   * - ``u_ctx_cache.u_dispatch.u_order``
     - 692
     - -322
     - 5
   * - ``u_scheduler.u_wheel.u_allowance_copy``
     - 550
     - 461
     - 0

The register file, the sweeper and the intake no longer fail in the full chip. Before the dispatch
stage, lane T's counter strobes and visit ready reached them about 2.2 ns into the cycle, and the
readies are now registered credits.

Since that run the glue of the top sits in three modules (see :doc:`architecture`), with the same
logic. ``gv_cfg_apply`` holds the timer reciprocal and ``gv_cnt_sources`` only wires and constants.
Both stay far below the 1,000 gate equivalents (``SYNTH_MINIMUM_KEEP_SIZE`` of the platform) above
which the flow keeps a module, so they are flattened into the top's row as the reciprocal was.
``gv_scheduler`` holds the wheel and the arbiter and has no logic of its own, so the flow flattens
it as well, and the rows of its parts carry its name in front (``u_scheduler.u_tc_arb`` and
``u_scheduler.u_wheel.u_levels``). Alone, the two
modules with logic give the figures below. The 658 buffers of ``gv_cfg_apply`` carry the configuration from its input ports to
its output ports and disappear in the block.

.. list-table:: New modules of the top alone, slow corner, 1,667 ps
   :header-rows: 1
   :widths: 20 16 16 16 32

   * - Module
     - Cells
     - Flops
     - Worst slack (ps)
     - Violating endpoints
   * - ``gv_cfg_apply``
     - 1,178
     - 78
     - 432
     - 0
   * - ``gv_scheduler``
     - 40,741 and 576 macros
     - 3,670
     - -70
     - 32 (13 in the ready lists, 19 at output ports, among them ``o_tomb_clr_qpn``)

The paths that miss in ``gv_scheduler`` alone were in the block before, where the wheel and the
arbiter met in the top, and the move changed none of their logic. The worst one starts at
``walk_tc_r`` in the ready lists, whose fanout alone takes about 550 ps of buffers, and runs through
a head flag into the arbiter's choice and back into ``buffer_count_r`` of the ready lists. In the
full run before the RAM wrappers' change ``u_wheel.u_ready`` had 43 ps of slack. Since then it has
missed by 188 ps and then by 70 ps, and ``u_scheduler.u_tc_arb`` by 136 ps and then by 20 ps, with
no change to their logic. These paths were not traced. The clear QPN to the tombstones misses only against
the output delay of the alone run. In the block it ends in ``u_tombstones``.

The scheduler's units and the periphery are laid out one by one, so each of them must meet the port
budget alone. The table gives them alone and flat (``make synth SYNTH_TOP=<module>
SYNTH_HIERARCHICAL=0``) on the design as it is now, with the parameters of the block where they
differ from the defaults. In this work the ready lists came to present their victims from a
one-hot register, the node pool to compare every class with its quota in parallel, and ``gv_top`` to hold no logic of its own. These
changes have been through the full ``make synth`` above. Before them ``gv_wheel`` alone had 52 ps
(on ``o_alloc_ok``). The wheel's figure below was taken with a registered
copy of the quotas in the node pool, which was then removed so that a ``NODE_QUOTA`` write takes
effect from the next cycle as specified, and the wheel was not synthesized alone again. The ready
lists' dead flags also gained a qualifying term after these runs. ``gv_tc_arb`` is as it was before
this work: a pick from a flop-only class order (165 ps alone) was tried and taken out again,
because in the gate-level simulation of its netlist the grant valid went X in mid-traffic.

.. list-table:: Scheduler and periphery alone and flat, slow corner, 1,667 ps
   :header-rows: 1
   :widths: 22 14 14 50

   * - Module
     - Cells
     - Worst slack (ps)
     - Worst endpoint
   * - ``gv_wheel``
     - 28,927 and 576 macros
     - 158
     - Read address of the ready lists' link RAM, from the refill choice
   * - ``gv_tc_arb``
     - 5,530
     - 30
     - ``o_grant_tc``
   * - ``gv_regs``
     - 8,488 and 1 macro
     - 205
     - ``product_r`` of the sweep rule
   * - ``gv_tombstones``
     - 2,839
     - 307
     - ``o_check_hit``
   * - ``gv_sweeper``
     - 1,490
     - 395
     - ``interval_last_r``
   * - ``gv_rx_intake``
     - 303
     - 351
     - ``o_cpl_drop``
   * - ``gv_cmd``
     - 1,206
     - 491
     - ``o_fev``
   * - ``gv_cfg_apply``
     - 1,198
     - 453
     - ``rem_r`` of the reciprocal
   * - ``gv_cnt_sources``
     - 111
     - 645
     - Output strobes
   * - ``gv_reset_tree`` (``COPIES 10 GATED 13``)
     - 27
     - 644
     - Port gate outputs
   * - ``gv_np``
     - 500 and 2 macros
     - 789
     - Prefetch buffer of the queue
   * - ``gv_timebase``
     - 543
     - 812
     - ``o_stamp``

``gv_regs`` was run with the defaults it had then, and not with the counter mask of the block,
which the flow's parameter passing does not take as a 110-bit number. Its defaults are now the
block's counter sources (``CNT_SOURCES`` and ``CNT_USED_BITS`` in ``gv_pkg``), so the layout runs
it as it is built.

.. list-table:: Parts of the large build against their shares of the cell budget, earlier run
   :header-rows: 1
   :widths: 30 14 14 42

   * - Part
     - Share
     - Cells
     - Source
   * - Cache control
     - 45,000
     - about 141,300
     - The ``u_ctx_cache`` rows of the full run (181,125) and the cache's logic outside its parts
       (about 1,100), less the arithmetic inside it
   * - Arithmetic
     - 28,000
     - about 41,000
     - The ``u_ctx_cache.u_rp_cut`` rows 22,851 (with the chain link), ``u_ctx_cache.u_main.u_catchup``
       9,869 and ``u_ctx_cache.u_main.u_pacer`` 6,530 of the full run, and the byte step alone (1,714)
   * - Scheduler
     - 22,000
     - about 33,700
     - The wheel's parts in the full run (29,777), the wheel's own logic alone (1,127) and
       ``u_tombstones`` (2,840)
   * - Arbiter
     - 6,000
     - 5,410
     - ``u_scheduler.u_tc_arb`` of the full run
   * - Periphery
     - 14,000
     - about 12,500
     - ``u_regs``, ``u_cmd``, ``u_sweeper`` and the top's row of the full run, less the cache's and
       the wheel's own logic in that row. The intake, the CNP queue, the timebase and the glue
       modules count with the top's row
   * - Total
     - 120,000
     - 233,873
     - The full run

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

The units changed in the last two rebuilds were synthesized alone before and after their change with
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
   * - ``gv_tc_arb``
     - 5,530, 9, 0
     - 5,736, 30, 0
     - Rounds and earns over the backlogged unpaused classes, from a registered backlog vector, with
       the grant flag unchanged (``o_grant_pop`` at 202 ps). Before that (5,381, -129, 3, and
       9,860, -70, 67 at first) ``o_grant_tc`` came from the pick, and the grant was charged a cycle
       later from registers, with a shared correction adder and 20-bit deficits
   * - ``gv_pacer`` with ``gv_allowance``
     - 14,993, -48, 5
     - 6,403, 228, 0
     - 14-bit mantissas, a 64-entry seed table and one Newton step, radix-4 rows, registered ``GRANT_BYTES``
   * - ``gv_timer_recip``
     - 831, 389, 0
     - 456, 458, 0
     - Division loaded at reset, one step per cycle
   * - ``gv_catchup``
     - 9,746, 45, 0
     - 9,409, 83, 0
     - Radix-4 reciprocal rows over a static triple, cap lanes of 25 bits, the inner term carried
       less one so that no ceiling needs a sticky bit. 984 flops (964 before)
   * - ``gv_rp_cut`` (with its catch-up and alpha decay)
     - 15,025, 119, 0
     - 13,776, 33, 0
     - The stamp and ``alpha_cut`` no longer ride beside the catch-up, the cut multiply in radix-4
       rows over the alpha tables' triple. 1,375 flops (1,506 before). Its catch-up is 9,374 cells,
       the alpha tables 2,727 and the cut 1,675
   * - ``gv_alpha_decay``
     - 2,696, 472, 0
     - 2,718, 390, 0
     - Three times the result and the queried alpha registered for the cut
   * - ``gv_byte_step``
     - 1,790, 382, 0
     - 1,714, 239, 0
     - Three stages that carry only the changed fields
   * - ``gv_regs``
     - 12,926, 283, 0
     - 8,832, 84, 0
     - Counters in one 32-word macro with per-counter deltas, write rules as bounds in ``gv_reg_rules``
       (8,836 cells and 120 ps before the ``NP_INTERVAL`` bound, on the same sweep-rule path), the
       sweep rule a byte at a time, the error registers read from the miss unit's capture, and the
       read multiplexer in ``gv_reg_map`` (1,013 cells of the figure). With the earlier two-halves
       sweep rule it had 10,161 cells and 313 ps
   * - ``gv_reg_sweep_rule``
     - 1,934, 382, 0
     - 1,194, 155, 0
     - One 19 by 8 multiplier over the three bytes of the interval, in the same three cycles. The
       shift-and-add form (750 cells) was not kept, because its 21 wait states move every test's traffic
   * - ``gv_cmd``
     - 1,515, 645, 0
     - 1,198, 496, 0
     - Opcode, QPN and arguments read from the register file's copy, the read context not reset
   * - ``gv_rx_intake``
     - 746, 347, 0
     - 865, 324, 0
     - Buffer entries that never move, so lane F's late ready reaches four flops instead of 129
   * - ``gv_wheel`` (pool, ready lists, levels)
     - 31,815, 63, 0
     - 35,817, 161, 0
     - Level 1 in two halves with a cascade each, a third level-0 set, three chains per expiry record, a late stage that releases late nodes straight to the ready lists. Before that (61,682, 13, 0 at first) the wheel got slot stacks in RAM, a cursor that follows wheel time and a cascade with its own level-0 set
   * - ``gv_ctx_cache`` (with its lanes, miss unit and arithmetic)
     - 178,298, -1,104
     - 162,153, -957, 5,184
     - The dispatch stage (184,102 and -923 with it alone, the cut queue grown to 16 entries), then
       the smaller miss unit, ordering queue, arrays and bank scheduler below
   * - ``gv_ctx_miss`` (own logic, with ``gv_ctx_wb`` inside)
     - 23,326, 84, 0
     - 18,693, 73, 0
     - Split into ``gv_miss_table`` and ``gv_miss_read``, slot QPNs read from RAM copies, one
       free-slot pick
   * - ``gv_ctx_wb``
     - 13,075, -38, 8
     - 9,793, 91, 0
     - BID decoded to one-hot once, write enables from flops of the slots
   * - ``gv_order_queue``
     - 13,320, 338, 0
     - 8,600, 372, 0
     - Split into allocation, list flags, pick and two streams, a tail copy read with the head, a
       busy flag per list instead of a count
   * - ``gv_ctx_arrays``
     - 16,524, 681, 0
     - 10,938, 717, 0
     - Read rows of the RAM wrapper as registered one-hot selects, one read-after-write compare per
       bank
   * - ``gv_ctx_tags``
     - 3,053, 69, 0
     - 2,211, 135, 0
     - Set and tag of a lookup kept instead of its QPN, the hit way an OR of the matches
   * - ``gv_bank_sched``
     - 3,497, 14, 0
     - 2,523, -10, 1
     - Pending offsets kept decoded and looked up with the tables, which left it 10 ps short alone,
       from lane F's RP offset through the light slot's refusal to ``o_grant[2]``

The worst path of the large build starts at a view of the main slot's issue window and runs through
the hazard checks, the cut path's issue choice, the bank scheduler and the main slot's issue into
the read enables of the RP banks. Four units on it and on the park path into the miss unit were
changed, and none of them changes a handshake or a valid word at its ports. The key order
(``key_older`` in ``gv_cache_pkg``) is now a compare tree over the lower sequence bits, because the
subtract it replaces became a ripple chain of about 380 ps on the hazard checks.
``dv/formal/key_order`` proves the two equal for every pair of keys. Each unit was synthesized alone
before and after with ``make synth SYNTH_TOP=<module>``, ``gv_ctx_hazard`` with
``SYNTH_PARAMS="LIGHT_WINDOW 4"`` as in the cache.

.. list-table:: Units on the worst path alone, slow corner, 1,667 ps
   :header-rows: 1
   :widths: 22 22 22 34

   * - Module
     - Before: cells, slack (ps), violating
     - After: cells, slack (ps), violating
     - Change
   * - ``gv_ctx_hazard``
     - 32,523, -106, 12
     - 25,254, 98, 0
     - The key order as a compare tree, and one order bit for each pair of main and light views,
       since a completion or sweep never shares its key with a doorbell
   * - ``gv_bank_sched``
     - 2,523, -10, 1
     - 2,664, 18, 0
     - Booked writes looked up by offset alone, with the late bank, write flags and valid of a
       request selecting afterwards
   * - ``gv_ctx_arrays``
     - 11,612, 723, 0
     - 11,757, 729, 0
     - Each requester's set compared with a bank's landing word beside the read address
       multiplexer, not behind it
   * - ``gv_park_arb``
     - 8,606, -504, 1,841
     - 10,321, 188, 0
     - Every pair of park queue heads compared at once, each head's order check made with its own
       QPN and key, and the chosen head one-hot, besides the key order

Three periphery units take inputs that arrive late from the context cache. The table gives them
alone with those inputs at their arrival in the full run before these changes, set by a line added to the copy of
the SDC in the synthesis folder (``set_input_delay -max``) before ``make synth-timing``.

.. list-table:: Periphery units alone with late inputs from the cache, slow corner
   :header-rows: 1
   :widths: 22 28 25 25

   * - Module
     - Late inputs, arrival (ps)
     - Before: slack (ps), violating
     - After: slack (ps), violating
   * - ``gv_regs``
     - ``i_cnt_ev`` (lane T's strobes), 2,232
     - -607, 88
     - -607, 88
   * - ``gv_sweeper``
     - ``i_visit_ready``, 2,191
     - -587, 2
     - -587, 2 (unchanged)
   * - ``gv_rx_intake``
     - ``i_ev_ready`` (lane F), 1,616
     - -263, 129
     - -68, 4

The strobes and the visit ready arrive after the end of the cycle, and each already goes straight
into a flop of its unit (``cnt_ev_r`` and ``taken_r`` with ``o_visit_valid``), so no register at the
receiving side can meet the clock. Those paths could be fixed only where lane T forms the strobes and
the ready. With the dispatch stage the visit ready is a registered credit, and neither unit fails in
the last full run. The alone run of ``gv_regs`` has every strobe of every source late, so it counts 88
endpoints where the full chip has two.

Layout
------

The block is far past the 40,000 cells that one layout may hold, so ``make pnr`` lays it out unit
by unit with the stock ORFS flow. The units are the instances of the hierarchy of ``gv_top``, taken
down until each holds at most 40,000 cells: the children of ``gv_top``, the children of
``gv_ctx_cache`` in place of the cache, and the wheel and the arbiter in place of
``gv_scheduler``. ``syn/pnr_units.txt`` lists one unit a line, as its module followed by the
parameters (name and value) in which its instance differs from the module's defaults. A unit whose
parameters differ between the builds has a row for each build, and every other unit is laid out
once for both. Eight units have two rows: ``gv_regs``, ``gv_rx_intake``, ``gv_ctx_tags`` and
``gv_ctx_arrays`` through ``BUILD``, ``gv_main_slot``, ``gv_lane_t_light`` and ``gv_tc_arb``
through ``NODE_BITS``, and ``gv_wheel`` through ``BUILD`` and ``NODES``.

.. list-table:: Commands
   :header-rows: 1
   :widths: 45 55

   * - Command
     - Result
   * - ``make pnr``
     - Every unit, the checks below, then ``make gates``
   * - ``make pnr PNR_UNITS="gv_tc_arb gv_sweeper"``
     - Only the rows of these modules (a row's folder name selects one row)
   * - ``make pnr-report``
     - The table again from the runs already in ``PNR_DIR``

Each row runs in its own ORFS work folder under ``PNR_DIR`` (``build/pnr`` by default), from
``syn/config.mk`` and ``syn/constraints.sdc`` as they stand, with a flat synthesis
(``SYNTH_HIERARCHICAL=0``), and through the whole flow to the final report, which extracts the
parasitics with OpenRCX. A folder is emptied before its run, so a table never mixes old and new
results. Two rows run at once (``PNR_JOBS``) with four threads each (``PNR_CORES``), and a layout
only starts while the peak memory we estimate for it (2 GB and 0.3 GB per 1,000 cells) fits with
the others in ``PNR_MEMORY`` (20 GB). A row that fails or passes ``PNR_TIMEOUT`` (six hours) does
not stop the others.

The die of a unit is sized for its cells at a core utilization of 40%, unless its ports do not fit
along the edge. The pin placer puts a pin on every second M4 or M5 track, about ten a micron of die
edge. Many units have far more port bits than cells (``gv_cfg_apply`` has 1,299 port bits and 1,178
cells), so ``syn/pnr.py`` reads the port bits and the cell area from the synthesis and lowers the
utilization for the floorplan until the pins take at most three quarters of those places. The
utilization used is kept in the row's ``pnr_status.json``.

Hold repair needs far more buffers in these units than in a whole chip. The SDC lets an input
change 20 ps after the clock edge at the port, while the clock reaches the flops and RAMs 100 ps
or more later through the unit's own clock tree. Every input bit that goes straight into a flop or
a RAM therefore needs a chain of hold buffers, and a small unit with wide ports passes the
resizer's default cap of 20% of its instances (``gv_cmd`` stopped at 386 buffers with 221 hold
violations). ``syn/pnr_repair.tcl``, sourced before CTS and global route, raises the cap to its
limit of 100% for every repair the flow makes.

After the final report, ``syn/pnr_check.tcl`` runs as the flow's ``POST_FINAL_REPORT_TCL`` on the
routed design with its extracted parasitics and propagated clocks. It writes ``6_pnr_check.txt``
with the clock period, the standard cells without fillers and taps, the macros and the signal nets
that have pins but no wire, and for each corner (WC and BC) the worst setup and hold slack and the
number of endpoints with negative setup or hold slack. The worst setup and hold path of each corner
goes to ``6_pnr_paths.txt``. The router's DRC count is the final count of detailed route in
``5_2_route.json``. A row passes only when the flow ends without error, the clock period is
1,667 ps, no slack is negative, and no endpoint, DRC violation or unrouted net is counted. A
missing report, section or value fails the row.

Two checks cover the hierarchy. The script elaborates both builds with slang and walks every
instance below ``gv_top``. An instance must match a row by module and parameters, or else its
instances below are walked in turn, and it counts as a parent. A row that matches no instance, an
instance of a unit's module without a matching row, and a macro outside every unit fail the run.
Then ORFS synthesizes ``gv_top`` of each build with every unit's module as a black box
(``SYNTH_BLACKBOXES``) and the hierarchy kept, so the cells that remain are those of the parents
outside every unit. Any such cell fails the run, and the table lists them by module. On the present
design the large build leaves 156 cells in ``gv_top`` and 311 in ``gv_ctx_cache``, and the small
build 133 and 311. ``gv_scheduler`` holds none. ``gv_cnt_sources`` is laid out as a unit although it
holds only wires and constants, because the hierarchical synthesis gives it 111 cells, the buffers
that ORFS puts between its input and output ports and a tie cell.

``make pnr`` then runs ``make gates``, the test of the synthesized netlist (see :doc:`testplan`),
and fails when that fails. ``syn/pnr.py`` writes the table to
``PNR_DIR/pnr_summary.txt``, with the hierarchy checks and every reason a row failed below it.

Layout results
~~~~~~~~~~~~~~

The table below is from ``make pnr`` runs on the present design with ``PNR_JOBS`` 3 and
``PNR_CORES`` 3, read back with ``make pnr-report``. Thirteen of the 31 rows pass at both corners
with no DRC violation and no unrouted net. The rows with a dash did not finish. ``gv_ctx_tags``
misses setup at WC by 15 ps on one endpoint and ``gv_lane_f`` by 414 ps on 44 endpoints. Three
rows stop inside the flow. The large ``gv_ctx_arrays`` fails detailed placement among its 164
macros (DPL-0036). In the small ``gv_ctx_arrays`` hold repair reaches the resizer's cap with
16,852 buffers and -174 ps left, on inputs that go straight into the TX write register. The small
``gv_ctx_tags`` finds no macro placement (MPL-0003, no valid tiling). The remaining rows were not
laid out. ``gv_ctx_miss``, ``gv_park_arb``, ``gv_ctx_hazard`` and the small ``gv_regs`` were
stopped unfinished, and the others never started, because a unit of 20,000 to 40,000 cells takes
one to several hours here. After the runs, the arbiter went back to its earlier pick and the ready
lists' dead flags changed (``gv_tc_arb`` and ``gv_wheel``, neither laid out). The hierarchy check passes, and the
parents' check fails on 158 cells that ``gv_ctx_cache`` keeps outside its units (the take-next
compares and the cut's first key) and one tie cell of the small build's ``gv_top``. ``make gates``
did not run as part of these runs, so its result is given in :doc:`testplan`.

.. list-table:: Units laid out by ``make pnr``, slack in ps at 1,667 ps
   :header-rows: 1
   :widths: 26 10 8 7 8 8 8 8 6 7 8

   * - Unit
     - Builds
     - Cells
     - Macros
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Result
   * - ``gv_reset_tree`` (COPIES 10 GATED 13)
     - large+small
     - 69
     - 0
     - 590.00
     - 13.54
     - 631.40
     - 15.96
     - 0
     - 0
     - pass
   * - ``gv_timebase``
     - large+small
     - 548
     - 0
     - 709.70
     - 14.09
     - 970.33
     - 15.69
     - 0
     - 0
     - pass
   * - ``gv_cfg_apply``
     - large+small
     - 659
     - 0
     - 556.83
     - 9.19
     - 625.92
     - 12.30
     - 0
     - 0
     - pass
   * - ``gv_regs``
     - large
     - 9482
     - 1
     - 115.67
     - 40.00
     - 666.80
     - 6.06
     - 0
     - 0
     - pass
   * - ``gv_regs`` (BUILD 0)
     - small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_cmd``
     - large+small
     - 2233
     - 0
     - 468.27
     - 9.07
     - 575.23
     - 7.25
     - 0
     - 0
     - pass
   * - ``gv_rx_intake``
     - large
     - 361
     - 0
     - 287.39
     - 5.28
     - 490.79
     - 8.82
     - 0
     - 0
     - pass
   * - ``gv_rx_intake`` (BUILD 0)
     - small
     - 301
     - 0
     - 308.28
     - 1.17
     - 499.23
     - 8.33
     - 0
     - 0
     - pass
   * - ``gv_np``
     - large+small
     - 773
     - 2
     - 739.56
     - 6.93
     - 965.22
     - 1.95
     - 0
     - 0
     - pass
   * - ``gv_sweeper``
     - large+small
     - 1672
     - 0
     - 427.47
     - 4.57
     - 835.32
     - 10.69
     - 0
     - 0
     - pass
   * - ``gv_tombstones``
     - large+small
     - 2900
     - 0
     - 158.85
     - 5.69
     - 437.93
     - 7.33
     - 0
     - 0
     - pass
   * - ``gv_cnt_sources``
     - large+small
     - 34
     - 0
     - 666.73
     - 40.00
     - 666.73
     - 40.00
     - 0
     - 0
     - pass
   * - ``gv_ctx_tags``
     - large
     - 7051
     - 24
     - -15.38
     - 115.38
     - 351.14
     - 38.55
     - 0
     - 0
     - fail
   * - ``gv_ctx_tags`` (BUILD 0)
     - small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_ctx_arrays``
     - large
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_ctx_arrays`` (BUILD 0)
     - small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_ctx_miss`` (CAM_PORTS 4)
     - large+small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_park_arb``
     - large+small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_bank_sched``
     - large+small
     - 3318
     - 0
     - 1.81
     - 3.85
     - 361.70
     - 6.68
     - 0
     - 0
     - pass
   * - ``gv_ctx_hazard`` (LIGHT_WINDOW 4)
     - large+small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_ctx_dispatch``
     - large+small
     - 887
     - 0
     - 320.91
     - 11.84
     - 507.44
     - 13.40
     - 0
     - 0
     - pass
   * - ``gv_lane_f`` (CUT_DEPTH 16)
     - large+small
     - 4816
     - 0
     - -414.43
     - 13.67
     - 156.11
     - 6.63
     - 0
     - 0
     - fail
   * - ``gv_cut_path``
     - large+small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_rp_cut`` (TAG_W 13)
     - large+small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_main_slot``
     - large
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_main_slot`` (NODE_BITS 10)
     - small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_lane_t_light`` (WINDOW 4)
     - large
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_lane_t_light`` (NODE_BITS 10 WINDOW 4)
     - small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_wheel``
     - large
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_wheel`` (BUILD 0 NODES 1024)
     - small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_tc_arb``
     - large
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail
   * - ``gv_tc_arb`` (NODE_BITS 10)
     - small
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail

