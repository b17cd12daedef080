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

``make synth`` runs these syntheses one after the other, each at the
default parameters unless the table says otherwise:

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

Every figure below was measured by ``make synth`` on RTL commit
``8a1b1d1``, which holds the restructured grant and accept steps and the
flush and reinitialization logic, on a shared machine with 8 cores. The
whole target took 24.7 minutes, and no run went above 5.5 GB.

========= ========= ========= ================ ==================== ======= =======
Run       Cells     Registers Worst slack (ps) Layout estimate (ps) Minutes Peak GB
========= ========= ========= ================ ==================== ======= =======
sxb_tile  1,843     208       +18              +35                  0.0     0.1
sxb_ing   5,945     1,589     -5               +18                  0.0     0.1
sxb_voq   111,244   22,191    -271             -176                 0.7     0.7
sxb_egr   33,130    6,680     -116             +16                  0.2     0.2
sxb_xbar  609,198   70,624    +532             +201                 1.2     2.2
sxb_seq   64,862    7,191     -166             +48                  0.3     0.4
sxb_csr   130,435   37,811    -150             +34                  0.4     0.8
sxb_xpt   8,506,548 857,514   -595             -34                  6.9     4.9
sxb_top   8,776,097 902,131   -1091            -299                 9.4     5.5
========= ========= ========= ================ ==================== ======= =======

``sxb_xpt`` is the tile array at RADIX 64. The cells of ``sxb_top`` include
its 4,096 tiles and count each black box as one cell. Writing the models
took 0.5 minutes for ``sxb_ing``, 0.9 for ``sxb_voq``, 0.2 for ``sxb_egr``
and 3.6 for ``sxb_xbar``.

Register-to-register worst slack of every unit, with the grant and accept
steps of the tile:

============================ ====================== =======================
Unit or step                 Run                    Worst slack (ps)
============================ ====================== =======================
sxb_tile                     sxb_tile               +18
sxb_ing                      sxb_ing                +79
sxb_voq                      sxb_voq                -143
sxb_egr                      sxb_egr                +247
sxb_xbar                     sxb_xbar               +951
sxb_seq                      sxb_seq                -17
sxb_csr                      sxb_csr                -56
grant step, RADIX 64         sxb_xpt                -595
accept step, RADIX 64        sxb_xpt                +414
paths between units          sxb_top                -1091
grant step, RADIX 64         sxb_top                -1041
accept step, RADIX 64        sxb_top                +207
============================ ====================== =======================

The first tile design, measured the same way on commit ``aca537c``, gave
-424 ps for the grant step and -192 ps for the accept step in the
``sxb_xpt`` run, and -335 ps and -135 ps in the ``sxb_top`` run. The
restructured accept step meets the clock, and the grant step still misses.

Failing paths
-------------

``build/synth/NAME.failing.txt`` lists every failing path of a run by the
unit its end lies in, one line per pair of start and end registers (bits and
instances aside). These are the worst pairs of the default build per unit:

========= ========== ====== =============================== ==================================
Unit      Slack (ps) Levels Start                           End
========= ========== ====== =============================== ==================================
sxb_seq   -1091      28     ``u_seq.phase_q``               ``u_col.credit_q``
sxb_tile  -1041      38     ``u_xpt.xpt_row_en_q``          ``u_garb.garb_mc_q`` (grant step)
sxb_voq   -832              ``u_ing`` (model)               ``u_voq/ing_alloc``
sxb_csr   -813              ``u_seq.phase_q``               ``u_grp.rd_valid_q``
sxb_ing   -214              ``u_csr.u_grp.live_q``          ``u_ing/csr_grp_live``
sxb_xpt   -204              ``u_tile/tile_uc_one_q``        ``xpt_lane_left_q``
sxb_egr   -57               ``u_csr.port_en_active_q``      ``u_egr/csr_port_en``
========= ========== ====== =============================== ==================================

In the array run alone the grant step fails by 595 ps from the row's
matched state (``xpt_row_en_q``, 33 levels) through the column prefix tree
of 64 tiles, and the column rooms (``seq_col_room0``, ``seq_col_roomn``)
reach the tile snapshot up to 402 ps late against a third of the period
outside the port.

Some of these need care when read:

* A path that starts at ``u_seq.phase_q``, ``u_csr.port_en_active_q`` or
  ``u_csr.u_grp.live_q`` runs through a net that also goes into the black
  boxes of the per-port units, and synthesis leaves such nets unbuffered, so
  these slacks are worse than layout will make them. In the first design
  the worst of them spent 810 ps in one inverter driving 198 loads and would
  still have failed by about 150 ps with that net buffered.
* The paths from ``sxb_ing`` into ``sxb_voq`` (``ing_alloc``,
  ``ing_abort``, ``ing_commit``) are combinational across both units and
  take about one and a half cycles, so one side needs a register.
* The grant step in the default build fails by 1041 ps, more than in the
  array run, because there the row's matched state and the rooms come from
  the real sequencer and its unbuffered broadcasts instead of port budgets.
