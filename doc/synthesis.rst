Synthesis and timing
====================

``cw_toe`` is synthesized for ASAP7 with the stock OpenROAD flow scripts and timed with OpenSTA at the slow
(WC) and fast (BC) corners for the 2.56 ns clock (390.625 MHz, 2560 ps in the ASAP7 libraries). You can run
the whole design, with each unit kept as its own module, or each unit on its own as the top of the flow. The
RAM wrappers ``cw_sram_1p`` and ``cw_sram_1r1w`` become fakeram and fakeregfile macros, because
``SYNTHESIS`` is defined.

Running it
----------

You need the flow scripts in ``$FLOW_HOME`` (the ``asap7`` platform), ``sta`` (OpenSTA) and ``python3`` on
``PATH``. From the top of the repository, run one of:

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
   * - ``make synth``
     - the whole design, products in ``build/synth/``
   * - ``make synth UNIT=<unit>``
     - one unit as the top, products in ``build/synth/units/<unit>/``
   * - ``make synth-units``
     - every unit, three at a time with one thread each, then the table of all units in
       ``build/synth/units/table.txt``

``SIZE=reduced`` runs each of them at the sizes used for layout (8 connections, 4 sessions, 32 tasks), with
the products in ``build/synth-reduced/`` instead of ``build/synth/``. It passes the define
``CW_SIZE_REDUCED`` to the flow through ``VERILOG_DEFINES``.

The units are ``rxparse``, ``tcprx``, ``tcptx``, ``timer``, ``ctx``, ``pdurx``, ``task``, ``pdutx``, ``erl``,
``dma`` and ``fw``. ``UNITS="<unit> ..."`` limits ``make synth-units`` to some of them (in that order) and
``SYNTH_PARALLEL`` sets how many run at once.

A run fails when the flow fails, when OpenSTA fails or when any of the reports below is missing. A unit run also
fails when OpenSTA finds a register without a clock or a port without a delay, and ``make synth-units`` fails
when any unit has no complete result. Negative slack does not fail a target. It is printed in the summary and
listed in this chapter under `Misses`_.

``SYNTH_FILES=<list>`` synthesizes another file list with the same top. ``BUILD=<folder>`` moves the products,
and ``JOBS`` sets the thread count of the flow for ``make synth`` (default 2).

.. list-table::
   :header-rows: 1

   * - Product
     - Contents
   * - ``summary.txt``
     - cells and area, flop arrays over 4,096 bits, worst slack at both corners and the 20 worst setup and
       hold paths (for the whole design also slack by unit)
   * - ``unit.json``
     - for a unit run, the figures of the table below and the five worst setup paths
   * - ``results/asap7/cw_toe/base/1_2_yosys.v``
     - the mapped netlist
   * - ``reports/asap7/cw_toe/base/synth_stat.txt``
     - the Yosys cell and area report of every module
   * - ``timing/setup_wc.rpt``, ``hold_bc.rpt``
     - the 20 worst setup paths at WC and hold paths at BC in full, one per endpoint
   * - ``timing/setup_wc_endpoints.txt``, ``hold_bc_endpoints.txt``
     - slack, endpoint and startpoint of every endpoint with less than 500 ps of setup slack or 50 ps of
       hold slack
   * - ``timing/reset_setup_wc.rpt``, ``reset_hold_bc.rpt``
     - the worst path from ``rst_n`` at each corner
   * - ``timing/check_setup.rpt``
     - unclocked registers, unconstrained endpoints and ports without delays (empty when clean)
   * - ``flow.log``, ``flow_seconds.txt``, ``timing/sta.log``
     - the log and run time of the flow, and the log of OpenSTA

What it does
------------

``syn/synth.sh`` copies every file of the list, the files of ``syn/`` and the macro stubs into
``source/`` of the run, so that edits made while the run is going on do not reach it. A file that has not
changed keeps its time stamp, so a second run without RTL changes skips Yosys and only repeats the timing. Note
that the flow also depends on the constraint file, so a change there repeats Yosys as well. The flow is then run
up to its ``synth`` step with ``syn/config.mk``:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``, which reads the file list with ``SYNTHESIS`` defined
   * - ``SYNTH_ARGS``
     - ``-noabc``, because the flow maps to ASAP7 cells with its own ABC run afterwards
   * - ``SYNTH_CANONICALIZE_TCL``
     - ``syn/keep_units.tcl`` for the whole design, which keeps every module instantiated by the top (the
       eleven units) and lets everything below a unit be flattened into it. ``syn/unit_top.tcl`` for a unit
       run, see below
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the LEF and Liberty view of every macro that has a stub in ``syn/macros/``
   * - ``SYNTH_BLACKBOXES``
     - ``ICGx1_ASAP7_75t_R``, the clock gate cell, which the library already defines
   * - ``CORNER``, ``CORNERS``
     - ``WC`` for mapping, ``WC BC`` for timing, each with the macro libraries added
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 65536, see below
   * - ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``, ``ADDER_MAP_FILE``
     - ``2 2``, ``fake.*`` and empty, for the later layout steps

The flow refuses any array that Yosys collects as a memory of more than ``SYNTH_MEMORY_MAX_BITS``. Yosys also
collects pipeline stage arrays with constant indices as memories, although they end up as plain flops. The
limit is therefore raised, and ``syn/summary.py`` lists every such array over 4,096 bits instead, so that a
RAM that bypasses the wrappers still shows up in the summary.

OpenSTA (``syn/sta.tcl``) then reads the netlist with the WC and BC libraries of the flow and the constraints
of ``syn/cw_toe.sdc``. The clock has no tree before placement, and its uncertainty stands in for skew and
jitter (below).

Units as the top
~~~~~~~~~~~~~~~~

The units have interface ports, which a top cannot have. A unit run therefore reads the whole design exactly as
the full run does, with ``cw_toe`` as the top and the hierarchy kept, so every unit is elaborated with the
parameters and interface types of the real design. ``syn/unit_top.tcl`` then drops everything but the module
of ``u_<unit>`` (for example ``cw_tcprx$cw_toe.u_tcprx``), whose interface ports ``read_slang`` has already
flattened into plain ports such as ``rx_segment.valid``. It renames that module to ``cw_toe``, because the
flow takes the top from ``DESIGN_NAME`` in every step. The netlist of a unit run therefore has a single module
named ``cw_toe``, which holds the unit. No wrapper and no generated RTL are needed.

The same constraint file applies to every port of the unit, as it does to the ports of ``cw_toe``. A unit
port carries the same input or output delay, drive and load as a chip port. Between two units these budgets
do not add up to one cycle: each side keeps 60 % of it, and several paths cross units without a flop (for
example rxparse's queue heads through tcprx's context request to ctx's arbiter and back). A unit run that
meets the clock therefore says nothing about such a path, and only the whole-design run (``make synth``)
times the assembled block.

Constraints
-----------

``clk`` has a period of 2560 ps. The MAC, the AXI interconnect and the APB bridge are taken to run on ``clk``
and to launch and capture in their own flops. Every input and output except the clock carries a separate
minimum and maximum delay:

.. list-table::
   :header-rows: 1

   * - Delay
     - Value
     - Reason
   * - input maximum
     - 1024 ps
     - 40 % of the cycle for the source's flop, logic and wire. The block keeps 1536 ps.
   * - input minimum
     - 20 ps
     - the source flop's clock-to-Q is about 40 ps at BC. Half of it is credited, the other half covers
       clock skew between the blocks.
   * - output maximum
     - 1024 ps
     - 40 % of the cycle for the receiver's wire, logic and setup
   * - output minimum
     - -20 ps
     - 20 ps of hold time and clock skew at the receiver are to be covered by the block
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
     - the driver that ABC assumes
   * - output load
     - 3.898 fF
     - the load that ABC assumes (four ``BUFx2`` inputs)

The timer, fw, task, pdutx, tcprx and tcptx have a second clock port, ``free_clk``, which the top ties to
``clk`` ahead of the unit clock gates. In a unit run both ports carry the one clock ``clk``. The constraint file has no false path and no
multicycle path.

The clock is recovered from the 25GbE line, so every setup check keeps 20 ps for cycle-to-cycle jitter, and
40 ps more for clock skew, which is unknown before clock tree synthesis. The one file serves layout too, where
the 40 ps stays in as margin. Hold checks keep the 40 ps of skew. The figures under Results were measured with an
ideal clock, before the uncertainty was added, unless they say otherwise. With it, each setup slack there is
60 ps lower and each hold slack 40 ps lower.

Before placement, ``rst_n`` is a single net without buffers that drives every reset flop. Its delay here says
nothing about the layout, where the net is buffered. ``syn/sta.tcl`` therefore writes the worst path from
``rst_n`` at each corner to its own report first and then, in the OpenSTA session only, excludes the paths
that start at ``rst_n``. All other figures in this chapter are for data paths. The clock gating checks at the
enable pins of the clock gates are timed like any other path.

Results
-------

Every figure below was measured by ``make synth-units`` (each unit as the top, the stock flow and
``syn/cw_toe.sdc``, two or three units at once with one thread each) on a machine that also ran simulations,
at a load average between 3 and 16. Slack is the worst over the data paths of the unit, area includes the RAM
macros and "flops" counts the flop cells of the netlist. The units whose RTL this version did not change were
run once, on the RTL before its changes. tcprx was run on this version's RTL, tcptx and pdutx on this
version's RTL once more after their last two port paths were registered. The task row was measured by
``make synth UNIT=task JOBS=2`` on this version's RTL with the window share, the kept-back entries and the
ping area, before two later changes (the window stage counts a released entry from the cycle its release is
queued, and ``pdu_end`` carries ``task_valid``), with 60 ps of setup uncertainty, on a machine that also ran simulations. Yosys took 1,192 s. The unit meets setup at WC with +84.2 ps. The worst path runs from the
engine's forwarding match (``forward_hit_q``) to the write data of the task record macros (48 cells), and
the header stage's port paths have at least +94.2 ps (``sess_cfg.rsp_valid`` to ``busy``). The record RAM
is split into nine groups of six macros, each group with its own registered read address.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - RAM macros
     - Setup WC (ps)
     - Hold BC (ps)
     - Flop arrays over 4,096 bits
   * - ``rxparse``
     - 117,870
     - 29,397
     - 18,389
     - 25
     - +55.3
     - -1.9 (478 failing)
     - none
   * - ``tcprx``
     - 116,641
     - 17,261
     - 19,387
     - 4
     - +111.4
     - +2.0
     - none
   * - ``tcptx``
     - 272,837
     - 63,536
     - 47,623
     - 189
     - +209.1
     - -22.8 (3,721 failing)
     - none
   * - ``timer``
     - 43,966
     - 8,484
     - 6,310
     - 10
     - +232.0
     - +1.4
     - none
   * - ``ctx``
     - 89,440
     - 35,870
     - 14,035
     - 15
     - +150.1
     - +13.0
     - none
   * - ``pdurx``
     - 94,519
     - 13,289
     - 15,595
     - 4
     - +382.0
     - +7.7
     - none
   * - ``task``
     - 214,994
     - 48,194
     - 32,348
     - 79
     - +84.2
     - -38.6 (3,357 failing)
     - none
   * - ``pdutx``
     - 123,229
     - 22,213
     - 23,442
     - 17
     - +156.0
     - +2.0
     - none
   * - ``erl``
     - 13,270
     - 1,770
     - 2,181
     - 0
     - +683.0
     - +28.2
     - none
   * - ``dma``
     - 61,704
     - 14,224
     - 12,214
     - 36
     - +309.3
     - -21.9 (1,376 failing)
     - none
   * - ``fw``
     - 53,481
     - 9,285
     - 9,653
     - 8
     - +310.4
     - +15.4
     - none

The first run of tcptx and pdutx on this version's RTL failed setup by 82.9 ps (``slot_writes`` to
``dma_rd.req``) and 26.8 ps (``erl_work.data`` to ``erl_work.ready``), both paths from one port to another
in the same cycle. The open slot writes are now registered in tcptx and the erl work is queued in pdutx.

The same target on the RTL before this version's changes gave these figures for the units that changed:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - RAM macros
     - Setup WC (ps)
     - Worst endpoints then
   * - ``tcptx``
     - 371,771
     - 69,207
     - 101
     - -989.2 (36 failing)
     - the slot read address, a 40-bit add from the ring base input straight to ``dma_rd.req``, and the
       ``retransmit`` output behind the segment stage
   * - ``task``
     - 156,688
     - 26,182
     - 41
     - -1107.7 (81 failing)
     - the buffer address of the engine's issue stage behind ``pdu_end.valid``, the submission entry address
       behind the configuration input, and the port-to-port path from ``dma_wr.done_valid`` to ``busy``
   * - ``pdutx``
     - 125,944
     - 24,417
     - 31
     - -0.5 (1 failing)
     - the port-to-port path from ``conn_cmd.data`` to ``tx_acked.ready``
   * - ``tcprx``
     - 115,372
     - 19,287
     - 0
     - +10.2
     - the walk registers of the reassembly expander behind the configuration input

The tcptx flop count fell from 69,207 to 47,623 because the send decision stages no longer carry the
fields they leave alone: those wait in RAMs until the write-back, with the held slot, the header fields, the
queued operations, the context responses and the write-backs, and the per-connection tables of the last ACK
and window and of the running data digests are register file macros. The five ACK stages carry the send
context apart from nine early fields (``snd_wl1``, ``snd_wl2``, ``rtt_seq``, ``rtt_stamp``,
``last_ack_sent``, ``last_window_sent``, ``ip_id``, ``mark_seq``, ``last_rx_us``, 256 bits), which the first
stage forms after the ACK and the held store keeps until the last stage. The rest of the context is read or
written by some ACK stage and is still carried. task now forms its buffer and
control slot addresses in the update stage from registered bases and a registered task index, and registers
its R2T pick a cycle before the issue.

tcptx context pipeline
~~~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=tcptx JOBS=1`` on the RTL before the changes below, with the nine early fields already in
the held store, took 5,594 s in the flow at a load average between 17 and 48:

.. list-table::
   :header-rows: 1

   * - Cells
     - Area (um2)
     - Flops
     - Setup WC (ps)
     - Hold BC (ps)
   * - 284,417
     - 64,311
     - 49,287
     - -298.5 (8 failing)
     - -22.8 (3,496 failing)

The flop count is that of the flop cells in the netlist (``results/asap7/cw_toe/base/1_2_yosys.v``). It is
1,664 above the figure of the first table, which was measured on older RTL, and the difference has not
been broken down. In this netlist the held store keeps a 700-bit output word in flops, and the settled
store, at 8 words of 349 bits, is below the flop limit of the RAM wrapper and takes 2,792 flops. By field, the netlist shows these carried through the ACK, hold and send decision stages
although only the first and the last stage read them: the operation time (320 flops) and the two keepalive
times (420 flops), which are static settings.

This version changes the pipeline in three ways:

- The event and slot release needs of the last stage and the cursor skip are decided in the last send
  decision stage and registered, so the stall of the last stage starts at flops. Before, it was formed from
  ``ctx.ext.rxt_len`` of the segment stage's output (``u_segment.out_work[5605]`` is bit 9 of that field)
  and fanned out through every stage enable to the response and operation counters. That is the path that
  failed setup by 222.9 ps in the whole design. The unit run above fails on it too, by 298.5 ps from
  ``u_segment.out_work[5603]`` to ``op_count_q[2]`` (21 cells), although the unit run of the version before
  the early fields met it with +209.1 ps.
- The operation time waits in the held store, and the keepalive times go from the ACK stages to the send
  decision and the last stage directly.
- The settled store is forced into a macro.

From the field map of the netlist above, these changes should remove about 3,500 flops (740 carried bits, 2,792
settled store flops, less the 32 bits that the held store word grows by). ``make synth UNIT=tcptx`` has not
been run on this version, so neither the flop count nor the slack of the stall path is measured, and no
reduced-size figure of tcptx exists (``make synth-units SIZE=reduced UNITS=tcptx`` was not run).

Reduced sizes
~~~~~~~~~~~~~

``make synth-units SIZE=reduced SYNTH_PARALLEL=2`` was started on this version's RTL at a load average
between 30 and 58. Its queue was stopped once tcptx and timer had started, and Yosys of the tcptx run was
ended by signal 9 after 44 minutes while the machine had no free memory, so only three units have a figure at
reduced size. rxparse and tcprx were run on the
RTL before the task and tcptx changes, which do not touch them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - RAM macros
     - Setup WC (ps)
     - Hold BC (ps)
   * - ``rxparse``
     - 114,477
     - 28,867
     - 17,579
     - 25
     - +438.6
     - -1.9 (481 failing)
   * - ``tcprx``
     - 114,768
     - 17,035
     - 19,213
     - 4
     - +25.7
     - +2.0
   * - ``timer``
     - 23,483
     - 5,205
     - 2,959
     - 8
     - +365.7
     - +26.9

The reduced sizes shrink only the tables indexed by connection, session or task. The pipelines keep their
width, so rxparse and tcprx map to nearly as many cells as at full size, and both are about twice the
60,000 cells that a layout run on these machines can route. timer, whose timers are counted per connection,
falls from 43,966 to 23,483 cells. The largest flop groups of rxparse at reduced size are the connection
table and its key queue (4,335 flops), the option parser (2,571), the record queue (2,352) and the segment
queue (1,218). Those of tcprx are the decide stages (5,150, and 946 more in their SACK blocks) and the
receive, wait and ACK queues (2,052, 1,836 and 1,652).

Receive path cuts
~~~~~~~~~~~~~~~~~

rxparse and tcprx were then cut and run again with ``make synth-units SIZE=reduced UNITS="rxparse tcprx"
SYNTH_PARALLEL=1``, at a load average between 25 and 36. The first rxparse row is the same target on the
RTL before the cuts. The first tcprx row is the figure above, on earlier RTL.

.. list-table::
   :header-rows: 1

   * - Unit and RTL
     - Cells
     - Area (um2)
     - Flops
     - RAM macros
     - Setup WC (ps)
     - Hold BC (ps)
   * - ``rxparse`` before
     - 114,890
     - 28,909
     - 17,564
     - 25
     - +207.7
     - -1.3 (440 failing)
   * - ``rxparse`` first cut
     - 72,716
     - 24,152
     - 10,530
     - 37
     - +194.9
     - -1.4 (742 failing)
   * - ``rxparse`` second cut
     - 64,463
     - 22,960
     - 8,794
     - 37
     - +468.0
     - -1.6 (879 failing)
   * - ``tcprx`` before
     - 114,768
     - 17,035
     - 19,213
     - 4
     - +25.7
     - +2.0
   * - ``tcprx`` cut
     - 90,227
     - 17,449
     - 12,273
     - 43
     - -18.1 (9 failing)
     - -22.8 (905 failing)

The first rxparse cut moves the connection table (3,120 flops) into two fakeram macros, keeps the key queue
and the segment queue in register file macros, drops the read hold of every FIFO RAM, reads the table set
straight from the key stage, hashes a table command's key as its configuration returns, and walks the
options without a successor table for every position. The second cut (``make synth-units SIZE=reduced
UNITS=rxparse SYNTH_PARALLEL=1``) gives the firmware frame reader one lane multiplexer and two words of
buffer, keeps one output word past the record queue's RAM and offers the segment descriptor from the heads
of the branch queues without a register.

tcprx keeps the segment fields that only the ACK fields carry (window, TSecr and SACK blocks) in a queue
beside the pipeline, commits from the third decision stage, keeps the whole context in a register file
from the join to the commit, lets the request register point into the write-back history and keeps the
item, response, side and ACK queues in register file macros. The 9 failing setup endpoints are
``tcp_rx.req_index``, ``tcp_tx.req_index`` and ``conn_cfg.req_index``, each reached from
``cfg.init_done`` through the entry terms in 1,554 ps against 1,536 ps. The entry item is now picked
without those terms, which has not been synthesized. The hold failures are input ports that reach a
macro's write data or an output port that a history flop drives through a multiplexer, with the 20 ps
minimum input delay. They are left to the hold repair of layout.

Both units are still over 60,000 cells, rxparse by 4,463 and tcprx by 30,227. tcprx had one synthesis run
after its cuts, not two. Neither unit has been run at full size after the cuts.

Other units at reduced size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-units SIZE=reduced UNITS="timer erl fw ctx dma pdurx task pdutx tcptx" SYNTH_PARALLEL=3`` was
run on the final RTL of this version, beside a whole-design synthesis and a layout. The units below finished.
tcptx was still running when this version was written, so it has no reduced-size figure. task misses setup at
WC by 152.5 ps on 26 endpoints, from the configuration port (the task buffer base) through the address adder
to ``record_base_q`` of the update stage, a path that the full-size runs of earlier RTL met. The base is now
registered ahead of that adder, which no reduced-size run has measured.
erl has grown from the 9,923 cells of the RTL that its layout run used, and the growth has not been
broken down. ctx, task, pdurx and pdutx are over the 60,000 cells that one layout run can route.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - RAM macros
     - Setup WC (ps)
     - Hold BC (ps)
   * - ``erl``
     - 14,371
     - 1,977
     - 2,615
     - 0
     - +786.5
     - +28.1
   * - ``timer``
     - 23,483
     - 5,205
     - 2,959
     - 8
     - +365.7
     - +26.9
   * - ``fw``
     - 51,650
     - 8,996
     - 9,008
     - 8
     - +313.4
     - +3.0
   * - ``dma``
     - 59,361
     - 13,729
     - 11,123
     - 36
     - +285.6
     - -21.9
   * - ``pdurx``
     - 71,887
     - 10,328
     - 12,021
     - 4
     - +377.5
     - +7.7
   * - ``pdutx``
     - 102,791
     - 17,125
     - 18,899
     - 10
     - +46.3
     - +25.3
   * - ``ctx``
     - 149,212
     - 32,534
     - 25,773
     - 8
     - +168.6
     - +12.9
   * - ``task``
     - 151,868
     - 22,132
     - 26,378
     - 16
     - -152.5 (26 failing)
     - +13.7

Configuration and port path cuts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

tcprx takes ``cfg.init_done`` and its reassembly and delayed ACK settings from flops, and pdutx
registers the configuration for its build stage and header reader, queues ``tx_acked`` in front of its
lists and takes a Reject ahead of a header read beat. ``make synth-units UNITS="tcprx pdutx"
SYNTH_PARALLEL=2`` on that RTL, at full size and at a load average between 8 and 11, gave:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - RAM macros
     - Setup WC (ps)
     - Hold BC (ps)
   * - ``tcprx``
     - 91,239
     - 17,720
     - 12,541
     - 44
     - -54.6 (11 failing)
     - -62.8
   * - ``pdutx``
     - 145,456
     - 25,275
     - 27,303
     - 17
     - +47.9
     - -38.3

pdutx meets setup. Its worst path runs from ``pdu_tx.req_ready`` to ``fw_sent``. The failing endpoints of
tcprx are paths from one port to another in the same cycle. Nine run from ``fs_read_data.valid`` to
``rx_chunk.data`` through the frame store reader (12 cells), and two from ``conn_cmd.valid`` to
``tcp_tx.req_valid`` and ``busy`` through the entry terms (-25.1 and -3.5 ps). The same target before the
reassembly settings were registered had these paths above +17 ps and failed instead by 28.2 ps from
``cfg.reassembly_shift`` to the walk registers of the expander.

Units of this version
~~~~~~~~~~~~~~~~~~~~~

This version changes task (the ITT table, the submission decision of the update stage and the forwarding
select of the task records) and dma (the hold of new bursts while stopped and the idle term). Both were run
with ``make synth UNIT=<unit> JOBS=2`` at full size on this version's RTL, on a machine that also ran
simulations. The tcprx, pdurx and erl rows are the previous version's runs, whose RTL this version did not
change.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Flop area (um2)
     - RAM macros
     - Setup WC (ps)
     - Hold BC (ps)
   * - ``tcprx``
     - 94,695
     - 18,195
     - 4,748
     - 44
     - +38.1
     - -62.8
   * - ``task``
     - 252,523
     - 55,641
     - 14,797
     - 84
     - +40.6
     - -38.6
   * - ``pdurx``
     - 85,040
     - 14,090
     - 5,062
     - 12
     - +183.4
     - -62.8
   * - ``erl``
     - 18,394
     - 3,071
     - 1,194
     - 2
     - +526.9
     - -38.3
   * - ``dma``
     - 65,455
     - 14,643
     - 4,439
     - 39
     - +233.3
     - -61.9

No unit fails setup. task's worst path runs from the ``pdu_end.valid`` port to ``busy`` (7 cells), and its
worst internal path from the window's mirror index to its reserve start (43 cells, +50.9 ps). The ITT
table is not among the 20 worst paths. It adds about 30,000 cells and 9,856 flops, and the 12 macros of the
previous table (four way RAMs and eight tag banks) are gone. The same target on this version's RTL before the forwarding select of the task records was
split into one flop for each record group failed setup by 122.8 ps (1,050 endpoints). The single select
flop drove all 1,713 record bits through a chain of about 40 buffers to the write data of the record
macros, and the record read data reached the task mirror with -117.6 ps. Both paths meet the clock with
the split. tcprx's worst path runs from ``rx_segment.valid`` to ``tcp_rx.req_index``, pdurx's from
``conn_cmd.data`` to ``conn_cmd.ready`` (6 cells), erl's ends at ``sess_cfg.req_index`` (17 cells), and
dma's runs from the configuration input to ``req_ready`` (5 cells).

pdutx and tcptx are unchanged in this version. Their last runs, ``make synth-units UNITS="tcprx task pdutx"
SYNTH_PARALLEL=1`` and ``make synth-units UNITS="pdurx tcptx" SYNTH_PARALLEL=1`` on the previous version's
RTL, gave +83.3 ps for pdutx (150,485 cells, 17 macros), with its worst path from ``task_tx.req_ready`` to
``fw_sent``, and +159.0 ps for tcptx (271,079 cells, 190 macros), with its worst path from
``m_axis_tx_tready`` to ``raw_sent`` (6 cells).

Whole design
~~~~~~~~~~~~

``make synth JOBS=2`` of the whole design ran on this version's RTL before the forwarding select of the task
records was split (section `Units of this version`_), with the clock uncertainty of `Constraints`_, on a
machine that also ran simulations. Yosys took 3,773 s.

.. list-table::
   :header-rows: 1

   * - Cells
     - Area (um2)
     - RAM macros
     - Setup WC (ps)
     - Hold BC (ps)
   * - 1,191,347
     - 275,000
     - 458
     - +80.9 (none failing)
     - -41.9 (19,735 failing)

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Flop area (um2)
     - Macros
   * - ctx
     - 87,854
     - 35,748.6
     - 5,115.8
     - 15
   * - dma
     - 65,543
     - 14,659.2
     - 4,438.9
     - 39
   * - erl
     - 18,199
     - 3,052.4
     - 1,194.1
     - 2
   * - fw
     - 52,877
     - 9,078.2
     - 3,331.5
     - 8
   * - pdurx
     - 84,923
     - 14,110.8
     - 5,061.8
     - 12
   * - pdutx
     - 150,182
     - 25,940.1
     - 10,216.9
     - 17
   * - rxparse
     - 67,179
     - 26,189.1
     - 3,368.3
     - 37
   * - task
     - 253,879
     - 55,633.2
     - 14,794.3
     - 84
   * - tcprx
     - 94,597
     - 18,181.6
     - 4,748.3
     - 44
   * - tcptx
     - 272,031
     - 63,408.0
     - 16,854.8
     - 190
   * - timer
     - 43,930
     - 8,481.6
     - 2,300.0
     - 10

The top level itself holds 153 cells. The worst setup endpoint is in task, from the window's mirror index to
its reserve start (+80.9 ps, 44 cells), followed by task's record read data to the task mirror flops
(+88.8 ps, 47 cells). The worst endpoint of tcptx has +262.4 ps and of dma +383.7 ps, and every other unit
is above +500 ps. Setup at BC has +895.9 ps. The paths that cross units without a flop, named under
`Units as the top`_, meet the clock in this run. The same record-to-mirror path gave -117.6 ps in the unit
run of task on the same RTL and +12.0 ps in the previous version's whole-design run, so its slack moves by
about 200 ps between runs of the flow on nearly the same logic.

Hold at BC fails on 19,735 endpoints of every unit, by at most 41.9 ps, which is the 40 ps of hold
uncertainty plus a few ps. Synthesis inserts no hold buffers, so these figures are the input of hold repair
after placement, not a result. The reset net has -336.7 ps of setup at WC before it is buffered and is not
counted above.

Misses
------

- Hold at BC fails on 19,735 endpoints of the whole design by at most 41.9 ps before hold repair, which only
  the layout does.
- ``tcptx`` failed setup at WC by 298.5 ps (``make synth UNIT=tcptx``) before its stall was registered, on
  the path described under `tcptx context pipeline`_. In the whole design the registered stall meets the
  clock.
- The reset net is excluded from the data path figures until placement has buffered it.
