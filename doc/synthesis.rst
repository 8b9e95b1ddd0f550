==========================
Geldrop-RDMA Synthesis
==========================

The engine is synthesized with the stock OpenROAD flow on the ASAP7
platform at one clock, ``clk``, of 1,875 ps (533 MHz). Yosys reads the RTL
through its slang frontend and maps it to the RVT cells of the slow corner.
OpenROAD then times the netlist at the slow (WC) and fast (BC) corners. Every
array over 4,096 bits is built from tiles of the platform's
``fakeregfile_64x64`` and ``fakeregfile_128x64`` macros by the RAM wrapper
``gdr_ram_1r1w``, which selects them when ``GDR_ASAP7_MACROS`` is defined.
Its read data is defined only in the cycle after a read.

Running synthesis
=================

You synthesize one top with::

    make synth SYN_TOP=gdr_rsp_seq

``SYN_TOP`` names any module of ``rtl/gdr_engine.f`` and defaults to
``gdr_engine``. The run writes everything under ``build/syn/<top>/``, in the
flow's own layout (``results/``, ``logs/``, ``reports/`` and ``objects/``
below it). It uses two cores, and you can give more with ``SYN_CORES``.
Because the flow's make rules track their inputs, a second run with
unchanged RTL skips Yosys and only repeats the timing. The timing step
alone took from one minute (``gdr_crc32_512``) to 20 minutes
(``gdr_dma``), most of it in the search for the worst path of each kind.

At the end the run prints one line per figure:

.. list-table:: Summary lines
   :header-rows: 1
   :widths: 32 68

   * - Line
     - Meaning
   * - ``cells``, ``cell area``
     - Standard cells and their area in um², without macros
   * - ``macros``, ``macro area``
     - RAM macros and their area in um²
   * - ``worst setup slack``, ``total negative slack``
     - Setup slack at the slow corner, in ps
   * - ``worst path start``, ``worst path end``
     - Start and end points of the worst setup path
   * - ``register to register`` and the three port groups
     - Worst slack, start and end point of each kind of path
   * - ``failing endpoints``
     - Endpoints with negative setup slack at the slow corner

The full worst paths, with slew, load and fanout, are in
``reports/asap7/<top>/base/syn_paths.rpt``, and every failing endpoint is
in ``syn_failing.rpt`` beside it. The target fails when Yosys or OpenROAD
fails, or when any summary line is missing. Negative slack does not fail the
target, because it is a measurement that the owner of the unit acts on.

Flow settings
=============

``syn/config.mk`` serves the whole engine and every unit, and
``syn/constraint.sdc`` holds the constraints of both.

.. list-table:: Flow settings
   :header-rows: 1
   :widths: 36 64

   * - Setting
     - Reason
   * - ``SYNTH_HDL_FRONTEND = slang``
     - The RTL uses SystemVerilog packages and packed structs, which
       slang reads completely.
   * - ``SYNTH_ARGS = -noabc``
     - Skips the generic ABC pass of ``synth``, which turns adders into
       slow ripple chains. The flow maps the logic with its own ABC speed
       script afterwards.
   * - ``SYNTH_HIERARCHICAL = 1``
     - Keeps the module hierarchy, so ABC maps each module alone. A flat
       run of the whole engine spent hours in one ABC call and needed
       over 6 GB.
   * - ``ADDER_MAP_FILE`` empty
     - No full adders are extracted into the platform's adder cells, so
       every adder keeps the Kogge-Stone carry tree of the generic mapping.
   * - ``CORNER = WC``, ``CORNERS = WC BC``
     - Cells are mapped at the slow corner, and timing covers both corners.
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - Each corner reads the platform's Liberty files and the macro
       Liberty files.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - The two macros that the RAM wrapper uses, ``fakeregfile_64x64`` and
       ``fakeregfile_128x64``. The flow reads them as black boxes.
   * - ``VERILOG_DEFINES = -D GDR_ASAP7_MACROS``
     - Selects the macro tiles in the RAM wrappers, because the flow
       refuses an array over 4,096 bits.
   * - ``GDS_ALLOW_EMPTY = fake.*``
     - The fake macros have no layout.
   * - ``MACRO_PLACE_HALO = 2 2``
     - Leaves 2 um around each macro instead of the platform's 10 um,
       because the many small macros would otherwise fence off much of the
       core.

Constraints
===========

.. list-table:: Port constraints
   :header-rows: 1
   :widths: 30 14 56

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk`` period
     - 1,875 ps
     - 533 MHz
   * - Input delay, maximum
     - 937.5 ps
     - Half the period
   * - Output delay, maximum
     - 937.5 ps
     - Half the period
   * - Input delay, minimum
     - 20 ps
     - Fast-corner clock-to-output of the flop that drives the port
   * - Output delay, minimum
     - −20 ps
     - Hold time of the flop that the port drives, with no logic before it
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
     - The driver that the flow's ABC mapping assumes
   * - Output load
     - 3.898 fF
     - Four buffer inputs, as the flow's ABC mapping assumes

Half the period on each side of a port means that two units which meet
their own constraints also meet each other when they are joined port to
port, before the wire between them is added. A port that is read and written
by flops passes with a wide margin. A combinational path from an input to an
output has no time at all under this split, so it is reported in its own
group. Such a path is legal only where the unit at the other end registers
both sides, and the owner must then check it in the run of the enclosing
top.

The same constraints apply to every port, ``rst_n`` included. There is no
false path and no multicycle path.

Before placement the reset nets are not buffered, so their recovery and
removal checks mean nothing yet. The timing step of ``make synth`` turns
these checks off and times data pins only. Placement buffers the reset
tree, and the layout flow times recovery and removal again from the same
constraints. Hold is not reported after synthesis, because the clock is
still ideal.

Layout
======

``make pnr`` lays out every unit of the engine on its own, with the stock
OpenROAD flow, ``syn/config.mk`` and ``syn/constraint.sdc``. The whole
engine is about 2.4 million cells, far past the 40,000 at which the
requirements allow a block to be laid out unit by unit, so the units are
laid out at full size, each from its own synthesis. The units are the
modules that ``gdr_engine`` instantiates, listed in ``syn/units.txt`` with
the parameter values the engine gives them. The glue of ``gdr_engine``
itself (a few gates that merge the transmit buffer's free requests and gate
readies with the end of initialization) is not laid out, and its paths are
timed only by ``make synth``.

You lay out every unit, or the units you name, with::

    make pnr
    make pnr PNR_UNITS="gdr_doorbell gdr_ack_gen" PNR_JOBS=2

Each unit is built in ``build/pnr/<unit>/`` from an empty folder.
``PNR_JOBS`` units run at a time, on ``PNR_CORES`` cores each (by default
all cores divided by the jobs). After the flow has written the final
layout, ``syn/pnr_check.tcl`` reads it back with the parasitics that OpenRCX
extracted and prints one line per figure. A unit passes only when every
check below holds, and the target fails when any unit fails, when a figure
is missing or when the flow stops.

.. list-table:: Layout checks of each unit
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Pass
   * - ``unrouted nets``
     - 0 signal nets with two or more pins and no wire
   * - ``drc violations``
     - 0 violations in the detailed router's last report
       (``5_route_drc.rpt``)
   * - ``setup slack WC``, ``setup slack BC``
     - Worst setup and recovery slack at least 0 ps at the slow and the fast
       corner, propagated clock
   * - ``hold slack WC``, ``hold slack BC``
     - Worst hold and removal slack at least 0 ps at both corners
   * - Reset from X
     - ``syn/gate_reset.py`` passes on the unit's final netlist
       (section `Gate-level checks`_)

The constraints are those of synthesis, with the same port delays at both
corners. Every input has a minimum delay of 20 ps from the ideal clock edge,
while a flop inside the unit sees the edge only after the clock tree (about
195 ps at WC and 128 ps at BC), so every input that reaches a flop through a
few gates fails hold until the flow inserts buffers on it, about eight
``BUFx2`` cells per input bit. ``syn/repair.tcl`` lets the timing repair add
as many buffers as the unit has cells (``PNR_MAX_BUFFER_PERCENT``, 100),
because the flow's default of 20 percent stopped the hold repair of
``gdr_doorbell``, ``gdr_ack_gen``, ``gdr_regs`` and ``gdr_pkt_buffer`` with
``RSZ-0060``. The buffers are part of the unit's area, and no check is
changed.

Each unit whose cells alone would leave it too few rows for its tap cells
gets a flow setting in ``syn/units.txt`` (``gdr_reset_sync`` is laid out at
1 percent utilization, about 10 um square).

At the end, ``make pnr`` builds the two-engine bench with the final netlists
of every unit it laid out in place of their RTL and runs ``latency`` on it
(section `Netlists in the two-engine bench`_). The run fails when that
build or test fails. ``PNR_GATE_TEST`` names another test, and
``PNR_GATE_TOP=0`` leaves the build out, which also fails the run, because
the check has not been made.


Layout results
--------------

The layouts below ran with ``make pnr`` (``syn/pnr.sh`` with the units
named) on the RTL of this version, on a machine of 8 cores and 24 GB shared
with simulator builds, several units at a time on two or three cores each.
Only ``gdr_reset_sync`` finished and passed every check. The other runs
that were started stopped in the flow or were stopped for want of memory or
time, and the table gives the furthest stage each reached, with the worst
setup and hold slack that the flow reported there (``4_cts_final.rpt`` after
clock tree synthesis, ``5_global_route.rpt`` after global routing, both
with estimated parasitics). A unit that was not laid out gives the figure
of ``make synth SYN_TOP=<unit>`` before placement instead, with the kind of
its worst path.

.. list-table:: Layout of each unit on the RTL of this version
   :header-rows: 1
   :widths: 18 10 20 16 36

   * - Unit
     - Cells (synthesis)
     - Furthest stage
     - Setup, hold (ps)
     - Result
   * - ``gdr_reset_sync``
     - 14
     - Final layout
     - +738.9, +12.8
     - Passes every check, reset from X included
   * - ``gdr_doorbell``
     - 10,387
     - Global route
     - +264.0, +26.7
     - Detailed route stopped for time in its first iteration, after 1 h 45 min on two threads
   * - ``gdr_ack_gen``
     - 23,861
     - Global route
     - +186.5, +74.8
     - Detailed route stopped by the kernel for want of memory (8.6 GB on two threads) after its first iteration, which left 6,531 violations
   * - ``gdr_timer_wheel``
     - 27,237
     - Global route
     - −19.7, +58.9
     - Misses setup register to register, from the staged write address of
       the RAM wrapper ``u_entry_ram`` to the pins of its tiles. Detailed
       route stopped by the kernel for want of memory (10.7 GB)
   * - ``gdr_regs``
     - 23,472
     - Clock tree
     - +182.8, +4.9
     - Global route overflowed at 40 percent (GRT-0116, 562 overflows). ``syn/units.txt`` now gives it 25 percent, which was not laid out
   * - ``gdr_dma``
     - 36,002
     - Floorplan
     - none
     - I/O placement found room for 4,452 of its 12,562 port bits at 40 percent (PPL-0024). ``syn/units.txt`` now gives it 3 percent, which was not laid out
   * - ``gdr_rdat_txbuf_share``
     - 5,986
     - Global route
     - −69.8, +20.7
     - Misses setup on ``sched_txbuf_wr_valid`` to ``share_rdat_wr_grant``, an input-to-output path (−43.5 in ``make synth``). Stopped in detailed route for time
   * - ``gdr_completion``
     - 50,895
     - Placement
     - none
     - Stopped in clock tree synthesis to free memory. ``make synth``: −128.0, input to register, the fence ticket compare to the table's read enable
   * - ``gdr_rate_limiter``
     - 51,514
     - Placement
     - none
     - Stopped in clock tree synthesis for time. ``make synth``: +55.7
   * - ``gdr_pkt_buffer``
     - 14,424
     - Clock tree (earlier RTL, unchanged since)
     - −608.2, not reached
     - Misses setup on the read data outputs (``rd_data``), which the macro drives through the column select with no register before the port, and the hold repair stopped at the flow's old limit of 20 percent (RSZ-0060). Not laid out again with the higher limit
   * - ``gdr_rx_parser``
     - 57,231
     - Clock tree
     - −59.2, +0.2
     - Misses setup register to output, from the read pointer of the event
       FIFO to ``parser_mpt_event``. Stopped in global route to free memory.
       ``make synth``: +314.3
   * - ``gdr_recv_queue``
     - 56,964
     - None
     - none
     - Not laid out (stopped at its start to free memory). ``make synth``: +314.2
   * - ``gdr_placement``
     - 88,149
     - None
     - none
     - Not laid out (too large to route in the time). ``make synth``: −84.4, input to output, ``rxbuf_place_rd_next`` to ``place_rxbuf_rd_cell``, the cell-chain walk through the packet buffer
   * - ``gdr_tx_framer``
     - 76,025
     - None
     - none
     - Not laid out. ``make synth``: −791.8, input to register, the retransmission descriptor into the first header stage, and −509.8 input to output
   * - ``gdr_mem_protect``
     - 104,714
     - None
     - none
     - Not laid out. ``make synth``: +24.7 (before the last change of its page-table address, whose gain was not measured)
   * - ``gdr_read_req``
     - 155,098
     - None
     - none
     - Not laid out. ``make synth``: −1,082.3, input to output, the retransmission unit's probe answered in the same cycle
   * - ``gdr_read_atomic``
     - 187,829
     - None
     - none
     - Not laid out. ``make synth``: −433.1, input to register, ``place_done_ticket`` through the READ ticket check to the request RAM
   * - ``gdr_retx``
     - 214,438
     - None
     - none
     - Not laid out. ``make synth``: −2,130.8, input to output, pipeline B's execute input to ``retx_ctx_req_next``
   * - ``gdr_rsp_seq``
     - 300,955
     - None
     - none
     - Not laid out. ``make synth``: −2,353.1, input to output, pipeline A's execute input to ``rspseq_ctx_rsp_next``
   * - ``gdr_send_sched``
     - not run
     - None
     - none
     - Not laid out, and ``make synth`` of the whole unit did not finish. ``make synth SYN_TOP=gdr_sched_ready`` on the RTL before this version: −2,343.1, input to output, 158,447 cells
   * - ``gdr_ctx_cache``
     - not run
     - None
     - none
     - Not laid out, and its ``make synth`` was stopped for want of memory. The last figure, on an earlier version, is −2,634.5

The cell counts are those of the flow's synthesis of the unit alone, on
this version's RTL for the units that changed and were synthesized again,
and on the RTL before this version for the others.

Most units that miss in ``make synth`` miss on paths that cross a port in
the same cycle, so no layout of them can pass until one of the units at the
two ends registers the path. The largest of these are the read-modify-write loops of
the two context pipelines: the cache presents a context to ``gdr_rsp_seq``,
``gdr_retx`` or the send scheduler at its execute stage and writes back the
next context that the unit returns in the same cycle, which the forwarding
of back-to-back updates relies on. Under the port budget of half a period
on each side, that unit's input-to-output path has no time at all.

The detailed router needed far more memory than the rest of the flow,
4 to 11 GB on two threads for units of 10,000 to 27,000 cells, so on a
machine of 24 GB you should lay out one unit at a time (``PNR_JOBS=1``).
Its first iteration left 2,233 violations in ``gdr_doorbell`` and 6,531 in
``gdr_ack_gen``, which the later iterations work down.

Gate-level checks
=================

Two simulations run the netlists that the layout flow writes. The reset
check runs on every unit after its layout, and the top-level check runs one
two-engine test with the netlists of the laid-out units in place of their
RTL.

Reset from X
------------

``make pnr`` calls ``syn/gate_reset.py`` for each unit once its layout is
checked, on the unit's ``6_final.v``, and fails the unit when it fails. The
script reads the ports of the netlist's top module and writes a testbench
that Icarus (``iverilog -g2012``) compiles with the ASAP7 RVT cell models of
the platform (``$FLOW_HOME/platforms/asap7/verilog/stdcell``, read where
they lie) and the macro models of ``dv/models``. Because the cell models
build their flops from UDP tables and the macro models hold their words in
plain arrays, every flop and every RAM word starts at X.

The testbench holds ``rst_n`` low for 16 cycles with every other input at
0, releases it at a falling edge of ``clk`` and keeps every input at 0
afterwards. It samples each control output at every falling edge of the
1,000 cycles that follow, and the check fails when a sample is X or Z.

A control output is one of these:

- an output of one bit,
- a wider output whose last name word (after the last underscore) is
  ``valid``, ``ready``, ``en``, ``enable``, ``busy``, ``irq``, ``ack``,
  ``grant``, ``done``, ``full``, ``empty``, ``stall`` or ``hold``, such as
  the nine-bit ``dma_client_rd_data_valid`` of ``gdr_dma``.

Wider outputs named ``*_req`` are data, because in this engine they carry a
request's fields beside their own ``*_valid``.

You run the check on one netlist with::

    python3 syn/gate_reset.py --unit gdr_doorbell \
      --netlist build/pnr/gdr_doorbell/results/asap7/gdr_doorbell/base/6_final.v \
      --work build/pnr/gdr_doorbell/gate

The work folder receives the testbench (``gate_reset_tb.v``),
``compile.log`` and ``sim.log``. The last line printed is the result, either
``reset from X: N control outputs known after 1000 cycles`` or the control
outputs that were X with the first cycle of each. The exit status is 0 only
on a pass. A missing tool, netlist, ``FLOW_HOME`` or macro model, a port
declaration that the script cannot parse, and a unit without ``clk``,
``rst_n`` or a control output are failures.

Netlists in the two-engine bench
--------------------------------

``syn/gate_top.py`` builds the two-engine bench with the netlists it is
given in place of their units' RTL and runs one test in its CI form. The
default test is ``latency``, because it sends a WRITE from one engine and
its ACK from the other and checks both latency targets exactly, which a
netlist must meet cycle for cycle. You run it on every final layout of
``make pnr`` with::

    make gate-top

or on the netlists you name::

    make gate-top GATE_NETLISTS="build/pnr/gdr_ack_gen/results/asap7/gdr_ack_gen/base/6_final.v"

``GATE_TEST`` names another two-engine test, and ``--bench`` of the script
also takes a unit bench of ``dv/unit``. A netlist is named by its layout
folder (``<unit>/base/<file>.v``) or given as ``<unit>=<path>``. The build
goes to ``build/gate_top/<test>/``, and the last line printed is the result.
The target fails when the build or the test fails.

The netlist keeps the unit's port names, but every struct port is a flat
vector and every unpacked array port is one vector with element 0 in its
top bits. The script therefore renames the netlist's top module to
``<unit>_netlist`` and gives every other module of it the prefix
``gate_<unit>__``, so that the netlists of several units never share a
module name. It then writes a wrapper named ``<unit>`` with the header of
the unit's RTL, which packs the unpacked arrays, connects the rest by name
and stops the elaboration when a port has a different width in the netlist.
The unit's RTL file and its bound checker are left out of the build.

Verilator reads the combinational RVT cell models of the platform, its
``dff.v``, and ``syn/gate_flops.v`` for the two flops that the netlists
use, because the sequential models of the platform are UDP tables. The UDP
tables inside the combinational files are skipped by defining their guard
macros. The bench is built with ``TB_ONLY``, so only the always-built test
files are compiled, and with ``TB_NETLIST``, which leaves out the receive
stall probe because it reads signals inside the units. The model is
compiled at ``-O0``, because the ``-O1`` compile of the part that holds a
netlist was about three times as long as the Verilator front end. Verilator
has no X, so the reset check above covers the state after reset.

A netlist holds the parameter values that ``syn/units.txt`` gives its unit,
which are the engine's. A unit bench that sets other values cannot use it.
The width check stops such a build when the values change a port width, as
with the ``INIT_SOURCES`` of 1 that the ``gdr_regs`` bench gives against
the 7 of the netlist.

Results of the gate-level checks
--------------------------------

The figures below were measured on the synthesis netlists
(``1_2_yosys.v``) of the layout runs on the RTL of commit 8226617, because
no final layout of these units had finished. The reset check was also run
on the final layout of ``gdr_reset_sync``.

.. list-table:: Reset from X on the synthesis netlists
   :header-rows: 1
   :widths: 26 14 60

   * - Unit
     - Control outputs
     - Result
   * - ``gdr_ack_gen``
     - 7
     - Known
   * - ``gdr_completion``
     - 15
     - Known
   * - ``gdr_dma``
     - 11
     - ``dma_axi_wlast`` X in every cycle
   * - ``gdr_doorbell``
     - 9
     - Known
   * - ``gdr_mem_protect``
     - 7
     - Known
   * - ``gdr_pkt_buffer``
     - 3
     - Known
   * - ``gdr_placement``
     - 12
     - Known
   * - ``gdr_rate_limiter``
     - 1
     - Known
   * - ``gdr_rdat_txbuf_share``
     - 1
     - Known
   * - ``gdr_read_atomic``
     - 13
     - Known
   * - ``gdr_read_req``
     - 16
     - ``rdreq_sched_check_have`` X in every cycle
   * - ``gdr_recv_queue``
     - 4
     - Known
   * - ``gdr_regs``
     - 15
     - Known
   * - ``gdr_reset_sync`` (final layout)
     - 1
     - Known
   * - ``gdr_rx_parser``
     - 6
     - Known
   * - ``gdr_timer_wheel``
     - 5
     - Known
   * - ``gdr_tx_framer``
     - 11
     - ``tx_axis_tlast`` X in every cycle

The three outputs that stayed X were driven from flops or RAM read data
without reset. Each is now driven low outside the cycles in which it is
valid (``dma_axi_wlast`` with ``dma_axi_wvalid``, ``tx_axis_tlast`` with
``tx_axis_tvalid``, and ``rdreq_sched_check_have`` in the cycle after a
range check). The check then passed on the synthesis netlist of
``gdr_dma`` (11 control outputs known). The new netlists of
``gdr_tx_framer`` and ``gdr_read_req`` were not checked, because neither
unit was synthesized again. A check took from 1 s to 193 s
(``gdr_read_req``) and at most 1.9 GB (``gdr_read_atomic``).

``latency`` passed on the two-engine bench with the netlist of
``gdr_ack_gen``, with all eight samples at 26 cycles of inline send latency
and 32 cycles of receive latency, and its frame check passed. That build was
compiled at ``-O1`` with 2 jobs on the shared machine and took 2,524 s (622
s in the Verilator front end and 1,886 s of C++), with a peak of 3.1 GB in
one compiler process. The test ran in 17 s. A lint run of the same bench with
the synthesis netlists of 14 units reached 5.6 GB in Verilator before the
kernel stopped it for want of memory, so on a shared machine
``GATE_NETLISTS`` should name a few units at a time.

The unit benches of ``gdr_ack_gen``, ``gdr_completion``, ``gdr_dma`` and
``gdr_timer_wheel`` passed with their netlists, the ``gdr_dma`` bench
through all four unpacked array ports. Each built in 1 to 4 minutes with at
most 0.8 GB.

Results
=======

Each row was measured by ``make synth SYN_TOP=<unit>`` on the working tree.
Slack is setup slack at the slow corner in ps. Cell area excludes macros.

.. list-table:: Synthesis results at the slow corner
   :header-rows: 1
   :widths: 16 9 9 7 9 9 41

   * - Unit
     - Cells
     - Cell area (um²)
     - Macros
     - Worst slack (ps)
     - Failing endpoints
     - Worst path
   * - ``gdr_rsp_seq``
     - 99,135
     - 12,932.6
     - 36
     - −1,250.3
     - 2,979
     - ``ctx_rspseq_exec[2]`` to ``rspseq_ctx_rsp_next[18]``
   * - ``gdr_rx_parser``
     - 56,798
     - 8,135.5
     - 0
     - −247.5
     - 13
     - ``rxbuf_parser_init_done`` to ``rx_axis_tready``
   * - ``gdr_tx_framer``
     - 67,702
     - 8,784.7
     - 10
     - −854.4
     - 909
     - ``ackgen_framer_desc_valid`` to ``resp_framer_desc_ready``
   * - ``gdr_mem_protect``
     - 83,248
     - 11,019.1
     - 64
     - −497.7
     - 4,162
     - ``client_mpt_xlate_req_valid[0]`` to the read address of
       ``u_region_xlate`` (``raddr_in[3]`` of its ``fakeregfile_128x64``)
   * - ``gdr_placement``
     - 63,822
     - 8,468.3
     - 0
     - −387.3
     - 13
     - ``parser_place_progress[5]`` to ``place_rxbuf_rd_valid``
   * - ``gdr_dma``
     - 24,749
     - 2,827.4
     - 0
     - −533.7
     - 18
     - ``client_dma_wr_req_valid[2]`` to ``client_dma_wr_req_ready[8]``
   * - ``gdr_crc32_512``
     - 12,990
     - 1,837.3
     - 0
     - 350.5
     - 0
     - ``in_first_byte[5]`` to ``partial_s1[22]``
   * - ``gdr_read_req``
     - 81,248
     - 10,334.1
     - 8
     - −155.4
     - 1
     - ``retx_rdreq_lookup[14]`` to ``look_entry_q[1]``
   * - ``gdr_sched_ready``
     - 118,376
     - 14,834.9
     - 16
     - −2,403.6
     - 8,998
     - ``ctx_sched_wb_slot[0]`` to ``sched_rate_grant_rd_slot[0]``

The macro area is 8,801.4 um² in ``gdr_rsp_seq``, 2,340.8 um² in
``gdr_tx_framer``, 17,977.3 um² in ``gdr_mem_protect``, 1,872.6 um² in
``gdr_read_req`` and 4,494.3 um² in ``gdr_sched_ready``.

The next table splits the worst slack of each unit by where the path starts
and ends. Only the register-to-register column is independent of the port
budget.

.. list-table:: Worst slack by path kind (ps)
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Register to register
     - Input to register
     - Register to output
     - Input to output
   * - ``gdr_rsp_seq``
     - 144.3
     - −360.9
     - −113.1
     - −1,250.3
   * - ``gdr_rx_parser``
     - 417.6
     - 391.0
     - 183.8
     - −247.5
   * - ``gdr_tx_framer``
     - 501.0
     - −568.6
     - 173.9
     - −854.4
   * - ``gdr_mem_protect``
     - −36.1
     - −497.7
     - −269.9
     - −293.4
   * - ``gdr_placement``
     - 987.7
     - 295.5
     - 87.0
     - −387.3
   * - ``gdr_dma``
     - 909.1
     - 74.1
     - 225.0
     - −533.7
   * - ``gdr_crc32_512``
     - 1,216.7
     - 350.5
     - 820.0
     - none
   * - ``gdr_read_req``
     - 81.2
     - −155.4
     - 29.3
     - none
   * - ``gdr_sched_ready``
     - −345.6
     - −1,926.0
     - −914.8
     - −2,403.6

Failing paths
=============

Every failing path below was found by ``make synth SYN_TOP=<unit>`` at the
slow corner. The RTL has been changed since for the two ``gdr_mem_protect``
paths that say so, and for no other. The owner of each unit decides whether
the path gets a register stage or, for a path between two ports, whether
the units at both ends register it.

.. list-table:: Failing paths
   :header-rows: 1
   :widths: 18 16 66

   * - Unit
     - Kind
     - Path and worst slack
   * - ``gdr_mem_protect``
     - Register to register
     - ``u_xlate.u_miss.busy[7]`` to ``raddr_in[4]`` of the
       ``u_region_xlate`` macro, −36.1 ps. This is the only failing path
       between registers in the units that were run. Changed: the room for
       a new miss entry is now decided a cycle early into a register, from
       the free count and every request that can still take an entry, so
       the miss table no longer reaches the arbiter and the macro address.
   * - ``gdr_mem_protect``
     - Input to register
     - ``client_mpt_xlate_req_valid[0]`` to ``raddr_in[3]`` of the
       ``u_region_xlate`` macro, −497.7 ps. The write data, write address
       and read address pins of ``u_region_xlate`` and ``u_region_rx`` make
       up almost all of the 4,162 failing endpoints.
   * - ``gdr_mem_protect``
     - Register to output
     - ``u_region_xlate.g_macro.read_row[0]`` to
       ``mpt_regs_region_rd_data[174]``, −269.9 ps. The row select of the
       macro read reaches the register port with no register in between.
       Changed: the read data is now registered before the port, so a
       region read answers one cycle later (2 cycles). The register file
       waits for the data valid, and no latency derivation uses this
       read.
   * - ``gdr_mem_protect``
     - Input to output
     - ``client_mpt_xlate_req_valid[0]`` to
       ``client_mpt_xlate_req_ready[1]``, −293.4 ps
   * - ``gdr_rsp_seq``
     - Input to output
     - ``ctx_rspseq_exec`` to all 512 bits of ``rspseq_ctx_rsp_next``,
       −1,250.3 ps. The next context is computed from the context input in
       the same cycle. The stages after execute (bitmap RAM, find-first and
       SACK search) meet timing register to register with 144.3 ps.
   * - ``gdr_rsp_seq``
     - Input to register
     - ``ctx_rspseq_exec[2]`` to the free list of the bitmap pool, whose
       read is the borrow decided at execute, −360.9 ps.
   * - ``gdr_tx_framer``
     - Input to register
     - ``sched_framer_retx_valid`` to ``u_hdr_build.tp_sum_s1[19]``,
       −568.6 ps. The first header stage of ``u_hdr_build``
       (``ipv6_s1``, ``ext_s1``, ``dst_mac_s1``, ``udp_s1``,
       ``tp_sum_s1``, ``ipv4_sum_s1``, ``vlan_tci_s1``) and ``bth_final``,
       ``ipv4_final`` and ``u_job_fifo`` fail from the input handshakes.
   * - ``gdr_tx_framer``
     - Input to output
     - ``ackgen_framer_desc_valid`` to ``resp_framer_desc_ready``,
       −854.4 ps, and ``framer_txbuf_rd_cell``
   * - ``gdr_rx_parser``
     - Input to output
     - ``rxbuf_parser_init_done`` to ``rx_axis_tready``, −247.5 ps. The
       other failing ports are ``parser_rxbuf_alloc_ready``,
       ``parser_rxbuf_link_valid`` and ``parser_rxbuf_link_next``.
   * - ``gdr_placement``
     - Input to output
     - ``parser_place_progress[5]`` to ``place_rxbuf_rd_valid``, −387.3 ps.
       ``place_rxbuf_rd_cell``, ``ctx_place_drop_ready`` and
       ``rspseq_place_req_ready`` fail from inputs as well.
   * - ``gdr_read_req``
     - Input to register
     - ``retx_rdreq_lookup[14]`` to ``look_entry_q[1]``, −155.4 ps. The
       lookup compares the QPN and PSN with all 64 entries and encodes the
       match in the cycle it is taken.
   * - ``gdr_dma``
     - Input to output
     - ``client_dma_wr_req_valid[2]`` to ``client_dma_wr_req_ready[8]``,
       −533.7 ps, and ``client_dma_rd_req_valid`` to
       ``client_dma_rd_req_ready``, −494.0 ps. The ready of each client
       depends on the valid of every client through the arbiter.
   * - ``gdr_sched_ready``
     - Register to register
     - ``evict_slot[2]`` to the read enable of a ``u_head`` tile, −345.6 ps.
       The slot under eviction is masked out of the ready vector, which
       feeds the second stage of the turn picker, the turn take and the
       read enable of the 16 tiles of the head RAM in one cycle.
   * - ``gdr_sched_ready``
     - Input to register
     - ``ctx_sched_wb_slot[0]`` to the read enable of a ``u_head`` tile,
       −1,926.0 ps. A write-back that finds its QP ready reads its flags
       at the written slot, decides the bypass and starts the turn read in
       the same cycle.
   * - ``gdr_sched_ready``
     - Register to output
     - ``block[693]`` to ``sched_ctx_pin_set``, −914.8 ps, through the
       second stage of the pin picker and the read of ``desired`` at the
       picked slot
   * - ``gdr_sched_ready``
     - Input to output
     - ``ctx_sched_wb_slot[0]`` to ``sched_rate_grant_rd_slot[0]``,
       −2,403.6 ps, the bypass path to the rate limiter's read address.
       Most of its delay is unbuffered fanout before placement. The
       one-hot bit of the write-back slot's lower index drives 224 pins in
       the 32 slot groups (964 ps), and the read address drives 22 pins (578 ps),
       because ABC buffers inside a module only.

Slow units
==========

``gdr_ctx_cache`` and ``gdr_send_sched`` did not finish at first. Each was stopped
after 15 minutes in the ABC mapping step of Yosys, on a machine shared with
other builds, so neither has figures yet. Most of their logic sits in four
submodules, which were read and then run through the generic part of Yosys
alone (``synth -flatten -noabc`` on ``read_slang -DGDR_ASAP7_MACROS``, with
the macros as black boxes). The cell counts below are generic gates before
technology mapping, so they show size, not timing.

.. list-table:: Generic size of the slow submodules
   :header-rows: 1
   :widths: 20 11 11 11 47

   * - Submodule
     - Cells
     - Multiplexers
     - Flops
     - Structure that makes it large
   * - ``gdr_sched_ready``
     - 116,279
     - 41,674
     - 11,936
     - Eleven state vectors of 1,024 slot bits in flops, several of them
       written at up to four slot indices a cycle, and three
       1,024-bit find-first pickers fed by a combination of eight of them
   * - ``gdr_ctx_pending``
     - 71,680
     - 53,240
     - 9,569
     - The pending list of each of the 16 miss entries reads
       ``next_index[head[entry]]`` for itself, which is 16 reads of a
       256-entry flop array, and two 256-deep priority chains find the
       lowest and highest free pool entries
   * - ``gdr_ctx_victim``
     - 47,824
     - 18,856
     - 4,298
     - The LRU order of all 256 sets is in flops, and every set compares
       the set of three touch ports with its own index and applies up to
       three LRU updates in series. The dirty and scheduler-pin bits of
       all 1,024 slots are read through 1,024-to-1 multiplexers
   * - ``gdr_sched_wqe_buf``
     - 13,016
     - 7,693
     - 1,903
     - Two 256-deep priority chains over the free map pick the lowest and
       highest free WQE entries

The proposed changes keep the behaviour and the latencies of each unit:

* ``gdr_ctx_victim``: keep the LRU order in the word of the tag RAM, as
  the RAM table of *Geldrop-RDMA Architecture* already lists it, read it
  with the tags and write it back with the touch. Forward the last write
  to a read of the same set. Keep the dirty and pin bits in a
  ``gdr_ram_1r1w`` read one stage ahead of the victim search.
* ``gdr_ctx_pending``: only one list is popped a cycle, so read
  ``next_index[head[pop_miss]]`` once from a ``gdr_ram_1r1w``, and hand out
  free pool entries from a FIFO of free indices filled after reset instead
  of the two priority chains.
The context cache and the send scheduler were changed differently (see
`Context cache`_ and `Send scheduler`_).

Whole engine
============
``ABC_AREA=1 make synth`` ran to completion on the RTL of commit 3a59f3e.
It keeps the hierarchy
(``SYNTH_HIERARCHICAL = 1``) and uses ABC's area script, because earlier runs
with the speed script spent over three hours in ABC and were stopped without
a netlist. The area script maps for area, so its slack is worse than a speed
mapping would give. Yosys took 42 minutes with a peak of 5.4 GB, and the
timing step 24 minutes with a peak of about 11.9 GB, with simulator builds
sharing the machine. The RTL changes since that commit were not
synthesized.

.. list-table:: Whole-engine timing before placement, slow corner, area mapping
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Standard cells, cell area
     - 2,390,096, 313,702.4 um²
   * - Macros, macro area
     - 1,146, 308,236.5 um²
   * - Worst setup slack
     - −2,102.7 ps, register to register, from the cache's slot report
       ``u_ctx_cache/u_victim/ctx_sched_slot`` to the read enable of a
       ``u_grant`` tile of the rate limiter
   * - Total negative slack
     - −16,919,180.8 ps
   * - Failing endpoints
     - 40,779
   * - Input to register, register to output
     - +352.5 ps, +95.6 ps
   * - Input to output
     - No such path

The timing step counts the failing endpoints with the timer's own count and
groups them by the instance below the top that holds them, with the worst
path of each group written in full to ``syn_unit_paths.rpt`` and the count
by submodule to ``syn_units.rpt`` (both in
``reports/asap7/gdr_engine/base/``). Instances that Yosys flattened into
the top keep a dotted name (``u_tx_buffer.u_data_ram``), and a tile of a
RAM wrapper is named by its row. The worst paths of the three groups at the
top of the table start at a register that drives a wide array of macro
tiles or flops with no buffer tree, so most of their delay is fanout that
placement buffers. The retransmission unit's ``exec_post``, the request
table's range walk and the path through the transmit buffer share are deep
logic that only an RTL change shortens.

.. list-table:: Failing endpoints of the whole engine by top-level instance
   :header-rows: 1
   :widths: 20 10 10 30 30

   * - Instance
     - Failing endpoints
     - Worst slack (ps)
     - Worst path start
     - Worst path end
   * - ``u_rate_limiter``
     - 606
     - −2,102.7
     - ``u_ctx_cache/u_victim/ctx_sched_slot[0]``
     - ``u_rate_limiter/u_grant tile row 0``
   * - ``u_tx_buffer.u_data_ram``
     - 1,089
     - −2,052.2
     - ``u_tx_buffer.u_link_ram tile row 6``
     - ``u_tx_buffer.u_data_ram tile row 1``
   * - ``u_send_sched.u_ready``
     - 2,365
     - −2,041.0
     - ``u_ctx_cache/u_victim/ctx_sched_slot[0]``
     - ``u_send_sched.u_ready/u_head tile row 0``
   * - ``u_tx_buffer.u_link_ram``
     - 139
     - −1,749.0
     - ``u_tx_buffer.u_link_ram tile row 6``
     - ``u_tx_buffer.u_link_ram tile row 1``
   * - ``u_retx``
     - 5,697
     - −1,635.8
     - ``u_ctx_cache/u_pipe_b/exec_op[445]``
     - ``u_retx/u_exec/exec_post[459]``
   * - ``u_ctx_cache``
     - 8,761
     - −1,419.4
     - ``u_ctx_cache/u_pipe_a/s2_slot[5]``
     - ``u_ctx_cache/u_miss/u_entry/wr_qpn[167]``
   * - ``u_tx_framer``
     - 902
     - −1,330.8
     - ``u_tx_buffer.u_link_ram tile row 6``
     - ``u_tx_framer/framer_txbuf_free_cell[5]``
   * - ``u_regs``
     - 3
     - −1,206.8
     - ``u_ctx_cache/u_pipe_a/s2_slot[5]``
     - ``u_regs/count_incr_q[60]``
   * - ``u_read_req``
     - 867
     - −1,183.8
     - ``u_read_req/u_resp/u_range_walk/cursor_q[3]``
     - ``u_read_req/u_resp/u_range_walk/start_q[1]``
   * - ``u_mem_protect.u_region_xlate``
     - 257
     - −1,092.3
     - ``u_read_atomic/u_atomic/head[0]``
     - ``u_mem_protect.u_region_xlate tile row 5``
   * - ``(top level)``
     - 67
     - −884.1
     - ``u_tx_buffer.u_free_list.count[3]``
     - ``u_tx_buffer.u_free_list.g_ram.ram_rd_ptr[7]``
   * - ``u_read_atomic``
     - 3,256
     - −835.6
     - ``u_tx_buffer.u_free_list.count[3]``
     - ``u_read_atomic/u_read/u_cell_q/g_ram.u_ram tile row 0``
   * - ``u_tx_buffer.u_free_list.g_ram.u_ram``
     - 96
     - −830.9
     - ``u_tx_buffer.u_free_list.count[3]``
     - ``u_tx_buffer.u_free_list.g_ram.u_ram/g_macro.g_staged.stage_addr[18]``
   * - ``u_txbuf_share``
     - 1,035
     - −638.1
     - ``u_tx_buffer.u_free_list.count[3]``
     - ``u_txbuf_share/owned[1001]``
   * - ``u_rx_buffer.u_data_ram``
     - 65
     - −588.3
     - ``u_rx_buffer.u_link_ram tile row 6``
     - ``u_rx_buffer.u_data_ram tile row 1``
   * - ``u_rsp_seq``
     - 2,435
     - −499.6
     - ``u_ctx_cache/u_pipe_a/exec_op[310]``
     - ``u_rsp_seq/u_recv_exec/recv_rq_fetch[100]``
   * - ``u_send_sched.u_buf``
     - 845
     - −469.5
     - ``u_retx/u_holes/holes_post[364]``
     - ``u_send_sched.u_buf/avail[8]``
   * - ``u_send_sched.u_fetch``
     - 4,417
     - −454.1
     - ``u_read_req/u_resp/check_entry_q[2]``
     - ``u_send_sched.u_fetch/u_retx_out/g_ram.u_ram tile row 0``
   * - ``u_send_sched.u_fill``
     - 5,151
     - −409.1
     - ``u_tx_buffer.u_free_list.count[3]``
     - ``u_send_sched.u_fill/u_rec_q/g_ram.u_ram tile row 0``
   * - ``u_rx_buffer.u_link_ram``
     - 9
     - −322.2
     - ``u_rx_buffer.u_link_ram tile row 6``
     - ``u_rx_buffer.u_link_ram tile row 1``
   * - ``u_send_sched.u_front``
     - 1,019
     - −271.1
     - ``u_tx_buffer.u_free_list.count[3]``
     - ``u_send_sched.u_front/vaddr_low_s1[25]``
   * - ``u_doorbell``
     - 1,103
     - −265.6
     - ``u_retx/u_holes/holes_post[364]``
     - ``u_doorbell/u_sq_out/out_data[380]``
   * - ``u_send_sched.u_table``
     - 18
     - −189.6
     - ``u_send_sched.u_ready/evict_slot[4]``
     - ``u_send_sched.u_table/u_state tile row 0``
   * - ``u_send_sched.u_merge``
     - 561
     - −149.2
     - ``u_retx/u_holes/holes_post[364]``
     - ``u_send_sched.u_merge/send_in_pipe[6]``
   * - ``u_timer_wheel``
     - 5
     - −114.1
     - ``u_retx/u_holes/holes_post[364]``
     - ``u_timer_wheel/u_expiry_fifo.in_ready``
   * - ``u_placement``
     - 7
     - −21.1
     - ``u_rx_buffer.u_link_ram tile row 2``
     - ``u_placement/u_mover/place_rxbuf_free_cell[3]``
   * - ``u_mem_protect.u_rx_check``
     - 3
     - −18.2
     - ``u_retx/u_holes/holes_post[364]``
     - ``u_mem_protect.u_rx_check/u_out/in_ready``
   * - ``u_send_sched.u_rereq``
     - 1
     - −8.1
     - ``u_retx/u_holes/holes_post[364]``
     - ``u_send_sched.u_rereq/in_pipe[2]``

The whole engine therefore misses the 533 MHz clock before placement by
more than one period. The run before it (next section) was killed in its
timing step, and this one is the second attempt at the clock, so the miss
is listed as a known issue with this figure.

Earlier runs
------------

The run before, on the RTL of commit 532e016, was killed by the kernel for want of
memory in its timing step (OpenROAD 11.8 GB beside two simulator builds),
after it had printed −2,367.1 ps register to register (the ready set's
``evict_slot`` to a ``u_grant`` tile), −15,561,399.8 ps total, 2,356,930
cells and 1,146 macros. The complete run before that, on the RTL of an
earlier version's start, gave 2,232,875 cells, 1,145 macros, −2,413.5 ps
register to register (pipeline B's write-back ``u_ctx_cache/u_pipe_b/wr_dyn``
through the ready set's bypass to a ``u_grant`` tile), −17,324,264.3 ps
total and 33,978 failing endpoints, with ports within their budget.

Before those, a run on the RTL after the READ response table's pick tree
(``ABC_AREA=1 make synth``), gave 2,202,779 cells, 1,135 macros, −2,219.1 ps
register to register (the ready set's ``evict_slot`` to the rate limiter's
``u_grant`` tiles) and −15,932,892.0 ps total negative slack. Its count of
failing endpoints was not measured, because the kernel stopped OpenROAD for
want of memory while it listed them. The run before that, on the RTL before
the pick tree, gave 2,182,061 cells, −6,785.0 ps register to register in the
READ response table's release scan, −20,083,141.9 ps total and 31,799
failing endpoints.


One run of ``make synth SYN_TOP=gdr_engine`` was made on an earlier
version of the RTL, before the READ and atomic units, the bitmap pools and
the rate limiter were added. Yosys finished after two hours, 84% of them in
ABC. The first timing step was stopped by the kernel (signal 9) while it
read the netlist, because the shared machine had run out of memory. The
same target was run again on the unchanged RTL once memory was free, which
skipped Yosys and timed the netlist (peak 3.1 GB in OpenROAD).

.. list-table:: Whole-engine timing before placement, slow corner
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Standard cells, cell area
     - 1,155,699, 151,420.9 um²
   * - Macros, macro area
     - 819, 222,141.9 um²
   * - Worst setup slack
     - −4,801.3 ps, register to register
   * - Total negative slack
     - −39,773,771.4 ps
   * - Failing endpoints
     - 43,812
   * - Input to register, register to output
     - +93.9 ps, +134.7 ps
   * - Input to output
     - No such path

The 3,000 worst failing endpoints fall into four groups, listed by a
``find_timing_paths`` query on the same netlist:

.. list-table:: Worst failing paths of the whole engine
   :header-rows: 1
   :widths: 14 10 76

   * - Slack (ps)
     - Endpoints
     - Path
   * - −4,801.3
     - 2,528
     - ``u_ctx_cache.u_pipe_b.s2_slot`` to the write address of the macros of
       pipeline B's REQ bank (``u_dyn_bank``)
   * - −2,613.0
     - 448
     - ``u_rx_buffer.u_link_ram`` read row to the write address of the
       receive cell data macros
   * - −1,787.2
     - 9
     - ``u_ctx_cache.u_pipe_b.s2_slot`` to the counter block in ``u_regs``
   * - −1,612.4
     - 15
     - ``u_timer_wheel.u_entry_ram`` read row to the write address of its
       own macros

Each of the three worst groups is one registered address that drives
every macro tile of a wide array with no buffer tree, because the netlist
has no placement yet: the REQ bank of 1,024 by 1,024 bits is 128
``fakeregfile_128x64`` tiles, and the receive cell data 64 tiles. The
same run also times the ports inside the budget of half a period, unlike
the unit runs, whose port paths fail. The RTL changes made for these
groups are described in `Changes for the whole-engine paths`_.

.. list-table:: Whole-engine netlist before placement
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells, macros included
     - 1,156,518
   * - Macros
     - 650 ``fakeregfile_128x64`` and 169 ``fakeregfile_64x64``
   * - Area, macros included
     - 369,048.9 um²
   * - Area of sequential cells
     - 61,533.4 um² (16.7%)
   * - Flops with asynchronous reset, flops without reset
     - 22,474, 145,443
   * - Peak memory of Yosys
     - 4.4 GB

Most of the two hours went to ABC, which is also where the two slow units
stopped when they were run alone. The other
units (``gdr_ack_gen``, ``gdr_completion``, ``gdr_doorbell``,
``gdr_pkt_buffer``, ``gdr_regs``, ``gdr_retx`` and ``gdr_timer_wheel``)
were not run alone.

Placement, routing and hold timing (``make pnr``) were not run. The
figures above come from a netlist without placement, wires or clock tree,
so they show logic depth and port budgets, not the final slack.

A second run of ``make synth SYN_TOP=gdr_engine``, on the RTL with the READ
and atomic units, stopped in Yosys, because the flow refuses an inferred
flop array over ``SYNTH_MEMORY_MAX_BITS``, which defaults to 4,096 bits.
Three arrays were over it: the work queue of ``gdr_rate_limiter``
(``work_q``, 16 entries of 535 bits), the work queue of ``gdr_rsp_sack``
(2 entries of 2,080 bits) and the owner table of ``gdr_rsp_track``
(``owner_q``, 256 entries of 16 bits). The limit was raised to 16,384 bits
for the runs that followed. The two work queues are now one register per
stage and the owner table a register file with reset, which synthesis does
not infer as memories, so the flow's default limit applies again. An
elaboration of the current RTL in Yosys (``proc`` and ``memory_collect``,
without the macro mapping) finds no inferred memory outside the RAM
wrappers larger than 3,760 bits (the send scheduler's execute queue). The
flow's own memory check at the default limit has not yet run on this RTL.

The rate limiter's stages are now written as one register per stage, so
its work queue is no longer an array. Yosys (``read_slang``, ``proc`` and
``memory_collect`` on ``gdr_rate_limiter`` alone) then finds five
memories in it: the three RAM wrappers, which the ASAP7 build maps to
macros, the insert queue (4 entries of 42 bits) and the fire queue (8
entries of 10 bits).

The run was started again with the new limit, and the kernel stopped Yosys
for lack of memory after 1 hour 36 minutes in ABC (peak 6.2 GB), while
other builds shared the machine. It was not repeated. The whole-engine
figures on this page are therefore those of the earlier RTL, and the
current RTL, with the READ and atomic units and the changes below, has no
whole-engine run.

A third run, with ``SYNTH_HIERARCHICAL = 1`` so that ABC maps each module
alone, was started on a version of this RTL (before its READ, SEND,
selective-acknowledgment and throughput changes) with nothing else
building for its first minutes, and it shared the machine with Verilator
builds after that. Yosys reached technology mapping within an hour and
mapped 190 modules in alphabetical order, the context cache's among them,
in about two hours more. After 3 hours 15 minutes it was still in ABC on
``gdr_sched_ready``, the send scheduler's ready set, which had been in ABC
for over 20 minutes. ``gdr_send_sched``, which holds it, did not finish
synthesis alone either. The run was stopped there without a netlist when
this version was landed (peak memory 5.2 GB), so there is still no
whole-engine timing figure on the current RTL. The ready set has been
restructured since (see `Send scheduler`_).

Changes for the whole-engine paths
==================================

The RTL was changed for every group of the whole-engine run. Neither the
clock nor the constraints were touched, and no unit latency changed, so the
latency derivation of *Geldrop-RDMA Architecture* holds as it is.

RAM write staging
-----------------

The three groups that end at macro pins had one cause in ``gdr_ram_1r1w``.
A write went to the tiles in the cycle it arrived unless the write buffer
had to drain, and whether it drained depended on a compare with the read
address of the same cycle. The select of that choice, and the address and
data behind it, drove the write pins of every tile. In the REQ bank the
read address (``s2_slot``) thus reached 128 tiles, in the receive cell data
the link read of the cell walk reached 64 tiles, and in the timer wheel the
entry read of the list walk reached its own tiles.

On the fakeregfile tiles every whole-word write is now held in a register
for one cycle and written from there. The register's address and enable
are kept once per row of tiles and loaded only for the row that the write
selects, so each copy drives the 16 tiles of one row at most, and Yosys
cannot merge the copies. The write pins see flops only. A read of the held
address skips the macro and takes the held word, so a tile never reads and
writes one address in one cycle. The read latency stays one cycle. The one
array with byte strobes, the fill requests of ``gdr_ctx_dma`` (16 words in
one row of 16 tiles), keeps the write buffer, because a partial word cannot
be served from the register alone.

The read address still goes to the read pins of every tile without a
register, because a register there would add a cycle to every read. In the
REQ bank each low bit of ``s2_slot`` therefore still drives 128 read
address pins, a fanout that placement must buffer. The unit bench
``ram_macro`` covers the staged writes on a RAM of three rows
(``make test TESTS=ram_macro``).

Counter events
--------------

The hit and miss flags of pipeline B reached the counter accumulators of
``gdr_regs_counters`` in the cycle they were decided. ``gdr_regs`` now
registers every counter event before the counter array. A register read
therefore returns the events raised up to the cycle before its address is
accepted.

Context cache
-------------

Two submodules of ``gdr_ctx_cache`` were rewritten so that the unit
synthesizes, each without a change of behaviour:

* ``gdr_ctx_pending`` finds the lowest and highest free pool entries by
  isolating the lowest set bit of the free map and of its reverse
  (``x & (~x + 1)``), which maps to a prefix tree, instead of two 256-deep
  priority chains. The next link of a list is read once, for the list that
  is popped, instead of once for each of the 16 lists.
* ``gdr_ctx_victim`` reads the LRU order of the set of each touch port
  once, applies the touches in port order (pipeline A, pipeline B, then the
  victim decision) and writes the touched sets only. Before, every one of
  the 256 sets compared itself with the three ports and applied up to three
  updates in series.

Each rewrite was proven equal to the RTL before it with Yosys
(``equiv_make``, ``equiv_simple -seq 2`` and ``equiv_induct -seq 2`` on
both versions after ``proc`` and ``flatten``): all 13,842 equivalence
points of ``gdr_ctx_pending`` and all 4,685 of ``gdr_ctx_victim`` were
proven. The unit bench ``ctx_cache`` passes on the result. The generic
size below was measured like the table of `Slow units`_ (``synth -flatten
-noabc`` after ``read_slang -DGDR_ASAP7_MACROS``, macros as black boxes).

.. list-table:: Generic size before and after the rewrite
   :header-rows: 1
   :widths: 22 26 26 26

   * - Submodule
     - Cells
     - Multiplexers
     - Flops
   * - ``gdr_ctx_pending``
     - 71,680 to 40,410
     - 53,240 to 17,959
     - 9,569 to 9,539
   * - ``gdr_ctx_victim``
     - 47,824 to 35,101
     - 18,856 to 16,278
     - 4,298 to 4,305

``make synth SYN_TOP=gdr_ctx_cache`` was run with the ``gdr_ctx_pending``
rewrite and the RAM write staging in place, before the ``gdr_ctx_victim``
rewrite. The target finished. Yosys took 42 minutes on the shared
machine, 17 of them in ABC, with a peak of 1.4 GB, and the timing step
took 65 minutes, most of it in the searches for the worst path of each
kind and in the list of failing endpoints. The victim rewrite has not been
through this target yet.

.. list-table:: ``make synth SYN_TOP=gdr_ctx_cache``, slow corner
   :header-rows: 1
   :widths: 34 66

   * - Figure
     - Value
   * - Standard cells, cell area
     - 341,081, 44,702.8 um²
   * - Macros, macro area
     - 500, 136,702.7 um²
   * - Worst setup slack
     - −2,634.5 ps, ``u_pipe_a.s2_slot[2]`` to the output
       ``ctx_regs_writeback``
   * - Total negative slack
     - −7,090,618.5 ps
   * - Register to register
     - −1,850.6 ps, ``u_pipe_a.s2_slot[2]`` to ``u_miss.wr_qpn[183]``
   * - Input to register
     - −209.6 ps, ``pa_client_op[2794]`` to the read enable of a tile of
       ``u_pipe_a.u_tags``
   * - Register to output
     - −2,634.5 ps, ``u_pipe_a.s2_slot[2]`` to ``ctx_regs_writeback``
   * - Input to output
     - −824.1 ps, ``pa_client_op[2794]`` to ``pa_client_ready[4]``
   * - Failing endpoints
     - 4,815

Most failing endpoints are flops of ``gdr_ctx_victim``: the LRU order
(2,048) and the dirty bits (1,024), which the old victim RTL of this run
updates from the stage-2 slots in every set. No write pin of a macro
fails. The REQ banks (``u_dyn_bank``) now fail only at the read enables
of their tiles, −1,520.2 ps, on the path from ``s2_slot`` through the
unbuffered read address and the compare with the staged write. The same
bank failed at −4,801.3 ps at its write pins in the whole-engine run.

Send scheduler
--------------

The ready set ``gdr_sched_ready`` keeps 14 flags for each of the 1,024
cache slots in flops. Before the change each flag was written as
``flag[slot]`` at up to five slot indices a cycle and read as ``flag[slot]``
at 16 places. Yosys builds a 1,024-output demultiplexer for each write, a
chain of one multiplexer per write for every flag bit, and a 1,024-to-1
multiplexer tree for each read, whose low select bits drive 512 multiplexers
each. All of it sat in one module, which ABC maps as one network. The
priority chains over 256 free entries in ``gdr_sched_wqe_buf`` were a
smaller case of the same kind.

The first attempt kept one module and wrote each flag through a write mask
decoded once per slot index. It had more generic cells than before, and
``make synth SYN_TOP=gdr_sched_ready`` was still in ABC on the ready set
after 50 minutes with the machine at a load of about 30, so it was stopped.
The size of the one module, not the multiplexers alone, set the ABC time.

The ready set now updates its flags in 32 instances of
``gdr_sched_ready_slots``, one for each group of 32 slots. Each slot index
is decoded once into the one-hot of its bits 4:0, which every group shares,
and one hit bit per group from bits 9:5. A group forms the next value of
its flags, its ready and wanted bits and the flags read at the write-back,
direct, eviction, turn and pin slots, and the parent ORs the 32 read bits
of each kind. The flag registers stay in ``gdr_sched_ready`` under their
names. Synthesis keeps each group as a module of its own, so ABC maps 32
small blocks instead of one module of about 140,000 generic cells. Every rule that
orders two events at one slot (a write-back and a flush, a turn and a done,
a fence and a write-back) is kept. Nothing changed at the ports or in
latency. The unit bench ``send_sched`` passes on the result. A Yosys
equivalence run of the ready set before and after (``equiv_make`` and
``equiv_simple -seq 2`` after ``proc``, ``flatten``, ``memory`` and
``async2sync``, with ``gdr_ram_1r1w`` as a black box) proved 19,514 of its
24,149 equivalence points and disproved none before its 30-minute time-out
stopped it, so it is not a proof of the whole module.

``gdr_sched_wqe_buf`` now finds its lowest and highest free entries by
isolating the lowest set bit of the free map and of its reverse, as
``gdr_ctx_pending`` does. A SAT miter of the old and new pick over every
256-bit free map, run in Yosys (``miter -equiv`` and ``sat -verify``),
found no difference.

.. list-table:: ``gdr_sched_ready`` before and after
   :header-rows: 1
   :widths: 28 24 24 24

   * - Figure
     - Before
     - Write masks, one module
     - 32 slot groups
   * - Generic cells
     - 141,536
     - 186,639
     - not measured
   * - Generic multiplexers
     - 50,392
     - 36,072
     - not measured
   * - Generic flops
     - 15,731
     - 15,731
     - not measured
   * - Mapped cells
     - none
     - none
     - 118,376, of them 35,308 in the parent and 1,914 in each group
   * - ``make synth SYN_TOP=gdr_sched_ready``
     - not run alone (see `Whole engine`_)
     - stopped in ABC after 50 minutes
     - 8 minutes 15 seconds, 5 minutes of them in Yosys, peak 0.43 GB

``make synth SYN_TOP=gdr_send_sched``, which holds the ready set, the
split transmit fill and the new pick of ``gdr_sched_wqe_buf``, finished its
Yosys step in 27 minutes 22 seconds with a peak of 1.04 GB on the shared
machine. Its timing step was stopped after 38 minutes without a result, so the unit has
no timing figures yet.

Generic figures come from ``synth -flatten -noabc`` after ``read_slang
-DGDR_ASAP7_MACROS`` with the macros as black boxes, as in `Slow units`_.
The before column is the RTL this work started from, whose ready set had
grown since the 116,279 cells of that table. Mapped cells are from the
run's ``synth_stat.txt``, and its timing is in `Results`_ and `Failing
paths`_.

What stays open
---------------

* The worst paths of ``gdr_ctx_cache`` start at the stage-2 slot of a
  pipeline and run through the decision stage of ``gdr_ctx_victim``. That
  stage compares the slot of each of the four ways with the ten pipeline
  pins and the 16 miss-entry pins, picks the way, and writes the miss entry,
  the tags and the result flags in the same cycle, about 3.6 ns of logic.
  The same logic feeds the evict and write-back flags that ``gdr_regs``
  counts. Registering the counter events moved the end of that path into a
  flop of ``gdr_regs`` but did not shorten it. From the register-to-output
  path of the unit run (3.6 ns to the port), the counter group of the
  whole-engine run will stay near −1.7 ns until the pin compare moves a
  stage earlier, against the pipelines' stage-1 slots.
* The read address of ``gdr_ram_1r1w`` still drives the read pins of every
  tile, and the compare with the staged write now sits in front of the read
  enables. In the unit run this is also the input-to-register path to
  ``u_pipe_a.u_tags`` (−209.6 ps inside a port budget of half a period).
* The staged writes and the counter register have not been through a
  whole-engine run, and no figure on this page comes from a whole-engine
  netlist with them.
* The read address of the REQ banks fans out to 128 tiles and to the
  compare in front of their read enables, and fails at −1,520.2 ps in the
  unit run. A copy of ``s2_slot`` per row of tiles, loaded one stage
  earlier in ``gdr_ctx_pipe``, would remove that fanout without adding a
  cycle.
* The other units named in the whole-engine groups (``gdr_pkt_buffer``,
  ``gdr_timer_wheel``, ``gdr_regs``) were not synthesized alone, because
  the context cache run took the time.
