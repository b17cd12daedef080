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

Every figure below was measured by the steps of ``make synth``
(``make synth-NAME``) on RTL commit ``aca537c``, on a shared machine with 8
cores whose load stayed far above 8, so the times are long. Two earlier
runs of the array were killed when the machine as a whole ran out of memory,
and the one below finished once other jobs had ended. The grant and accept
steps are given from both runs. In ``sxb_xpt`` the array's inputs arrive at
33% of the period, in ``sxb_top`` from the real sequencer, and the two
builds of the array differ a little.

======== ========= ========= ================ ==================== ======= =======
Run      Cells     Registers Worst slack (ps) Layout estimate (ps) Minutes Peak GB
======== ========= ========= ================ ==================== ======= =======
sxb_tile 1,752     197       -15              +13                  0.1     0.1
sxb_ing  6,061     1,525     -38              +17                  0.1     0.1
sxb_voq  88,328    19,650    -172             -20                  1.8     0.4
sxb_egr  32,325    6,348     -144             +1                   0.7     0.2
sxb_xbar 603,703   67,136    +559             +7                   8.7     1.9
sxb_seq  56,852    6,601     -188             +16                  1.1     0.3
sxb_csr  129,260   36,466    -271             +7                   0.8     0.4
sxb_xpt  8,151,651 812,038   -533             -109                 6.6     4.7
sxb_top  8,936,440 854,784   -852             -121                 17.4    5.6
======== ========= ========= ================ ==================== ======= =======

Writing the models took 2.0 minutes for ``sxb_ing``, 1.2 for ``sxb_voq``,
0.8 for ``sxb_egr`` and 4.3 for ``sxb_xbar``, with at most 1.9 GB. The cells
of ``sxb_xpt`` and ``sxb_top`` include their 4,096 tiles, and those of
``sxb_top`` count each black box as one cell. Their layout estimates leave
out the paths that cross the tile's ports.

Register-to-register worst slack of every unit, with the grant and accept
steps of the tile:

============================ ====================== =======================
Unit or step                 Run                    Worst slack (ps)
============================ ====================== =======================
sxb_tile                     sxb_tile               +59
sxb_ing                      sxb_ing                +60
sxb_voq                      sxb_voq                +69
sxb_egr                      sxb_egr                +266
sxb_xbar                     sxb_xbar               +559
sxb_seq                      sxb_seq                +11
sxb_csr                      sxb_csr                -80
tile array                   sxb_xpt                -471
paths between units          sxb_top                -852
grant step, RADIX 64         sxb_xpt                -424
grant step, RADIX 64         sxb_top                -335
accept step, RADIX 64        sxb_xpt                -192
accept step, RADIX 64        sxb_top                -135
============================ ====================== =======================

The memory macros count as registers in the unit reports, which is why
those of ``sxb_voq`` (5 macros) and ``sxb_egr`` (9) show a few more
registers there than in this table.

Failing paths
-------------

``build/synth/NAME.failing.txt`` lists every failing path of a run by the
unit its end lies in, one line per pair of start and end registers (bits and
instances aside). These are the pairs of the default build with the worst
slack of each, at RADIX 64:

.. list-table::
   :header-rows: 1
   :widths: 10 10 8 32 40

   * - Unit
     - Slack (ps)
     - Levels
     - Start
     - End
   * - sxb_tile
     - -360
     - 42
     - ``u_seq.u_col.hold_rsv_q``
     - ``u_tile/tile_uc_first_q``
   * - sxb_tile
     - -357
     - 42
     - ``u_seq.u_col.hold_rsv_q``
     - ``u_tile/tile_hc_len_q``
   * - sxb_tile
     - -340
     - 43
     - ``u_seq.u_col.hold_valid_q``
     - ``u_tile/tile_uc_first_q``
   * - sxb_tile
     - -335
     - 40
     - ``u_xpt.xpt_row_en_q``
     - ``u_garb.garb_uc_q``, ``garb_mc_q``, ``garb_hold_q`` (grant step)
   * - sxb_tile
     - -288
     -
     - ``u_tile/tile_uc_class_q``
     - ``u_tile/tile_hc_best_q``
   * - sxb_tile
     - -260
     -
     - ``u_tile/tile_uc_class_q``
     - ``u_tile/tile_slot0_q``, ``tile_slot1_q``, ``tile_pend_q``
   * - sxb_tile
     - -135
     -
     - ``u_tile/tile_uc_class_q``
     - ``u_aarb.aarb_acc_uc_q`` (accept step)
   * - sxb_xpt
     - -246
     -
     - ``u_tile/tile_uc_class_q``
     - ``xpt_lane_left_q``
   * - sxb_xpt
     - -243
     -
     - ``u_tile/tile_uc_class_q``
     - ``xpt_lane_class_q``
   * - sxb_xpt
     - -166
     -
     - ``u_tile/tile_uc_class_q``
     - ``xpt_lane_next_valid_q``, ``xpt_lane_valid_q``
   * - sxb_seq
     - -852
     - 27
     - ``u_seq.phase_q``
     - ``u_col.credit_q``
   * - sxb_seq
     - -674
     - 30
     - ``u_csr.port_en_active_q``
     - ``u_adm.read_len_q``, ``read_group_q``, ``read_class_q``
   * - sxb_seq
     - -404
     - 18
     - ``u_seq.phase_q``
     - ``u_col.hold_rsv_q``
   * - sxb_voq
     - -818
     - 0
     - ``sxb_ing`` (model)
     - ``u_voq/ing_alloc``
   * - sxb_voq
     - -780
     - 0
     - ``sxb_ing`` (model)
     - ``u_voq/ing_abort``
   * - sxb_voq
     - -654
     - 0
     - ``sxb_ing`` (model)
     - ``u_voq/ing_commit``
   * - sxb_csr
     - -684
     - 23
     - ``u_seq.phase_q``
     - ``u_grp.rd_valid_q``
   * - sxb_csr
     - -454
     - 21
     - ``u_seq.phase_q``
     - ``u_grp.live_q``
   * - sxb_csr
     - -194
     -
     - ``u_csr.ev_flush_valid_q``
     - ``u_stats.cnt_q``
   * - sxb_ing
     - -276
     -
     - ``u_csr.port_en_active_q``
     - ``u_ing/csr_port_en``
   * - sxb_ing
     - -154
     -
     - ``u_csr.u_grp.live_q``
     - ``u_ing/csr_grp_live``

Levels are the cells on the pair's worst path, given where that path is
among the 2,000 full paths of the run. The other pairs of the 87 are in the
file. In the array alone (``sxb_xpt.failing.txt``, 52 pairs) the worst paths
run from the ports ``seq_col_roomn`` and ``seq_col_room0`` into the tile
snapshot (``tile_hc_best_q``, -533 ps, 33 levels), from ``tile_uc_class_q``
across a row into ``tile_uc_first_q`` and ``tile_slot1_q`` (-471 ps), and
from ``tile_uc_class_q`` into the lane state ``xpt_lane_left_q`` (-421 ps).

Some of these need care when read:

* A path that starts at ``u_seq.phase_q``, ``u_csr.port_en_active_q`` or
  ``u_csr.u_grp.live_q`` runs through a net that also goes into the black
  boxes of the per-port units, and synthesis leaves such nets unbuffered.
  The worst one (``phase_q`` to ``credit_q``) spends 810 ps in one inverter
  driving 198 loads, so these slacks are up to about 0.7 ns worse than
  layout will make them. The worst of them would still fail by about
  150 ps with that net buffered.
* The paths from ``sxb_ing`` into ``sxb_voq`` (``ing_alloc``,
  ``ing_abort``, ``ing_commit``) are combinational across both units. The
  model puts 1.5 ns from the clock to ``ing_alloc`` inside ``sxb_ing``, and
  ``sxb_voq`` needs 1.0 ns from ``ing_alloc`` to its registers, so the path
  takes about one and a half cycles and needs a register on one side.
* The grant step fails by 335 ps through the column prefix tree of 64
  tiles, as expected once a Brent-Kung column grows to eleven levels, and
  the paths from the sequencer's hold state into the tile snapshot fail by
  up to 360 ps. The accept step fails by 135 ps.
* ``sxb_csr`` fails by 80 ps on its own between registers, from
  ``ev_flush_valid_q`` through the 32-bit adder of a statistics counter
  (``u_stats.g_port[*].g_cnt[*].cnt_q``).
