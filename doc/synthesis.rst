Sullana-XBAR synthesis
======================

We synthesize the block at the slow corner of ASAP7 (RVT cells, SS
libraries) against the specification's clock of 575 MHz, a period of
1739 ps. The default build (RADIX 64, DATA_W 128, CELL_BEATS 8,
NUM_CLASSES 4, ITERATIONS 4, ING_CELLS 128, EGR_CELLS 256, MAX_PKT_BYTES
9216) is too large to synthesize flat on a shared machine: the tile array
alone has 4,096 tiles of about 1,800 cells. ``make synth`` therefore works
bottom-up. tools/README.rst names the tool behind each step and the files it
writes.

Flow
----

``make synth`` runs these syntheses, each at the default parameters unless
the table says otherwise. The tile array needs no model of another unit and
takes about as long as all the other runs together, so it starts first and
runs beside them on ``SYNTH_BESIDE_THREADS`` threads (``SYNTH_THREADS``
unless given), which takes two runs' memory at once (about 5 GB each).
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
runs that hold the whole array (over 4 million cells) it leaves out the
paths that cross the tile's ports, and in ``sxb_top`` the paths through the
black boxes are timed by their models in the path report only.

The grant step is every path that ends at a grant register of a tile
(``garb_uc_q``, ``garb_mc_q``, ``garb_hold_q``), the accept step every path
that ends at an accept register (``aarb_acc_uc_q``, ``aarb_acc_mc_q``). A
unit's register-to-register slack is the worst path that starts and ends at
registers of the run, so for ``sxb_top`` it covers the paths between units
outside the black boxes. A unit synthesized alone sees 33% of the period
outside every port, which is a budget, so its failing paths from inputs are
real only if the driving unit is that late.

Results
-------

Every figure below was measured by ``make synth`` with ``SYNTH_THREADS=4``
on RTL commit ``37b3071``. That RTL carries the reserved length on the row
accept report, the drain of an input after an uncorrectable word and the
egress packet end by reserved cell count. The machine was the shared one
with 8 cores, at a load average of 30 to 50 through most of the run. The
whole target took 75 minutes, and no run went above 5.6 GB. The previous
run took 24.7 minutes on earlier RTL. The RTL changes are small, so most
of the difference is the load on the machine.

========= ========= ========= ================ ==================== ======= =======
Run       Cells     Registers Worst slack (ps) Layout estimate (ps) Minutes Peak GB
========= ========= ========= ================ ==================== ======= =======
sxb_tile  1,843     208       +18              +35                  0.0     0.1
sxb_ing   5,945     1,589     -5               +18                  0.0     0.1
sxb_voq   113,619   22,209    -403             -168                 1.4     0.7
sxb_egr   33,162    6,679     -83              +0                   0.4     0.2
sxb_xbar  609,198   70,624    +532             +201                 4.9     2.2
sxb_seq   64,862    7,191     -166             +48                  1.0     0.4
sxb_csr   130,435   37,811    -150             +34                  1.3     0.8
sxb_xpt   8,655,655 857,514   -549             -60                  26.5    4.9
sxb_top   8,880,909 902,131   -946             -415                 27.5    5.6
========= ========= ========= ================ ==================== ======= =======

``sxb_xpt`` is the tile array at RADIX 64. The cells of ``sxb_top`` include
its 4,096 tiles and count each black box as one cell. Writing the models
took 0.8 minutes for ``sxb_ing``, 1.7 for ``sxb_voq``, 0.5 for ``sxb_egr``
and 5.7 for ``sxb_xbar``.

Register-to-register worst slack of every unit, with the grant and accept
steps of the tile:

============================ ====================== =======================
Unit or step                 Run                    Worst slack (ps)
============================ ====================== =======================
sxb_tile                     sxb_tile               +18
sxb_ing                      sxb_ing                +79
sxb_voq                      sxb_voq                -136
sxb_egr                      sxb_egr                +137
sxb_xbar                     sxb_xbar               +951
sxb_seq                      sxb_seq                -17
sxb_csr                      sxb_csr                -56
grant step, RADIX 64         sxb_xpt                -549
accept step, RADIX 64        sxb_xpt                +378
paths between units          sxb_top                -946
grant step, RADIX 64         sxb_top                -904
accept step, RADIX 64        sxb_top                +99
============================ ====================== =======================

The previous run, on commit ``8a1b1d1`` with the same grant and accept
steps, gave -595 ps for the grant step and +414 ps for the accept step in
the ``sxb_xpt`` run, and -1041 ps and +207 ps in the ``sxb_top`` run. The
tile itself is unchanged between the two commits, so these differences come
from the array around it and from how synthesis placed its buffers. The
worst slack of the ``sxb_voq`` run went from -271 ps to -403 ps, and its
worst path is now the write data into the cell memory. The first tile design, measured on
commit ``aca537c``, gave -424 ps for the grant step and -192 ps for the
accept step in the ``sxb_xpt`` run, and -335 ps and -135 ps in the
``sxb_top`` run.

Failing paths
-------------

``build/synth/NAME.failing.txt`` lists every failing path of a run by the
unit its end lies in, one line per pair of start and end registers (bits and
instances aside). These are the worst pairs of the default build per unit:

========= ========== ====== =============================== ==================================
Unit      Slack (ps) Levels Start                           End
========= ========== ====== =============================== ==================================
sxb_seq   -946       32     ``u_seq.phase_q``               ``u_adm.read_class_q``
sxb_tile  -904       41     ``u_xpt.xpt_row_en_q``          ``u_garb.garb_hold_q`` (grant step)
sxb_voq   -831              ``u_ing`` (model)               ``u_voq/ing_abort``
sxb_xpt   -314              ``u_tile/tile_uc_one_q``        ``xpt_lane_left_q``
sxb_csr   -285              ``u_ing`` (model)               ``u_csr.ev_rx_pkt_q``
sxb_ing   -213              ``u_csr.u_grp.live_q``          ``u_ing/csr_grp_live``
sxb_top   -98               ``u_csr.port_en_active_q``      ``m_axis_tvalid``
sxb_egr   -39               ``u_csr.port_en_active_q``      ``u_egr/csr_port_en``
========= ========== ====== =============================== ==================================

The sequencer's credit update, the worst pair of the previous run at
-1091 ps from ``u_seq.phase_q``, now fails by 715 ps from the admission's
``flight_lane_q``. The worst pair of ``sxb_csr`` used to be the group table
read (-813 ps), and no longer appears.

In the array run alone the grant step fails by 549 ps from the row's
matched state (``xpt_row_en_q``, 33 levels) through the column prefix tree
of 64 tiles, and the column rooms (``seq_col_room0``, ``seq_col_roomn``)
reach the tile snapshot up to 361 ps late against a third of the period
outside the port. The worst pair of ``sxb_voq`` alone runs from the write
data input (``ing_wr_data``) through the SECDED encoder into the data
macro, 7 levels of full-adder cells, and misses by 403 ps against the same
third of the period.

Some of these need care when read:

* A path that starts at ``u_seq.phase_q``, ``u_csr.port_en_active_q`` or
  ``u_csr.u_grp.live_q`` runs through a net that also goes into the black
  boxes of the per-port units, and synthesis leaves such nets unbuffered, so
  these slacks are worse than layout will make them. The worst path of this
  run spends 821 ps in one inverter driving 199 loads on ``phase_q``. With a
  buffer tree of about 100 ps in its place, it would still miss by about
  220 ps.
* The paths from ``sxb_ing`` into ``sxb_voq`` (``ing_alloc``,
  ``ing_abort``, ``ing_commit``) are combinational across both units and
  take about one and a half cycles, so one side needs a register. The
  received-packet event into ``sxb_csr`` (``ing_rx_pkt``) is the same
  signal as ``ing_commit``, which is why it misses by 285 ps at the event
  register.
* The grant step in the default build fails by 904 ps, more than in the
  array run, because there the row's matched state and the rooms come from
  the real sequencer and its unbuffered broadcasts instead of port budgets.
  Its worst path has 41 levels and no single slow cell.

Place and route
---------------

``make pnr`` takes two configurations through synthesis and the stock
OpenROAD-flow-scripts on ASAP7 to a routed, filled layout, outside CI. The
first is the whole subsystem at RADIX 8 with 64-cell input and 128-cell
reassembly buffers (``ING_CELLS`` 64, ``EGR_CELLS`` 128, the other
parameters at their defaults but ``MAX_PKT_BYTES`` 8192, the largest packet
that 64 input cells hold), whose data memories sit on the fakeram7 SRAM
macros. The second is the crosspoint array with its
arbiters alone. Each configuration has its own ``config.mk`` in
``syn/pnr/`` (``r8``, ``xpt16``), written in the flow's variables, and both
read the constraints of ``syn/pnr/sxb_pnr.sdc``. The page in ``tools/``
names the tools and their command lines.

For every block the target runs these steps, each under a limit of 10 GB
(``PNR_MAX_GB``) and of 120 minutes (``PNR_MAX_MINUTES``), or 30 minutes
for the equivalence check (``PNR_EQUIV_SECONDS``):

#. Synthesis at the slow corner with the layout constraints.
#. The flow to ``finish`` on ``PNR_THREADS`` cores (4 by default), with the
   netlist as ``SYNTH_NETLIST_FILES``, corners WC (SS, 0.63 V, 100 C) and
   BC (FF, 0.77 V, 25 C), and the macros' LEF and Liberty files as
   ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``.
#. A timing report of ``6_final.odb`` with the extracted parasitics at both
   corners (``syn/pnr/report.tcl``): cells without fillers, taps and decaps,
   signal nets with two pins or more and how many of them have wires, core
   utilization, and worst and total negative slack of setup and hold at WC
   and BC.
#. An equivalence check of the routed netlist against the block's RTL.

After the blocks it synthesizes the whole RADIX 8 build flat and runs the
netlist test, and ``syn/pnr/summary.py`` prints the table to
``build/pnr/summary.txt``. The target fails on a block without figures, a
signal net without wires, any router DRC violation, a negative setup or
hold slack at either corner, an equivalence check that does not end with a
proof, or a netlist test that does not pass.

Sizes
~~~~~

We counted the cells of synthesis first. The RADIX 8 build has 789,857
cells flat and the array at RADIX 16 has 475,217, so both are past
the 40,000 cells up to which the specification asks for a block whole. We
lay the RADIX 8 build out unit by unit and the array at a reduced size.
The counts are those of ``make pnr``'s own synthesis, but for the two
arrays, which come from trial syntheses on earlier RTL (the array at
RADIX 16 with the constraints of ``syn/sxb.sdc``):

========================= ============== ============================================
Block                     Synthesis      Laid out as
                          cells
========================= ============== ============================================
RADIX 8 build, flat       789,857        its units, from ``r8/config.mk``
``sxb_ing``               5,377          whole
``sxb_voq``               45,590         whole
``sxb_egr``               28,894         whole
``sxb_xbar``              12,824         whole
``sxb_seq``               6,763          whole
``sxb_csr``               27,138         whole
``sxb_xpt`` at RADIX 8    124,628        once by hand, outside ``make pnr``
array at RADIX 16         475,217        the array at RADIX 4 (16 tiles), 29,706
                                         cells, from ``xpt16/config.mk``
========================= ============== ============================================

Every unit of the RADIX 8 build comes from the same ``config.mk`` and
constraints, with the unit's name in ``PNR_UNIT``. ``sxb_ing``, ``sxb_voq``
and ``sxb_egr`` are laid out once, for port 0, because ``PORT_ID`` only
selects a constant (the port's own enable bit, its source number and its
own multicast member). ``sxb_top`` holds no logic of its own. ``sxb_voq``
is 14% over the 40,000 cells and is still taken whole, because its parts
share the input buffer's memories and its read pipeline, and a split would
put budgets on paths that stay inside one unit. The array is the only
part that grows with RADIX squared, and RADIX 4 is the largest array under
40,000 cells. It has every kind of tile and prefix tree of the RADIX 16
array, but a column prefix tree of 4 tiles instead of 16, so its grant
step is shorter than at RADIX 16.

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

Hold is checked on one clock edge, so jitter does not enter it and the
propagated clock tree already carries the skew. We therefore keep 10 ps of
uncertainty for hold. In the first run, with 50 ps for hold as well, the
hold repair of ``sxb_ing`` stopped at its buffer limit with 1,584 failing
endpoints. The flow repairs hold with 20 ps to spare
(``HOLD_SLACK_MARGIN``), because the routed parasitics came out a few ps
worse than the estimate that the repair works from.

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

Every figure below but the row of ``sxb_voq`` comes from one run of the
steps of ``make pnr`` with ``PNR_THREADS=4`` on RTL commit ``37b3071``, on the shared 8-core machine
at a load average of 30 to 40. We ran the blocks that changed since the
previous layout first, then the netlist test and then the unchanged units,
so that the changed parts had figures even if the run were stopped. The
steps and the summary are those of the target, in another order. The whole
run took 43 minutes. No synthesis, flow, report or simulation step went
above 2.5 GB, and the equivalence checks, which run under their own limit
of 10 GB, were not measured. Slacks are in ps, as worst / total negative,
from the extracted parasitics of the routed layout. Cells are those of the
routed layout without fillers, taps and decaps, so they include the
buffers of the resizer, the clock tree and the hold repair. Utilization is
the cell area over the core area, macros and taps included. Minutes count
synthesis, the flow and the timing report, and the equivalence check
follows in seconds.

============== ====== ===== =========== ========== =========== ========== ====== =========== ======= =========
Block          Cells  Util  Setup WC    Hold WC    Setup BC    Hold BC    DRC    Equivalence Minutes Equiv (s)
============== ====== ===== =========== ========== =========== ========== ====== =========== ======= =========
``sxb_ing``    6,942  0.47  +37 / 0     +37 / 0    +268 / 0    +24 / 0    0      equal       2.2     8
``sxb_voq``    52,507 0.43  +53 / 0     +32 / 0    +321 / 0    +21 / 0    0      equal       8.0     31
``sxb_egr``    31,365 0.42  +277 / 0    +27 / 0    +365 / 0    +18 / 0    0      equal       6.2     47
``sxb_xbar``   23,681 0.58  +817 / 0    +44 / 0    +906 / 0    +16 / 0    0      equal       3.3     13
``sxb_seq``    8,789  0.48  +70 / 0     +30 / 0    +545 / 0    +23 / 0    0      equal       2.3     14
``sxb_csr``    32,225 0.44  +161 / 0    +52 / 0    +601 / 0    +22 / 0    0      equal       4.0     33
array, RADIX 4 32,257 0.54  +109 / 0    +34 / 0    +314 / 0    +22 / 0    0      equal       4.3     68
============== ====== ===== =========== ========== =========== ========== ====== =========== ======= =========

``sxb_voq`` and ``sxb_egr`` hold two macros each (``fakeram7_256x256``
and ``fakeram7_256x32`` for the cell data of the input buffer, two
``fakeram7_256x256`` for the reassembly buffer). Every signal net of every
block has wires, the router reports no DRC violation and no antenna
violation, and every routed netlist was proved equal to its RTL.

The row of ``sxb_voq`` comes from its own step alone
(``make pnr-r8.sxb_voq``, same limits) on RTL commit ``cc40935``, which
holds the lane 1 candidate's first cell in a register. On commit
``37b3071`` the block missed setup at WC by 2.2 ps (4.1 ps in total) on
three admission outputs (``voq_adm_len[15]``, ``voq_adm_group[13]`` and
``voq_adm_group[8]``). That path started at the candidate's class
(``u_mc.cand1_class_q``), selected the head of that class, read the
multicast record at it and ran through the record's SECDED decoder and 21
cells to the port. The router's resizer could not close it (-24 ps after
global routing), so we took the class select out of the path in the RTL.
``u_mc.cand1_first_q`` is loaded with the head of the class when the
candidate is chosen, and the head of that class cannot move until lane 1
admits the packet. The admission outputs keep their timing cycle for cycle,
and the input buffer's checker asserts that the register equals the head
of the candidate's class whenever the candidate is valid.

The admission outputs now have +70 ps at WC, and the worst path left
starts at lane 0's head (``u_mc.q_head_q[0]``), whose record read had no
class select to lose. The worst setup path of the block is now a data
write into the cell memory from the port (``ing_wr_data`` into the
``fakeram7_256x32`` macro, +53 ps). The earlier best figure for the
admission outputs was +18 ps, on commit ``25c5ff0``.

The ports still read somewhat worse than they are. The virtual clock has
one source latency for both corners (146 ps early and 260 ps late in the
final constraints), while the launching registers sit about 230 ps down
the clock tree at WC. A mode per corner would give each corner its own
latency, which we have not tried.

The units that did not change since the previous layout (``sxb_ing``,
``sxb_xbar``, ``sxb_seq`` and ``sxb_csr``) came out with the same cells and
slacks as on commit ``25c5ff0``.

Array at RADIX 8
~~~~~~~~~~~~~~~~

After the target, we laid the array of the RADIX 8 build out once with the
same step (``make pnr-xpt16.sxb_xpt PNR_PARAMS_xpt16=RADIX=8``), on the same
RTL and under the same limits. Its synthesis gave 124,628 cells (the
119,500 above were counted on earlier RTL). It routed with every signal
net wired, no DRC violation and no antenna violation:

============== ======= ===== =========== ========== =========== ========== ====== =========== =======
Block          Cells   Util  Setup WC    Hold WC    Setup BC    Hold BC    DRC    Equivalence Minutes
============== ======= ===== =========== ========== =========== ========== ====== =========== =======
array, RADIX 8 136,091 0.53  +34 / 0     +39 / 0    +224 / 0    +19 / 0    0      equal       12.9
============== ======= ===== =========== ========== =========== ========== ====== =========== =======

The closest paths are the row flush adjustments at the port
(``xpt_row_flush_adj``, +34 ps against the port budget), and the worst
path between registers ends at a tile's snapshot (``tile_hc_pos_q``,
+62 ps). The grant step's column prefix tree is 8 tiles long here, against
4 in the RADIX 4 array, and still meets. The routed netlist was proved
equal to its RTL in 119 s, and no step went above 2.1 GB.

``make pnr`` still lays the array out at RADIX 4. The RADIX 8 array is
closer to the specification's RADIX 16 and would be the better choice, but
it ran once, by hand, after the target, and it takes about three times as
long. A change of the target's configuration should come with a full run
of the target, and we have not made one with it.

What was run and what was not
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The layout ran on RTL commit ``37b3071`` (``sxb_voq`` alone on commit
``cc40935``, see Results), which holds the changes to
``sxb_voq``, ``sxb_egr`` and ``sxb_xpt`` since the previous layout on
commit ``25c5ff0`` (the reserved length carried with the row accept
report, a header word broken in a cell and the drain after an
uncorrectable word). ``make synth`` ran on the same RTL (Results above).

The netlist test passed on the flat synthesized build (789,857 cells,
5.5 minutes of synthesis, 0.5 minutes of simulation): the control outputs
were unknown before the reset and known in every cycle after it, and all
96 packets came out intact in 1,144 cycles.

Every step of ``make pnr`` ran once on this RTL, as described under
Results. On commit ``cc40935`` only the step of ``sxb_voq`` ran. The
netlist test, the other blocks and the summary of the target were not run
again, and the unchanged blocks should give the figures above. The figures quoted under Constraints come from two runs of the
first blocks on earlier RTL, one with 50 ps of hold uncertainty and both
with the port delays on ``clk``, which were then stopped. The equivalence
checks compare each routed netlist with its RTL in mode ``replace`` with
registers free (Tools, Layout), so they prove that every power-up of the
netlist acts as one of the RTL, and the macros are compared at their pins.

These were not run or not checked:

* A DRC of the final GDS outside the router, and LVS. The flow writes
  ``6_final.gds``, in which the fakeram macros are empty cells.
* The IR-drop analysis that the flow runs in its final report is not read.
* The routed netlists run in no simulation. The netlist test runs on the
  flat synthesized netlist of the whole build, with zero-delay cell models
  (no SDF).
* The array at RADIX 16, see Sizes. The array of the RADIX 8 build was
  laid out once outside the target (Array at RADIX 8).
