Sullana-XBAR synthesis
======================

We synthesize the block at the slow corner of ASAP7 (RVT cells, SS
libraries) against the specification's clock of 575 MHz, a period of
1739 ps. The default build (RADIX 64, DATA_W 128, CELL_BEATS 8,
NUM_CLASSES 4, ITERATIONS 4, ING_CELLS 128, EGR_CELLS 256, MAX_PKT_BYTES
9216) is too large to synthesize flat on a shared machine: the tile array
alone has 4,096 tiles of about 2,500 cells. ``make synth`` therefore works
bottom-up. tools/README.rst names the tool behind each step and the files it
writes.

Flow
----

``make synth`` runs these syntheses, each at the default parameters unless
the table says otherwise. The tile array needs no model of another unit and
takes about as long as the default build, so it starts first and
runs beside them on ``SYNTH_BESIDE_THREADS`` threads (``SYNTH_THREADS``
unless given). The array's 5.7 GB and the default build's 6.6 GB (Results)
can then be held at once.
The others run one after the other, because ``sxb_top`` reads the models
that the runs before it write.

========== ================================ ==================================
Run        Contents                         Used as
========== ================================ ==================================
sxb_tile   one tile                         figures only
sxb_ing    one ingress port                 black box in sxb_top
sxb_voq    one input buffer                 black box in sxb_top
sxb_egr    one egress port                  black box in sxb_top
sxb_xbar   the crossbar                     black box in sxb_top
sxb_seq    the sequencer                    figures only
sxb_csr    the register block               figures only
sxb_xpt    the tile array at RADIX 64       grant and accept steps against
                                            port budgets
sxb_top    the default build                paths between the units, grant
                                            and accept steps in place
========== ================================ ==================================

Two ways of building a unit once are used. After each of the runs of
``sxb_ing``, ``sxb_voq``, ``sxb_egr`` and ``sxb_xbar``, the unit's netlist is
written out as one Liberty cell: a setup check at every input, a delay from
the clock or through the unit to every output, and the load of every pin.
The default build reads that cell in place of the unit's RTL, so it holds
64 black boxes of each per-port unit. The per-port units have a ``PORT_ID``
parameter, which only changes a constant compare, and the model of port 0
stands for every port.

The tile cannot be a black box, because synthesis puts no buffers on nets
that go into black boxes. With the tile as a model, every row and column
broadcast of the array stayed one cell driving 64 tiles with a slew of
2.5 ns, and the grant step came out 3.2 ns short. The tile is therefore
built once inside the ``sxb_xpt`` and ``sxb_top`` runs, for the tightest of
its places, and the array around its 4,096 instances is built and timed
flat. A path that leaves a tile, runs through a column prefix tree and comes
back into a tile is timed in full. No logic moves across the tile's ports,
so such a path is somewhat slower than in a flat build.

Every run is limited to 10 GB of resident memory and 120 minutes
(``SYNTH_MAX_GB``, ``SYNTH_MAX_MINUTES``). A run that reaches a limit, or is
killed, fails the target, so a figure in this page always comes from a run
that finished. ``make synth-NAME`` reruns one step, and ``sxb_top`` needs
the models of its units in ``build/synth/`` first.

Note that the netlist of ``sxb_top`` holds black boxes. It serves timing
only, and a netlist for layout needs the unit netlists joined to it, one
``sxb_ing`` and ``sxb_voq`` per port.

Constraints
-----------

``syn/sxb.sdc`` holds the synthesis constraints:

=========================== =================================================
Constraint                  Value
=========================== =================================================
clock ``clk``               1739 ps, 50 ps uncertainty
input and output delay      33% of the period at most, 2% at least
reset ``rst_n``             not timed (false path)
fan-out limit               16
input drive, output load    ``BUFx2_ASAP7_75t_R``, 2 fF
=========================== =================================================

Only data pins are timed before placement. The reset reaches every register
and gets its buffer tree in layout, so its recovery paths are left to the
timing after layout. Without the fan-out limit, synthesis leaves the row and
column broadcasts unbuffered and its path reports show nets of a hundred
loads with slews near 1 ns, which layout would never build.

Reading the figures
-------------------

Every slack in the tables is a worst slack from the synthesis path report:
ideal clocks, wire loads by fan-out and no placement. The layout estimate of
a run adds a clock tree, wires of a rough placement and port buffers. In the
runs that hold the whole array (over 10 million cells) it leaves out the
paths that cross the tile's ports, and in ``sxb_top`` the paths through the
black boxes are timed by their models in the path report only.

The grant step is every path that ends at a grant register of a tile
(``garb_uc_q``, ``garb_mc_q``, ``garb_hold_q``), the accept step every path
that ends at an accept register (``aarb_acc_uc_q``, ``aarb_acc_mc_q``), the
keys every path into the grant keys loaded for the next grant step
(``garb_therm_q`` and the key registers), and the snapshot every path into
the tile registers loaded at the snapshot. A
unit's register-to-register slack is the worst path that starts and ends at
registers of the run, so for ``sxb_top`` it covers the paths between units
outside the black boxes. A unit synthesized alone sees 33% of the period
outside every port, which is a budget, so its failing paths from inputs are
real only if the driving unit is that late.

Results
-------

Every figure below comes from the RTL of commit ``050ef7d``. The runs were
started one after the other as ``make synth-NAME`` (and
``synth-model-NAME`` for the four models) with ``SYNTH_THREADS=4``, in the
order of ``make synth`` but with the array last instead of beside the
others, and beside the layout runs of ``make pnr``. ``sxb_top``
took 6.2 minutes and 6.6 GB, and ``sxb_xpt`` 4.9 minutes and 5.7 GB.

======== ========== ========= ===== ======== ======= ====
Run      Cells      Registers Worst Layout   Minutes Peak
                              slack estimate         GB
                              (ps)  (ps)
======== ========== ========= ===== ======== ======= ====
sxb_tile 2,418      239       -67   +2       0.0     0.0
sxb_ing  7,492      1,974     +17   +58      0.0     0.0
sxb_voq  111,358    22,371    -249  -54      0.3     0.7
sxb_egr  31,553     6,679     -225  +2       0.1     0.2
sxb_xbar 609,198    70,624    +532  +201     0.6     2.2
sxb_seq  160,874    9,043     -217  +49      0.3     0.8
sxb_csr  133,303    38,267    -29   +16      0.2     0.8
sxb_xpt  10,803,320 984,489   -344  -24      4.9     5.7
sxb_top  10,922,951 1,031,542 -338  -46      6.2     6.6
======== ========== ========= ===== ======== ======= ====

``sxb_xpt`` is the tile array at RADIX 64, with every prefix node kept as a
module, and ``sxb_top`` the default build with the four per-port units and
the crossbar as black boxes. A run under 0.05 minutes or 0.05 GB reads 0.0.

Register-to-register worst slack of every unit, with the steps of the tile
(the keys are the grant keys loaded for the next grant step, and the
snapshot the tile's registers loaded at the snapshot):

============= ======== ========== ==================================================
Unit or step  Run      Worst      Worst path
                       slack (ps)
============= ======== ========== ==================================================
sxb_tile      sxb_tile +28        ``tile_uc_one_q`` to ``u_garb.garb_therm_q``
grant step    sxb_tile +815
accept step   sxb_tile +726
keys step     sxb_tile -67        from the port ``col_room_cut``
snapshot step sxb_tile -35        from the port ``col_room_cut``
sxb_ing       sxb_ing  +17        ``pkt_active_q`` to ``pkt_drop_q``
sxb_voq       sxb_voq  -18        ``u_queue.commit_voq_q`` to
                                  ``u_queue.pend_first_mem``
sxb_egr       sxb_egr  +83        ``cmp_last`` to ``u_tx.cq_count``
sxb_xbar      sxb_xbar +951
sxb_seq       sxb_seq  -39        ``g_col.u_col.hold_len_q`` to ``room0_q``
sxb_csr       sxb_csr  -29        ``ev_drop_q`` to a statistics counter
                                  (``u_stats.g_port.g_cnt.cnt_q``)
sxb_xpt       sxb_xpt  -209       ``tile_uc_one_q`` to ``u_garb.garb_therm_q``
grant step    sxb_xpt  +588
accept step   sxb_xpt  +418
keys step     sxb_xpt  -344       from the port ``seq_col_roomn``
snapshot step sxb_xpt  -306       from the port ``seq_col_roomn``
sxb_top       sxb_top  -338       ``u_seq.u_adm.bcast_lane_q`` to
                                  ``u_seq.u_adm.above_q``
grant step    sxb_top  +585
accept step   sxb_top  +418
keys step     sxb_top  -150       ``tile_uc_one_q`` to ``u_garb.garb_therm_q``
snapshot step sxb_top  -178       ``tile_uc_one_q`` to ``tile_hc_len_q``
============= ======== ========== ==================================================

The step figures of a unit run include the paths from its ports, which see
a third of the period outside.

Failing paths
-------------

``build/synth/NAME.failing.txt`` lists the failing endpoints of a run by
the unit their end lies in, one line per pair of end register and the
worst start of each endpoint (bits and instances aside), so a pair whose
start is never the worst of its endpoint is not listed. Every unit run times its ports against a third of
the period outside, so a failing path from an input is real only if the
driving unit is that late.

The default build misses 575 MHz by 338 ps. Its file lists 56 pairs. The
worst of them, by the unit they end in:

========= ========== ====== =================================== ==================================
Unit      Slack (ps) Levels Start                               End
========= ========== ====== =================================== ==================================
sxb_seq   -338       21     ``u_adm.bcast_lane_q``              ``u_adm.above_q``
sxb_seq   -296       37     a tile's ``aarb_acc_mc_q``          ``g_col.u_col.roomn_q``
sxb_seq   -282       30     ``u_flush.port_q``                  ``g_col.u_col.room0_q``
sxb_seq   -253       35     ``g_col.u_col.hold_top_q``          ``g_col.u_col.roomn_q``
sxb_csr   -214       20     ``paddr`` (port)                    ``irq_q``
sxb_csr   -98               ``ev_corr_cnt_q``                   ``corr_log_q``
sxb_tile  -178       32     ``tile_uc_one_q``                   ``tile_hc_len_q``
sxb_tile  -150              ``tile_uc_one_q``                   ``u_garb.garb_therm_q``
sxb_voq   -63               ``u_seq.u_adm.bcast_retire_q``      ``seq_adm_retire`` (black box pin)
========= ========== ====== =================================== ==================================

The sequencer's misses are the admission broadcast into its own table read
and flight registers (to -338 ps), and the accept registers of the tiles,
the flush port and the hold state into the room and credit sums of each
column (to -296 ps). The flush engine misses between its own registers
(``u_flush.state_q`` to ``u_flush.port_q``, -236 ps), and the column's
credit into its hold registers (to -50 ps). The register block misses from ``paddr``, a port of
the block with a third of the period outside, and between its own
registers on the error logs (-98 ps). No path into or out of ``sxb_ing``,
``sxb_egr`` or ``sxb_xbar`` fails.

The worst pairs of the unit runs:

========= ========== ====== ============================== ==================================
Run       Slack (ps) Levels Start                          End
========= ========== ====== ============================== ==================================
sxb_xpt   -344       27     ``seq_col_roomn`` (port)       grant keys (``garb_therm_q``)
sxb_voq   -249       15     ``seq_adm_lane`` (port)        ``u_mc.wait_tail_q``
sxb_egr   -225       25     ``xb_eg_hdr`` (port)           ``ctx_late_err_q``
sxb_seq   -217       26     ``xpt_col_hold_set`` (port)    ``g_col.u_col.room0_q``
sxb_seq   -87        24     ``voq_adm_req`` (port)         ``u_adm.read_class_q``
sxb_tile  -67        25     ``col_room_cut`` (port)        ``u_garb.garb_therm_q``
sxb_csr   -29        34     ``ev_drop_q``                  ``u_stats.g_port.g_cnt.cnt_q``
sxb_voq   -18               ``u_queue.commit_voq_q``       ``u_queue.pend_first_mem``
========= ========== ====== ============================== ==================================

The paths from ``seq_col_roomn``, ``seq_adm_lane``, ``xpt_col_*`` and
``xb_eg_hdr`` start at registers of the driving unit, so in the default
build they have most of a period, which the unit runs do not assume. The
admission read of ``sxb_seq`` misses by 87 ps against the budget of
``voq_adm_req``.

Place and route
---------------

``make pnr`` takes two configurations through synthesis and the stock
OpenROAD-flow-scripts on ASAP7 to a routed, filled layout, outside CI. The
first is the whole subsystem at RADIX 8 with 64-cell input and 128-cell
reassembly buffers (``ING_CELLS`` 64, ``EGR_CELLS`` 128, the other
parameters at their defaults but ``MAX_PKT_BYTES`` 8192, the largest packet
that 64 input cells hold), whose data memories sit on the fakeram7 SRAM
macros. The second is the crosspoint array with its arbiters alone. Each
configuration has its own ``config.mk`` in ``syn/pnr/`` (``r8``,
``xpt16``), written in the flow's variables, and both read the constraints
of ``syn/pnr/sxb_pnr.sdc``. The page in ``tools/`` names the tools and
their command lines.

For every block the target runs these steps, each under a limit of 10 GB
(``PNR_MAX_GB``) and of 120 minutes (``PNR_MAX_MINUTES``), or 30 minutes
for the equivalence check (``PNR_EQUIV_SECONDS``):

#. Synthesis at the slow corner with the layout constraints. A constraint
   that synthesis cannot apply fails the block.
#. The flow to ``finish`` on ``PNR_THREADS`` cores (4 by default), with the
   netlist as ``SYNTH_NETLIST_FILES``, corners WC (SS, 0.63 V, 100 C) and
   BC (FF, 0.77 V, 25 C), and the macros' LEF and Liberty files as
   ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. The units of the RADIX 8
   build are placed at a density of 0.70 (``PLACE_DENSITY``) on a core 40%
   full (``CORE_UTILIZATION``), the array at the flow's 0.60 on a core 50%
   full.
#. A timing report of ``6_final.odb`` with the extracted parasitics
   (``syn/pnr/report.tcl``), run once per corner: cells without fillers,
   taps and decaps, signal nets with two pins or more and how many of them
   have wires, core utilization, and worst and total negative slack of
   setup and hold at WC and BC.
#. An equivalence check of the routed netlist against the block's RTL.

After the blocks it synthesizes the whole RADIX 8 build flat and runs the
netlist test, and ``syn/pnr/summary.py`` prints the table to
``build/pnr/summary.txt``. The target fails on a block without figures, a
signal net without wires, any router DRC violation, a negative setup or
hold slack at either corner, an equivalence check that does not end with a
proof, or a netlist test that does not pass.

Sizes
~~~~~

We counted the cells of synthesis first. The RADIX 8 build has 840,206
cells flat and the array at RADIX 16 has 587,743, so both are past the
40,000 cells up to which the specification asks for a block whole. We lay
the RADIX 8 build out unit by unit and the array at a reduced size. The
counts are those of ``make pnr``'s own synthesis on commit ``050ef7d``, and
that of the array at RADIX 16 comes from its layout on the same commit
(Array at RADIX 16):

=================== ========= ========================================
Block               Synthesis Laid out as
                    cells
=================== ========= ========================================
RADIX 8 build, flat 840,206   its units, from ``r8/config.mk``
``sxb_ing``         6,864     whole
``sxb_voq``         46,364    whole
``sxb_egr``         28,989    whole
``sxb_xbar``        12,825    whole
``sxb_seq``         18,118    whole
``sxb_csr``         27,949    whole
array at RADIX 16   587,743   in ``make pnr``, the array at RADIX 8 (64
                              tiles), 145,740 cells, from
                              ``xpt16/config.mk``. Also laid out whole
                              alone (Array at RADIX 16)
=================== ========= ========================================

Every unit of the RADIX 8 build comes from the same ``config.mk`` and
constraints, with the unit's name in ``PNR_UNIT``. ``sxb_ing``, ``sxb_voq``
and ``sxb_egr`` are laid out once, for port 0, because ``PORT_ID`` only
selects a constant (the port's own enable bit, its source number and its
own multicast member). ``sxb_top`` holds no logic of its own. ``sxb_voq``
is 16% over the 40,000 cells and is still taken whole, because its parts
share the input buffer's memories and its read pipeline, and a split would
put budgets on paths that stay inside one unit. The array is the only part
that grows with RADIX squared. At RADIX 8 it has every kind of tile and
prefix tree of the RADIX 16 array, but a column prefix tree of 8 tiles
instead of 16, so its grant step is shorter than at RADIX 16. It is past
the 40,000 cells too, and the smallest array under that size (RADIX 4,
about 30,000 cells) has a column of only 4 tiles.

Constraints
~~~~~~~~~~~

``syn/pnr/sxb_pnr.sdc`` sets the clock and a separate minimum and maximum
delay on every port but the clock, the reset included:

=========================== =================================================
Constraint                  Value
=========================== =================================================
clock ``clk``               1739 ps
port clock ``vclk``         virtual, 1739 ps, source latency kept at the
                            clock's arrival at the block's registers
clock uncertainty           50 ps for setup, 10 ps for hold
ports between units         one arrival time per signal, see Port budgets
ports of the block          33% of the period at most, 2% at least, on
                            ``vclk`` (AXI4-Stream, APB, ``irq``, ``rst_n``)
input drive, output load    ``BUFx2_ASAP7_75t_R``, 2 fF
=========================== =================================================

The port delays are given on a virtual clock because the unit on the other
side of a port hangs on the same clock tree as the block. The router keeps
the virtual clock's source latency equal to the arrival of ``clk`` at the
block's registers, from placement to the final report, so that a port is
timed as if the neighbour's register were clocked like the block's own.
In an earlier run with the delays on ``clk`` itself, the insertion delay of
the tree (about 120 to 250 ps) went against every input path in hold and
every output path in setup.

The tree is slower at WC than at BC, and a virtual clock has one latency
in a timing mode. Timed at both corners in one mode, the latency would span
the soonest arrival at BC and the latest at WC, so an output's setup check
at WC would take the latency of BC, and its hold check at BC that of WC.
The flow's repairs then padded every registered output for hold at BC
against the WC tree, and those buffers cost setup at WC. From global
placement on, every step of the flow therefore times WC and BC in a mode of
its own (``syn/pnr/corner_modes.tcl``, a hook before each step), each with
the step's constraints and one corner's libraries, and the port clock of
each mode follows that corner's tree. The final timing report times each
corner in a run of its own in the same way (198 to 258 ps at WC and 113 to
150 ps at BC in ``sxb_voq``).

Hold is checked on one clock edge, so jitter does not enter it and the
propagated clock tree already carries the skew. We therefore keep 10 ps of
uncertainty for hold. In the first run, with 50 ps for hold as well, the
hold repair of ``sxb_ing`` stopped at its buffer limit with 1,584 failing
endpoints. The flow's hold repair aims at 20 ps to spare
(``HOLD_SLACK_MARGIN``), because the routed parasitics came out a few ps
worse than the estimate that the repair works from. It reports in every
block that it could not reach that margin at every endpoint, and
``sxb_voq`` ends with 16 ps of hold slack at BC (Results).

The reset has no buffer tree before placement. It is cut from timing
(``syn/pnr/reset_cut.sdc``) in synthesis and in the floorplan's timing
repair, so that neither works on a net of some thousand loads with a
nanosecond slew. The floorplan's last hook puts it back
(``reset_timed.tcl``) before the flow writes its constraints, and from
global placement on the recovery and removal checks of the reset are timed
like every other path. This is the only timing exception.

Port budgets
~~~~~~~~~~~~

Every signal between two units is named after the unit that drives it
(``voq_free_cell`` leaves ``sxb_voq``), so the constraints give each such
signal one arrival time at the boundary. The receiving unit takes it as its
input delay, and the driving unit gets the rest of the period as its output
delay. A path that crosses a boundary is then split once, and the two
halves add up to one period (each side still loses its own 50 ps of
uncertainty). The earlier constraints gave every port a third of the
period outside, so both halves of such a path together could use 134% of
the cycle.

We read the arrival from what the driver leaves. With the unit boundaries
now registered, most signals leave a register of their unit, and the
receiver gets the rest of the cycle. A signal that leaves through logic
gets a later arrival, and then its receiver must reach a register in what
is left. We read the structure of every port from the RTL at RADIX 8
(which outputs come straight from a register, and how many levels of logic
lie behind each input) on the changes to the ingress, input buffer,
register block, sequencer and egress, and again on the released RTL.

=========== ========================== ================================== ======== ==============================================
Unit        Port group                 Driver, then receiver              Arrival  Reason
                                                                          (ps)
=========== ========================== ================================== ======== ==============================================
every unit  every other signal between a register of the driving unit     400      clock to output of a register (92 ps at WC
            units                                                                  with its output inverter), its wire to the
                                                                                   port, the wire to the neighbour and the skew
                                                                                   between the two trees
``sxb_seq`` ``seq_row_en``,            a register and a few gates in      600      3 to 5 levels after the register, such as the
            ``seq_reinit``,            ``sxb_seq``                                 enables masked by the flush pass
            ``seq_flush_valid``,
            ``seq_purge_valid``,
            ``seq_walk_valid``,
            ``seq_cfg_apply``
``sxb_xpt`` ``xpt_col_*``,             tile registers and the OR over a   600      the accept and hold reports of a row or column
            ``xpt_row_acc_*``          row or column of tiles                      are the OR of its tiles' registers, 3 to 8
                                                                                   levels
``sxb_voq`` ``voq_adm_group``,         the multicast record read and its  1150     the record leaves the link memory macro and is
            ``voq_adm_len``            SECDED correction, then the lane            corrected on its way out, about 1050 ps after
                                       select of ``sxb_seq``                       the clock in the last layout. ``sxb_seq``
                                                                                   keeps 539 ps up to its flight registers
``sxb_voq`` ``voq_adm_req``            logic from ``seq_adm_*``, then the 900      the admission of this cycle clears the
                                       admission pick of ``sxb_seq``               request, and the pick behind it takes about 25
                                                                                   levels
``sxb_xpt`` ``xpt_row_adm_free``       logic from ``seq_adm_*``, then the 900      as ``voq_adm_req``, through the row's
                                       admission pick of ``sxb_seq``               multicast lanes
``sxb_xpt`` ``xpt_row_flush_adj``      logic from ``seq_flush_*``, then a 1450     the select of the flushed column over the row
                                       register of ``sxb_voq`` after 2             starts at 400 to 600 ps and crosses the whole
                                       levels                                      array, and the buffer only registers it
                                                                                   (adj_q), which needs the wire and 2 levels
``sxb_csr`` ``csr_grp_members``        the group table read from          1200     the 256-entry read select takes most of the
                                       ``seq_grp_idx``, then member                cycle, and ``sxb_seq`` registers the members
                                       registers of ``sxb_seq``                    after a few gates
every unit  earliest change of every   a register of the driving unit at  20 (min) a register changes its output 35 to 40 ps
            signal between units       BC                                          after the clock at BC. The driver must hold
                                                                                   its output for 20 ps, and the receiver must
                                                                                   accept a change after that
=========== ========================== ================================== ======== ==============================================

An arrival of 400 ps leaves the receiver 1289 ps up to its register and
asks the driver to reach its port 350 ps after the clock. Because the
virtual clock follows the clock's arrival at the registers, the clock tree
cancels out of both checks. The ports of the block itself keep a third of
the period outside at most and 2% at least, because the logic around the
block is not ours.

Netlist test
~~~~~~~~~~~~

The RTL testbench of the top reaches inside the design by hierarchical
names (the memories of each input for error injection, and the scheduler's
wires for the scoreboard and the reference matcher), which a flat netlist
does not have. The netlist test is therefore a testbench of its own,
``dv/tb/tb_netlist.sv``, built from the file list ``dv/tb/top_netlist.f``
with the AXI4-Stream and APB models of ``dv/bfm`` and the macro models of
``dv/models``. It runs on the ASAP7 cell models, whose flip-flops start
unknown, in two parts:

#. Start from unknown state. The clock runs for two cycles with the reset
   high before the reset comes, and the test fails unless some control
   output is unknown then. The reset is held low for 16 cycles with idle
   handshakes (``TVALID``, ``TREADY``, ``PSEL`` and ``PENABLE`` low) and
   unknown data, and released. From the first edge after the
   release on, ``s_axis_tready``, ``m_axis_tvalid``, ``pready``,
   ``pslverr`` and ``irq`` must be known in every cycle, and so must
   ``tlast``, ``tkeep``, ``tdest`` and ``tuser`` of an output whenever its
   ``tvalid`` is high. The data inputs stay unknown for 200 cycles after
   the release.
#. Traffic. The test reads the ID register through APB and sends 12
   unicast packets of 64 to 1,024 bytes from every input to random outputs
   and classes, with 10% bubbles at the sources and 80% ready at the sinks.
   Every packet must come out of its output once, with the bytes it went
   in with, in order per input, output and class, and the sinks check the
   AXI4-Stream rules.

The expected packets are taken at the input ports of the netlist, not from
the design. As a check of the test, a copy of an earlier netlist with two
data bits of output 0 swapped failed it (two packets reported as
different), while the unchanged netlist passed.

Results
~~~~~~~

Every figure below comes from ``make pnr`` on the RTL of commit
``050ef7d`` with the flow settings of this release (a mode per corner and
the placement density of 0.70), run as one command with ``PNR_THREADS=4``
beside other jobs. No step used more than 3.3 GB. Slacks are in ps, as
worst / total negative, from the extracted parasitics of the routed layout,
each corner in a run of its own. Cells are those of the routed layout
without fillers, taps and decaps, and utilization is the cell area over the
core area, macros and taps included. Minutes count synthesis, the flow and
the timing report.

============== ======= ==== =========== ======= ======== ======= === =========== =======
Block          Cells   Util Setup WC    Hold WC Setup BC Hold BC DRC Equivalence Minutes
============== ======= ==== =========== ======= ======== ======= === =========== =======
sxb_ing        8,116   0.45 +164 / 0    +42 / 0 +265 / 0 +20 / 0 0   equal       1.1
sxb_voq        51,391  0.42 +12 / 0     +49 / 0 +148 / 0 +16 / 0 0   equal       3.9
sxb_egr        31,115  0.41 +191 / 0    +57 / 0 +270 / 0 +20 / 0 0   equal       2.1
sxb_xbar       19,355  0.51 +177 / 0    +32 / 0 +269 / 0 +17 / 0 0   equal       1.4
sxb_seq        20,341  0.44 +96 / 0     +42 / 0 +238 / 0 +25 / 0 0   equal       1.5
sxb_csr        31,994  0.43 +140 / 0    +53 / 0 +250 / 0 +21 / 0 0   equal       1.9
array, RADIX 8 157,077 0.53 +54 / 0     +71 / 0 +237 / 0 +27 / 0 0   equal       7.4
============== ======= ==== =========== ======= ======== ======= === =========== =======

Every signal net of every block has wires, and every block meets setup and
hold at both corners, so ``make pnr`` passed. The netlist test passed on the
flat synthesized RADIX 8 build (1.5 minutes of synthesis and 0.2 of
simulation, 2.7 GB). The control outputs were unknown before the reset and
known in every cycle after it, and all 96 packets came out intact in 1,152
cycles. ``syn/pnr/summary.py`` printed the table above and the netlist
test's line.

The closest block is ``sxb_voq``. Its worst path at WC runs from the head
of the multicast class 0 queue (``u_mc.q_head_q``) through the read of its
packet record, the record's SECDED check and the request logic to
``voq_adm_req``, whose budget is 900 ps. With one mode for both corners
``sxb_voq`` missed by 35 ps on its registered outputs to the crossbar,
behind the buffers of the hold repair. With a mode per corner it missed by
17 ps on ``voq_adm_req`` at the flow's placement density of 0.60, and by
16 ps with a setup margin of 20 ps in the repairs. A core 50% full gave
-25 ps, and leaving the ports unbuffered gave -30 ps. At a density of 0.70
it meets with 12 ps to spare.

``sxb_voq`` and ``sxb_egr`` hold two macros each (``fakeram7_256x256`` and
``fakeram7_256x32`` for the cell data of the input buffer, two
``fakeram7_256x256`` for the reassembly buffer).

Array at RADIX 16
~~~~~~~~~~~~~~~~~

The specification asks for the array with its arbiters alone at RADIX 16.
``make pnr`` lays out the array at RADIX 8 (Sizes), and the RADIX 16 array
was laid out alone on commit ``050ef7d`` with the settings of this release,
as ``make pnr-xpt16.sxb_xpt PNR_PARAMS_xpt16=RADIX=16 PNR_THREADS=4
PNR_MAX_GB=16 BUILD=build_r16`` (a build folder of its own, so that the
RADIX 8 array's results stay). With a mode per corner it needs more than the
10 GB of ``PNR_MAX_GB``. It routed, and missed setup at WC:

============== ======= ==== ================= ======= ======== ======= === =========== ======= =======
Block          Cells   Util Setup WC          Hold WC Setup BC Hold BC DRC Equivalence Minutes Peak GB
============== ======= ==== ================= ======= ======== ======= === =========== ======= =======
array, RADIX16 661,938 0.54 -135 / -23,758    +71 / 0 +150 / 0 +25 / 0 0   equal       42.1    12.5
============== ======= ==== ================= ======= ======== ======= === =========== ======= =======

All 674,238 signal nets have wires, and the router reports no DRC
violation. The run shared the machine with other layouts, so its minutes
are long. Setup at WC fails in two groups:

* The accept reports of a row (``xpt_row_acc_cnt``, ``xpt_row_acc_class``)
  and of a column (``xpt_col_acc_class``) miss by up to 135 ps against
  their budget of 600 ps. The worst runs from a tile's accept register
  (``aarb_acc_mc_q``) through the count of the row's accepts, whose adder
  cells drive wires across the row.
* Paths from ``seq_row_en``, whose budget is 600 ps, across a row into the
  grant keys (``garb_therm_q``) miss by up to 22 ps, and a tile's hold
  length (``tile_hc_len_q``) by up to 14 ps.

The outputs of the reservation walk (``xpt_walk_owed``, +11 ps) and the
reset's recovery (+136 ps), which missed with one mode for both corners,
now meet. Hold is met at both corners, and setup at BC. The routed netlist
was proved equal to its RTL.

What was run and what was not
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On commit ``050ef7d`` we ran every synthesis of ``make synth`` one by one
(the synthesis Results above) with the synthesis settings, which this
release leaves unchanged. With the layout settings of this release we ran
``make pnr`` as one command, single layouts of ``sxb_voq`` to compare
settings (Results), and the layout of the array at RADIX 16 alone. These were not run or not
checked:

* ``make synth`` as one target. It runs the same steps, with the array
  beside the others.
* A DRC of the final GDS outside the router, and LVS. The flow writes
  ``6_final.gds``, in which the fakeram macros are empty cells.
* The IR-drop analysis that the flow runs in its final report is not read.
* The routed netlists run in no simulation. The netlist test runs on the
  flat synthesized netlist of the whole build, with zero-delay cell models
  (no SDF).

The equivalence checks compare each routed netlist with its RTL in mode
``replace`` with registers free (Tools, Layout), so they prove that every
power-up of the netlist acts as one of the RTL, and the macros are compared
at their pins.
