Sullana-XBAR architecture
=========================

Sullana-XBAR is an input-queued cell switch. Packets arrive on ``RADIX``
AXI4-Stream ports, are cut into cells and stored in a shared buffer per
input, where they wait in virtual output queues (VOQs). A scheduler in the
Cross organization builds one matching per cell time, the crossbar moves the
matched cells, and each output reassembles whole packets before it sends
them on its own AXI4-Stream port. Everything runs on ``clk`` with one
active-low asynchronous reset. The interface specification gives the behaviour at
the ports and registers, and this page explains how the units produce it.

.. code-block:: text

   s_axis[p] --> sxb_ing[p] --> sxb_voq[p] --beats+header--> sxb_xbar --> sxb_egr[q] --> m_axis[q]
                                  |   ^                          ^            |
                        row events|   |dequeue                   |select      |credits
                                  v   |                          |            v
                               sxb_xpt <--------------------> sxb_seq <-------+
                           (RADIX x RADIX tiles:              (phase, credits, holds,
                            request state, garb, aarb)         classes, admission)
                                                                  ^
                                         APB4 --> sxb_csr --------+ (configuration,
                                                                     group table)

Units
-----

=========== ========= =========================================================
Unit        Instances Job
=========== ========= =========================================================
sxb_ing     RADIX     AXI4-Stream slave, packet checks, segmentation, drops
sxb_voq     RADIX     input buffer, free list, VOQs, multicast queues, SECDED,
                      dequeue, flush and reinitialization
sxb_xpt     1         RADIX x RADIX crosspoint tiles, each with the request
                      state of one input-output pair, one sxb_garb slice and
                      one sxb_aarb slice
sxb_garb    RADIX^2   slice of an output's grant arbiter
sxb_aarb    RADIX^2   slice of an input's accept arbiter
sxb_seq     1         cell-time phase, round control, credits, holds, class
                      state, multicast admission, enables, matching register
sxb_xbar    1         three-stage crossbar with a header lane
sxb_egr     RADIX     reassembly memory, completion queue, AXI4-Stream master,
                      credit return
sxb_csr     1         APB4 registers, shadow configuration, group table,
                      statistics, logs, interrupts
=========== ========= =========================================================

Shared code is the RAM wrapper ``sxb_ram_sp`` (flops up to 4,096 bits, ASAP7
fakeram macros above), the SECDED encoder and decoder, and the include files
``sxb_consts.vh`` (fixed widths, header lane, drop codes), ``sxb_defs.vh``
(sizes derived from the parameters) and ``sxb_regs.vh`` (register map).
``sxb_top`` only instantiates and wires, and ``sxb_param_check`` stops
elaboration on an illegal parameter set.

Cell time and phases
--------------------

``sxb_seq`` runs a free counter, ``seq_phase``, from 0 to ``CELL_BEATS-1``,
and every unit takes its timing from it. The counter is 0 in the first cycle
after reset. A cell time is one lap of the
counter. We use ``K`` for ``ITERATIONS`` and ``S = 2K-1`` for the snapshot
phase (``SNAP_PHASE``).

* Data RAMs are single-port. Writes use even phases and reads odd phases.
* The round that runs in cell time T builds the matching used in T+1.
  Iteration k has its grant step in phase ``2k-2`` and its accept step in
  phase ``2k-1``. Grant and accept bits are registered at the end of their
  step. Phases after ``S`` are idle for the arbiters.
* In phase ``S`` of cell time T, while the last accept step of the round
  runs, every tile also computes and registers its requests, eligibility and
  rank for the round of T+1. This is the snapshot.
* The matching is handed to the datapath at the end of phase 0 of T+1 and
  held for one cell time.

At the defaults (``K = 4``) a cell time looks like this:

===== ============== ================== ===================================
Phase Arbiters       Sequencer          Datapath
===== ============== ================== ===================================
0     grant 1        matching to voq    write slot
1     accept 1       hold report        read slot, voq samples dequeue
2     grant 2        credits, accept 1  write slot
3     accept 2                          read slot
4     grant 3        credits, accept 2  write slot
5     accept 3                          read slot
6     grant 4        credits, accept 3  write slot
7     accept 4,                         read slot
      snapshot
===== ============== ================== ===================================

The snapshot rule
-----------------

The reference model reproduces every matching, so which events a round sees
is part of the specification. Every event at the scheduler boundary has a
cycle stamp, the cycle in which its signals are presented. The snapshot in
cycle ``s`` (phase ``S``) sees exactly:

* row events (``voq_evt_*``) stamped before ``s``;
* every accept of the round that is finishing, including the accept step in
  cycle ``s`` itself, for the request state of the tiles (pending counts,
  cells left, length slots, residues, fanouts);
* credit and class state as of cycle ``s``: credit returns
  (``egr_cred_*``) stamped before ``s``, the reservations and class updates
  of accepts made at least two cycles before ``s`` (all iterations but the
  last), admissions (``seq_adm_*``) stamped at or before ``s`` for their
  reservations and before ``s`` for their fanout, hold changes made
  before ``s``, and the hold won in grant step 1 of the round that is
  finishing;
* for an output that granted a unicast first cell in the last iteration
  (grant registered in cycle ``s-1``), both rooms reduced by
  ``MAX_PKT_CELLS``, because that accept is not yet in the credit;
* the configuration applied before ``s``. ``sxb_seq`` raises
  ``seq_cfg_apply`` in phase ``S``, so the active configuration changes at
  the end of the snapshot cycle and the next snapshot sees it.

Sequencer timing rules that follow from this:

* An accept in cycle ``a`` is reported by ``sxb_xpt`` in cycle ``a+1``
  (``xpt_col_acc_*``, ``xpt_row_acc_*``). Its reservation, hold release and
  class update are applied at the end of cycle ``a+1``.
* A hold is won in grant step 1 (phase 0), reported in phase 1
  (``xpt_col_hold_*``) and recorded at the end of phase 1. The snapshot
  that ends the same round sees it for every ``K``. With ``K >= 2`` the
  record comes first. With ``K = 1`` the snapshot is in phase 1 itself, so
  ``sxb_xpt`` applies the reported hold in its column as the sequencer is
  about to record it: the hold is valid and not reserved, the owner's class
  is not eligible, no tile of the column becomes a hold candidate, and the
  rooms are reduced by the hold's length (``seq_col_room0`` only for a
  class 0 hold).
* A credit return stamped in cycle ``r`` is added at the end of ``r``.
* Hold reservations and admissions are decided in every phase except ``S``
  and ``S+1`` (modulo ``CELL_BEATS``). In those two phases the last accept of
  the round is not yet in the credit. An admission decided in cycle ``d`` is
  presented on ``seq_adm_*`` in cycle ``d+1``, with its credit already
  reduced at the end of ``d``. A hold reservation at an output is skipped in
  a cycle in which an admission reserves at that output.
* An admission is picked in cycle ``d-3``. No pick is made in a cycle whose
  decision would fall in ``S`` or ``S+1``, nor in ``S-1`` while a group table
  write is pending, so that the table is free in the apply cycle. A pick
  passes over the lanes of inputs that were disabled in the cycle before it
  or are masked by a flush pass.
* ``pend[o]`` in the admission and hold reservation rules of the interface
  specification is ``xpt_col_first_pend[o]``, registered at the snapshot for
  every output with an eligible unicast first cell (hold candidates do not
  count), until any accept at ``o`` in that round has been applied. A
  decision in cycle ``d`` reads the credit as of the start of ``d`` and
  ``pend[o]`` of ``d``. An accept in cycle ``a`` is applied at the end of
  ``a+1``, so ``pend[o]`` is still set in ``a+1`` and clear from ``a+2``.
  The accept of the last iteration is reported in ``S+1``, where no
  decision is made, and never clears ``pend`` of the next round.
* A hold won in grant step 1 is dropped when the output already has a hold
  by the time it is recorded, for example one set by an admission after the
  snapshot. With ``K = 1`` the snapshot ignores a dropped win as well.
* A tile requests for a class only while it holds the length of the head
  packet, that is while cells of the packet are left or its first length
  slot is filled.

Scheduler
---------

The scheduler is the Cross organization of "VLSI Micro-Architectures for
High-Radix Crossbar Schedulers" (section Cross Micro-Architecture), not 2N
central arbiters. Tile ``(i, o)`` holds the request state of input ``i`` for
output ``o`` together with slice ``i`` of output ``o``'s grant arbiter
(``sxb_garb``) and slice ``o`` of input ``i``'s accept arbiter
(``sxb_aarb``). Requests, grants and accepts never leave the tile. Output
``o``'s grant arbiter is spread along column ``o`` and input ``i``'s accept
arbiter along row ``i``, so the only long wires are the prefix trees and the
row and column broadcasts.

Tile state
~~~~~~~~~~

Per class ``c``:

* ``pending``: cells queued in VOQ ``(i, o, c)``, raised by an enqueue event
  and lowered by each accepted cell.
* ``left``: cells of the packet in progress still to be accepted, 0 when the
  next cell is a first cell.
* Two length slots with the lengths of the next two packets, filled by
  length events and shifted when a first cell is accepted.
* Thermometer bits of ``gptr[o][c]`` and ``mptr[o][c]`` (set when ``i`` is at
  or after the pointer).

Per tile: the thermometer bits of ``aptr0[i]`` and ``aptrn[i]``; for each
multicast lane a fanout bit for the active packet, one for the next admitted
packet and the residue bit of the current cell; and the registered snapshot.
The snapshot keeps the best eligible unicast request and the best hold
candidate separately, each with its class, rank, first-cell flag and length.
In iteration 1 the tile offers whichever ranks higher, and from iteration 2
on only the eligible request.

Arbiters
~~~~~~~~

Each arbiter is a programmable-priority parallel-prefix priority encoder on a
Brent-Kung network, with its pointer held as a thermometer mask, one bit per
slice. In the grant step a request ranks by its class position (0 best),
then by the cast-turn bit, then by its pointer bit, and the output grants
the first tile in port order that holds the best key.

No key is ever compared. We number the keys so that a better key is a
higher number, ``k = 4 * (NUM_CLASSES - 1 - position) + 2 * turn +
pointer``, and a tile sends the column a thermometer of ``4 * NUM_CLASSES``
bits with every bit at or below its best key set (all zeros without a
request). One Brent-Kung prefix OR of these thermometers runs down the
column, ``2 log2 RADIX - 1`` levels of OR gates. Its last element has bit
``k`` set when some tile of the column holds key ``k`` or a better one, so a
better key than ``k`` exists when bit ``k+1`` is set (never for the top key).
Element ``i-1`` covers the tiles above tile ``i``. When no better key exists,
its bit ``k`` says that one of them holds ``k`` itself. A candidate with key
``k`` is granted when neither bit is set and the column is open.

For example, with four classes a unicast request of position 1 whose turn
bit is set and whose pointer bit is clear has key 10, and its tile sends
``0000 0111 1111 1111`` (bit 15 first). If a tile anywhere in the column
holds key 12 (position 0, both bits clear), the last element has bit 11 set
and the request loses. If only a tile above holds key 10, element ``i-1``
has bit 10 set and that tile wins instead. A tile has up to three
candidates (the unicast or hold candidate, lane 0 and lane 1), which never
share a key. It sends the OR of their thermometers and tests each candidate
alone.

The keys of a grant step are registered in the tile in the cycle before
it, each candidate as a key number with a valid bit, together with the
tile's thermometer. The grant step then holds only the column's tree, the
tile's test and the column's open gate (enabled and not yet matched, which
is applied beside the tree, in front of the grant registers). The keys are
loaded in every cycle outside a grant step:

* In the snapshot cycle, from the snapshot being taken, when grant step 1
  follows it. We form the key and thermometer of every class from the
  ranks, turns and pointers, and the class one-hots of both outcomes of the
  tile's own accept only select among them. Lane 1 takes its class after a
  promotion in the same cycle, and every lane is gated by its new residue
  and the row's new enable.
* In every other cycle, from the registered snapshot, the turn and pointer
  copies and the lane state, gated by the row's state after the accept of
  that cycle. The unicast candidate stays only while the row is enabled and
  took nothing in the round so far. Lane ``L`` stays while the row is
  enabled, took no unicast cell and is not locked to the other lane, and
  only for outputs left in its residue after the accept. The row sends its
  take of each cast with the accept decision, so a matched input's keys
  leave every column at the edge that ends its accept step. The hold
  candidate is offered only in grant step 1.

With one iteration the report of an iteration 1 accept comes after the
snapshot. The cycles between the snapshot and grant step 1 reload the keys
from the copies, which have followed the report by then. A bound assertion
(``a_keys_registered``) compares the registered keys in every grant step
with the keys that the step's own row state, requests and copies give.

Beside the keys the grant slice keeps the turn and pointer bits of the
eligible request and of the hold candidate, the position, turn and pointer
bits of the lane 1 request, and whether the hold candidate is offered in
grant step 1. They are loaded with the snapshot and follow an iteration 1
accept reported after it. The tile also keeps its request's class one-hot,
which gives the accept slice its tier and the accept paths the class
without a decoder.

The accept arbiter does the same along the row with a one-hot vector of
four bits (tier 0 first, then the accept pointer bit) over the unicast
grants of the row, a prefix OR and a short prefix of the row's last element.
Multicast accepts need only a row OR of the grants of the chosen lane. The
grants are registered, so the accept step starts from flops without any
gating of its own.

A tile's own unicast accept is known late in the accept step, so the tile
forms its request-state update, its snapshot and its grant step 1 keys for
both outcomes first and the accept only selects between them.

The row and column logic sits in one slice per row (``sxb_xpt_row``) and
per column (``sxb_xpt_col``). Each slice has its own copy of the phase
decode (``sxb_xpt_phase``), and a row's copy drives its tiles, so no phase
register drives more than ``RADIX`` tiles.

Column and row signals
~~~~~~~~~~~~~~~~~~~~~~

``sxb_seq`` broadcasts per column, every signal straight from a flop:

=================== ==========================================================
Signal              Meaning
=================== ==========================================================
seq_col_en          output enabled for the next round
seq_col_room0       room for a class 0 unicast first cell
seq_col_roomn       room for a unicast first cell of another class
seq_col_hold_*      hold valid, reserved, multicast, owner input and class
                    (lane for multicast)
seq_col_rank        rank position of each class, 0 best
=================== ==========================================================

The rooms and the rank are not computed from the credit and ``fav`` flops
after the clock. Each slice loads them from the next credit, the next
unreserved hold and the next ``fav``, so in every cycle they hold exactly
the values that the state of that cycle gives.

When the column granted a unicast first cell in the last iteration, both
rooms count ``MAX_PKT_CELLS`` less at the snapshot, because that accept is
not in the credit yet. ``sxb_xpt`` holds the grant bits, so it makes this cut
itself. With two iterations or more every tile compares a length with the
room and with the room less ``MAX_PKT_CELLS`` in parallel, and the column's
flag only selects, so the cut adds no adder behind the rooms. With one
iteration the column subtracts it from the rooms together with the hold of
grant step 1. Per row ``sxb_seq`` sends ``seq_row_en``, and per admission
the input, lane, class, length and fanout (``seq_adm_*``). ``seq_row_en`` is the AND of the enable
flop and the two mask flops of ``sxb_seq_flush``, not a flop of its own.

The phase counter drives only the flops of its decodes (snapshot, hold
record, reservation phases, matching load, pick) and its copies. There is
one copy of each slice decode per group of eight output slices, kept apart
in synthesis, so no decode net reaches more than eight slices. The egress
units take the phase from ``seq_phase_group``, one copy per group of eight
ports. The other units take ``seq_phase``.

The credit and the two rooms of a slice are sums of flop terms (credit,
walk return, hold length, admission length, ``MAX_PKT_CELLS``) and of terms
that arrive late in the cycle (the credit return, the charged accept and a
new unicast hold). The slice forms the flop part for every outcome of the
hold and the admission. We keep each flop part as a carry-save pair and
never resolve it, so the pair and the late terms meet in one carry-save
adder with a parallel-prefix carry (``sxb_seq_sum``) and only one carry
chain lies between the flops and the next credit. The admission decision
and the accept of the hold's owner, which come last, only pick a finished
sum. A hold reservation and an admission that reserves at the same output
exclude each other by rule, so the hold reservation needs no term from the
decision.

``sxb_xpt`` reports per column, in the cycle after each accept step, the
accepted input, class, cast, first flag and length (``xpt_col_acc_*``), in
phase 1 the hold won in grant step 1 (``xpt_col_hold_*``), and from the
snapshot ``xpt_col_first_pend``. Per row it reports the accepted output,
class, cast, lane and number of outputs (``xpt_row_acc_*``), and whether each
lane can take an admission (``xpt_row_adm_free``). ``xpt_row_acc_first`` is
set with the row report when the accepted unicast cell is the first of its
packet, which tells the buffer that the tile has used a length slot, and
``xpt_row_acc_len`` then carries the length the column reserved for it.

Matching register
~~~~~~~~~~~~~~~~~

``sxb_seq`` collects the reports of a round and, at the end of phase 0 of the
next cell time, presents per input the dequeue command (``seq_deq_valid``,
``seq_deq_mc``, ``seq_deq_class``, ``seq_deq_out`` for unicast,
``seq_deq_cnt`` outputs for multicast) and per output the crossbar select
(``seq_xb_valid``, ``seq_xb_src``). Both hold for one cell time. The
reference model compares them with its own matching every cell time.

Multicast admission
~~~~~~~~~~~~~~~~~~~

Each ``sxb_voq`` raises ``voq_adm_req`` for lane 0 and lane 1 with the class,
group and length of the next packet to admit whenever one waits.
``sxb_seq`` serves one request per cycle round-robin over the ``2 * RADIX``
lanes whose ``xpt_row_adm_free`` is set (it is clear in the cycle an
admission for the lane is on ``seq_adm_*``), reads the group table through
its one read port (one cycle latency), masks it with the enables, tests
every member, and either admits, retires, sets holds or leaves the request
to retry. The result is broadcast on ``seq_adm_*`` to the tiles and to every
``sxb_voq``, whose reference counts start from ``seq_adm_cnt``. A retirement comes with
``seq_adm_retire`` and an empty fanout, which the tiles ignore. The next
packet of a lane can be admitted as soon as the last cell of the active one
is accepted, before the buffer has read that cell, so ``sxb_voq`` keeps up
to two admitted packets per lane behind the active one. A cell is freed when
the outputs counted by its reads add up to the fanout count.

A lane stays out of the pick for five cycles after it is picked, so two
decisions in a row are always for different lanes. We use this to compare
each slice's multicast hold owner, and the engine's owner of holds, with the
lane one cycle before its decision, valid and multicast flops included. In
that cycle a hold can only be dropped, reserved, or set for a unicast owner
or for the lane decided then, so the early compare ANDed with the hold's
valid flop in the decision cycle gives the same owner test as a compare made
there. The fit needs two margins, with and without a pending first cell
(``pend``), and both comparisons are made from flops so that
``xpt_col_first_pend`` only selects one.

The table has one port, and a software write takes it in an apply cycle.
While a write is pending (``csr_grp_wr_pend``) the engine makes no pick in
phase ``S-1``, so it does not read the table in the apply cycle and the
write goes in there, ahead of the live-group rebuild and software reads. A
write that becomes pending in ``S-1`` itself can still meet a read in the
apply cycle and waits for the next one.

Flush and reinitialization
~~~~~~~~~~~~~~~~~~~~~~~~~~

``sxb_seq_flush`` runs one pass at a time for a port that was disabled at an
apply or whose buffer raised ``voq_reinit_req``. A port is waiting from the
cycle after ``disable_new`` (``csr_port_en`` low while ``port_en_q`` is
still high) or after its request. A request of the served port raised up to
and including its ACT is dropped at ACT. The buffer raises one request until
it is reinitialized, and a second pass would empty the input again after it
had taken new packets. A pass starts only in a snapshot cycle
(phase ``S``) in which the unit is idle, and there ``sxb_seq_pick`` takes
the first waiting port after the one served last, wrapping, from the
waiting set of that very cycle. The snapshot of that cycle already leaves
the port out, because a disabled port has ``port_en_q`` low and a waiting
reinitialization is in the row mask from the cycle after its request. A
pass then goes through these states:

========= ================ ================================================
State     Cycles           What happens
========= ================ ================================================
DRAIN     2 CELL_BEATS+13  the cells of the last round with the port reach
                           their egress and update its contexts
WALK      RADIX            one tile row per cycle answers the reservation
                           walk (below)
ALIGN     up to CELL_BEATS wait for the next snapshot
ACT       1                ``seq_reinit``, ``seq_purge_*``, ``seq_flush_*``,
                           hold release, in the cycle after the snapshot
PURGE     from 1           wait until no output that takes part has purge
                           work left (``egr_flush_busy``)
========= ================ ================================================

Row 0 of the walk therefore comes exactly ``2 * CELL_BEATS + DEQ_LAT +
XBAR_LAT + 6`` cycles after the snapshot that started the pass, and the
reference matcher can tell each pass's start from its walk. The served port
is on ``walk_port`` of ``sxb_seq_flush`` while ``seq_walk_valid`` is high.

The served row stays masked through the cycle in which PURGE ends, so no
round matches the input while an output still purges it, and
``seq_row_en`` rises in the cycle after. PURGE ends in the first cycle from
ACT+1 on in which ``egr_flush_busy`` is low at every output except those
whose own flush is open (``own_flush_q``, set in the cycle after
``disable_new`` and low again from the cycle in which the port's
``seq_flush_done`` is high). All of these are signals at the scheduler
boundary, so the reference matcher follows the release from them. Those are disabled, and
their done waits for their own flag, which covers every purge strobe they
have taken, so they can receive nothing from the served input before their
purge of it is over. Leaving them out also keeps a disabled output's walk of
every source from holding up the passes. At an output that takes part, the
only purge work is that of the current pass, because each earlier pass has
already waited for its own.

The egress flags are registers that rise in the cycle after the strobes
(ACT), which is the first cycle of PURGE, so PURGE cannot see them low
before the pending purge that ACT leaves at each egress. With no partial
packet of the port at an output its flag falls in the fourth cycle after
ACT, and PURGE ends there.

For a disable, ``sxb_seq_flush`` also waits for the port's own egress before
it raises ``seq_flush_done``. The done comes in the cycle after the later of
the cycle PURGE ends and the first cycle from then on in which the port's
own flag is low. No pass starts in the cycle PURGE ends, because the unit is
idle only from the next cycle. The next
pass does not wait for the port's own egress. The egress reports its walk of
every source on the same ``egr_flush_busy`` (see Port disable under the
output side).

The drain assumes the worst shape, ``ITERATIONS`` 1, where the last cell of
the round before the masked snapshot leaves the crossbar
``2 CELL_BEATS + DEQ_LAT + XBAR_LAT - 2`` cycles after that snapshot and
needs three more cycles at the egress.
The checker recomputes this for every legal ``CELL_BEATS`` and
``ITERATIONS``.

We raise ACT right after a snapshot because then the tiles hold the result
of a whole round and nothing of the next one has been accepted yet. Every
matching up to that round reaches the buffers in the following cell time,
so a buffer that applies the flush after that cell time's dequeue sees the
same lane position as the tiles did at ACT.

**Reservation walk.** An admitted multicast packet has reserved its length
at every member. An output that has received a cell of it holds a context at
its egress, and the egress purge returns the whole reservation. The tiles
know the rest: output ``o`` has never taken a cell of the lane's active
packet exactly when the lane is still on the packet's first cell and ``o``
is in the residue, and it has taken nothing of the admitted next packet
when ``o`` is in its fanout. ``sxb_xpt`` keeps a first-cell flag per lane
for this. During WALK, ``seq_walk_row`` selects one row, each column ORs
that row's four bits (active and next of both lanes) onto ``xpt_walk_owed``,
and ``xpt_walk_len`` carries the row's cells left and next lengths. A column
adds the lengths of its set bits back to its credit when it is the disabled
output or when the row is the reinitialized input. When ``seq_walk_row``
selects row ``w`` with ``seq_walk_valid`` in cycle ``t``, the credit owed for
that row is added at the end of cycle ``t+2``. A hold reservation or an
admission decided in ``t+3`` or later, and a snapshot from then on, sees it.
The reference model returns the same amounts at the same cycle, computed from
its own lane state. The state read is
stable: the flushed column takes no accept, the reinitialized row takes
none, and a promotion during the walk only moves a debt from the next packet
to the active one. For example, with input 3's lane 1 on the first cell of
a 5-cell packet whose residue holds outputs 2 and 6, and a 4-cell packet
admitted behind it to output 6, a disable of output 6 returns 9 credits to
output 6 at row 3 of the walk.

**Multicast lanes at a flush.** At ACT the tiles of column ``P`` clear their
fanout and residue bits. A lane whose current residue becomes empty reloads
or promotes at the next snapshot as usual, and a lane whose active packet
has no fanout bit left ends it at the next snapshot instead of stepping
through its cells. At the same cycle ``sxb_xpt`` gives each buffer three
bits per lane on ``xpt_row_flush_adj``: one less for the current cell's
count, one less for the fanout of the active packet, and one less for the
packet admitted behind it. With no active packet in the tiles, the bits name
the admitted packet, which the buffer already holds as active.

``sxb_voq_mc`` keeps its reference counts and applies the bits at the second
dequeue slot (phase 1) after ACT, so after the dequeue of the round that ACT
followed and before the next one, when its lane agrees with the tiles. The
count of the current cell and the fanout drop by one where the bits say so.
If the current cell's count reaches zero, the other outputs have all read
it, and the buffer frees that one cell and moves to the link it kept from the
last header. If the fanout reaches zero, the rest of the packet, from the
current cell to its tail, goes back to the free list as one chain and is
counted in ``MC_RETIRED``, and the lane takes its next admitted packet, which
is retired the same way in the next cycle if it lost its last output too.
These chains wait in a two-entry queue per lane for the retirement port of
``sxb_voq``, behind any retirement of an admission.

``seq_reinit`` clears the input's multicast queues, candidates, lanes and
queued chains. The buffer owns the free list, so it restarts that itself,
and its count of the cells in use already takes in the multicast cells.
``sxb_voq_mc`` only tells it how many cells wait in its queued chains
(``mc_return_cells``), which that count leaves out.

**Multicast records.** The record written at the first cell of a multicast
packet (group, length and tail) and the packet link to the next packet of
its class each carry SECDED. The records of both lane candidates are
decoded every cycle for the admission request, and the packet link when the
packet is admitted and another packet waits behind it. A corrected error is
reported when the packet is admitted, and a record and a packet link both
corrected at one admission count 2. An uncorrectable one is reported once
as memory 4 (``ECC_MEM_MC``) with the first cell as address, stops further
admission requests of the input and raises ``voq_reinit_req``. Both reports
leave ``sxb_voq`` one cycle later than those of the other memories.

The sequencer samples a request some cycles before the admission comes
back, and the record can break in between. An admitted packet therefore
takes its length from ``seq_adm_len``, which is what its outputs reserved,
and its first cell carries that length to the egress. The record's length
is used only to count the cells of a retirement.

Timing
~~~~~~

Each grant step and each accept step takes exactly one cycle, and no path is
declared multicycle. The table gives the worst slack in ps into each group
of endpoints after synthesis at the ASAP7 slow corner with ``syn/sxb.sdc``
(1739 ps, 50 ps uncertainty, inputs and outputs at 574 ps), as timed on the
synthesized netlist. A path from a port of ``sxb_xpt`` starts 574 ps into
the cycle, which stands for the sequencer's or the buffer's own logic in
front of it. The tile alone has its row and column signals at ports. The
groups end at the grant registers, the accept registers, the grant keys
(loaded in the accept steps and the snapshot) and the other snapshot
registers. The last row is the worst path that starts and ends at a
register.

=============== =========== =========== =========== =========== ===========
Endpoints       Tile        Array 16    Array 16,   Array 64    Array 64,
                                        nodes kept              nodes kept
=============== =========== =========== =========== =========== ===========
Grant step      +815        +365        +816        -274        +588
Accept step     +726        +350        +446        +440        +418
Grant keys      -67         -266        -298        -318        -344
Snapshot        -35         -244        -217        -288        -306
Register pairs  +28         -153        -209        -274        -209
=============== =========== =========== =========== =========== ===========

The columns come from these runs:

* Tile: ``make synth-sxb_tile``.
* Array 16: ``make synth-sxb_xpt SYNTH_PARAMS_sxb_xpt=RADIX=16
  SYNTH_KEEP_sxb_xpt=sxb_tile``.
* Array 16, nodes kept: ``make synth-sxb_xpt SYNTH_PARAMS_sxb_xpt=RADIX=16``.
* Array 64: ``make synth-sxb_xpt``, on commit
  ``a349242``, before the prefix nodes became modules.
* Array 64, nodes kept: ``make synth-sxb_xpt``, on commit ``050ef7d``
  (Sullana-XBAR synthesis, Results).

The grant step starts at the key registers of the tiles and runs through
the column's prefix and the tile's test. Synthesis builds the tile once and
times the array flat, and its own estimate of the layout leaves out the
paths between kept tiles. It therefore saw the grant step as met and shared
the prefix nodes into a ripple chain (15 OR gates in series for a column of
16 tiles, 26 for 64). With every prefix node kept as a module
(``sxb_bk_node``), the network keeps its ``2 log2 RADIX - 1`` levels, and
the keep lists of the Makefile name it for every run that holds the array.

Every failing path of the key and snapshot groups starts at the column
rooms (``seq_col_room0``, ``seq_col_roomn``) or, in the tile alone, at the
column's room cut, and runs through the eligibility test and the class
choice into the keys and the snapshot. The failing register pairs of the
arrays with kept nodes run from the tile's granted class (``tile_uc_one_q``)
through the same class choice for the accepted outcome.

Input side
----------

``sxb_ing`` checks each packet and writes it beat by beat. It pairs beats
into two-beat words for the even write slots, allocates a new cell at the
first beat of each cell (``ing_alloc``), writes the header of each finished
cell (``ing_hdr_*``) and ends the packet with ``ing_commit`` or
``ing_abort``. The packet's destination, class and length come with the
commit. Every packet is reported once, in arrival order, by ``ing_rx_pkt``
or by ``ing_drop`` with its reason. The one exception is a packet still
arriving when its input is reinitialized (below).

The checks run on the registered beat, one cycle after it was taken, so
``sxb_ing`` keeps its own copy of the port enables and the class thresholds
one cycle behind the active configuration. A beat taken at the apply edge is
then checked against the configuration that was in force when it was taken. For example, a first beat taken
at the edge that enables the port again is still dropped as
``DROP_DISABLED``. The group vector reaches the ingress through a register in
``sxb_csr`` and is one cycle old in the same way. A disable also drops the
packet in progress in the cycle it is seen, without waiting for the next
beat, so a packet stalled at its source across the disable is reported
before the input is reinitialized.

Nothing crosses from ``sxb_ing`` to ``sxb_voq`` or ``sxb_csr`` without a
register. What the ingress decides on the beat of cycle t (allocation,
commit, abort, the packet fields and the statistics report) is registered
and presented in t+1, and the buffer acts on it there exactly as it would
have in t. The ingress still needs the cell number in t, so ``sxb_voq``
offers two free cells from flops (``voq_free_cell`` and
``voq_free_next_cell``, each with a valid bit). An allocation takes offer 0
and offer 1 moves down. An offered cell changes only when it is taken, so the
buffer always takes the cell the ingress saw.

The ingress accounts for its own decisions still in flight. Two allocations
can come in consecutive cycles (a last beat that begins a cell, then the next
packet's first beat), and a one-beat packet is always a runt, so three never
do. With its allocation of t-1 in flight, the ingress decides in t on
offer 1 and adds that cell to the class count. With an abort of t-1 in
flight, it takes the aborted cells out of the class count, and if no cell is
offered the buffer puts the aborted chain's first cell straight into offer 0,
so the ingress can use it. The packet right behind a dropped one then sees
the buffer as it would be after the return. Both corrections are made on the
threshold side of the compare, so the buffer's count goes into it directly. For example, a giant packet
that took the whole buffer is dropped at its last beat, and a packet whose
first beat follows in the next cycle gets the giant's first cell.

Offers are refilled one per cycle into the lowest empty offer, from the cell
just read out, then the free-list head, then the never-used counter. A cell
that comes back therefore reaches the drop checks one cycle later than it
reaches the free list. Reset and reinitialization offer cells 0 and 1 and
start the never-used counter at 2.

Words leave the ingress from a register too. The word queue is popped while
``voq_wr_ready`` is set, which ``sxb_voq`` drives from a flop in even
phases. The word is presented in the odd phase after, encoded (SECDED) into
the buffer's write register and written in the next even phase, so every
memory write starts at a flop. A word is written two cycles later than it
would be without the registers, long before any read of its cell.

``sxb_voq`` runs its own phase counter, reset with the block like
``seq_phase``, so the broadcast phase drives no logic in the buffer. The bound
checker holds the two equal. ``sxb_csr`` keeps one copy of the active enables
and one of the group vector for every eight input ports, so no register
drives every ingress. The enable copies load in the same edge as the
active enables (see Enables and apply under the register block).

The statistics reports of the ingress and the buffer enter ``sxb_csr``
through its event registers. ``FLUSH_CELLS`` adds a whole count per event, so
its counter keeps the carry out of the low bits in a flop that the upper
bits take a cycle later. A read samples the carry with the counter and adds
it in the second read stage, so it returns the exact count.

``sxb_voq`` is the buffer manager. It holds the dequeue command and the
flush count, and it instantiates the cell links with the free list and the
chain of the packet being received (``sxb_voq_links``), the per-VOQ queue
state (``sxb_voq_queue``), the read-out with the data and header memories
(``sxb_voq_read``), the multicast side (``sxb_voq_mc``) and the ECC event
collector (``sxb_voq_ecc``). The cells of the packet in progress
are chained as they are allocated. A unicast commit then links the old tail
of its VOQ to the packet's first cell, so the cells of every VOQ form one
chain from head to tail, and each VOQ keeps its cell count, head and tail.

The free list is linked through the cell links with a never-used counter in
front, so reset needs no walk. Cells leave at its head and returned chains
join at its tail, so an allocation and a return can share a cycle. The
cell-link memory has two write ports for this. The chain side writes the
link of a new cell or of a queue's old tail, and the free side writes the
link of the free-list tail. They never meet on one entry. One chain is
returned per cycle, in this order:

#. an aborted packet, because the next packet may allocate in the following
   cycle;
#. the cell just read out, which the next allocation takes directly if it
   comes first;
#. a flushed queue;
#. a retired multicast packet, whose lane admissions wait until it is back.

A flushed queue is first taken into a register and joins the list from
there in a later cycle, so the read of the queue state ends at a flop. The
next class can be taken in the cycle the register empties, so a flush walks
its classes as fast as before. A flushed chain leaves its class count when
it joins the list.

Flush and reinitialization
~~~~~~~~~~~~~~~~~~~~~~~~~~

A flush of output P (``seq_flush_valid``, ``seq_flush_port``) walks the
classes of P in order. For a class whose queue holds cells, the whole chain
from head to tail goes onto the free list in one return, its count goes out
on ``voq_flush_valid`` and ``voq_flush_cells`` and leaves the class count,
and the VOQ's slots, undelivered packets and in-packet state are cleared. An
empty class takes one cycle. An abort can come at most every second cycle
and a cell return once per cell time, so the flush ends within
``4 * NUM_CLASSES + 4`` cycles of the strobe while the other outputs are
served as usual. The sequencer raises the strobe only after the output has
drained, so no cell of P is being read.

``seq_reinit`` empties the input in the cycle it is raised. The free list
and the never-used counter start again from zero, every queue and class
count is cleared, and ``voq_flush_cells`` reports every cell in use once:
queued for a unicast or a multicast packet, being received, or held by a
multicast lane. Cells already on their way back to the free list are not
counted. These are a cell just read out and a multicast chain given up by a
flush or retired at its admission. A flushed queue not yet spliced is counted
here instead of at its splice. Whatever else happens in that cycle is dropped
with the buffer. That includes the ingress decisions of the cycle before,
which are presented in it. ``sxb_ing`` consumes a packet still
arriving up to its last beat without allocating, and ends it with
``ing_abort`` and ``ing_abort_keep``, which is neither a commit nor a drop.
Its cells are part of the count.

What the ingress decides in the reinitialization cycle never reaches the new
buffer. Its allocation and commit are cleared in the decision register,
and only the report goes out. A packet it drops in that cycle still sends
its abort in the next cycle, marked late, with the cells the buffer held for
it. The buffer sends the count a cycle later than a flush count and leaves
those cells out, because before the registers the abort would have returned
them ahead of the reinitialization.

A double-bit error in a cell-link, header, packet-link, packet-length or
multicast-record word raises ``voq_reinit_req`` for one cycle and sets a
flag in ``sxb_voq_ecc`` that holds until ``seq_reinit``. While it is set the
input drains without trusting any chain or length it has stored:

* The read-out sets ``ERR`` on every cell it sends. A cell whose own link or
  header is broken carries it from beat 0, and a cell already leaving when
  another word breaks gets it on a later beat, which the egress handles the
  same way.
* A unicast queue or multicast lane follows no cell link, including the one
  read in the cycle of the error. Its head stays on the cell just read, and
  the cell times still matched read that cell again.
* A cell read out is not returned to the free list. It stays counted in its
  class, and a separate count takes it out of ``voq_flush_cells``, because
  the sequencer and the outputs treat every cell sent as gone.
* A released length slot is not refilled from the undelivered packets, so
  no length or packet link read through the broken word reaches the tile.
  This already holds in the cycle the packet link or length reads back bad.
* No multicast admission is requested.
* Allocation takes only never-used cells, because a broken link could have
  put a cell in use onto the free list. Aborted, flushed and retired chains
  still go onto the list, which nothing takes from.

Take the link of the first cell of a waiting 3-cell packet, broken so that
it names the last cell of the packet behind. The first cell leaves with
``ERR``, and the cell times matched after it send that first cell again,
also with ``ERR``. If all three cells were matched before the input was
masked, the egress counts three cells against the reserved length and drops
the packet, returning all three credits. Otherwise the purge at the
reinitialization returns them. The cell named by the broken link is never
read, and the reinitialization counts it with the rest of the second
packet.

Cells read while the input drains can find more broken words. They are
counted and logged but raise no second request, because a second
reinitialization would empty the input again after it had taken new
packets.

ECC events
~~~~~~~~~~

Every word read that carries SECDED is checked when its contents are used,
and a cycle can find several errors: a data word and its cell's header, the
link of the cell read and the free-list head, two packet-link words on the
delivery side and one on the dequeue side, and the record and packet link of
a multicast packet at its admission. ``voq_ecc_corr_cnt`` and
``voq_ecc_uncorr_cnt`` count them (saturating at 7), and the mem and addr
of each kind name one of them, the first in the order data, cell links,
cell headers, packet links, multicast records. Data addresses are
``{cell, word}`` and every other address is the cell, in 11 bits.

Row events
~~~~~~~~~~

``sxb_voq`` drives one event per cycle on its row (``voq_evt_*``):

============ ==================================================================
Flag         Meaning
============ ==================================================================
enq          a packet of ``voq_evt_cells`` cells was committed to VOQ
             ``(i, voq_evt_out, voq_evt_class)``, pending rises by that much
len          ``voq_evt_cells`` is the length of the next packet not yet given
             to the tile, pushed into its free length slot
============ ==================================================================

Both flags may be set in one event. The voq keeps per VOQ the number of
lengths the tile holds (0 to 2) and sends a length event whenever the tile
has a free slot and an undelivered packet exists. It learns that a slot was
consumed from the row accept report of a unicast first cell, in the cycle
after the accept. With ITERATIONS 1 the accept is in phase 1, the release
is applied in phase 3 and the refill event is seen by the next snapshot. A
commit and a slot release share one update port, commits first, so a
release waits at most one cycle. When the release is for the queue being
committed to and that queue has no undelivered packet, both are applied in
the same cycle and the event carries enq and len with the committed length.
This matters because the ingress commit reaches the buffer through a
register, and with single-cell packets at ``CELL_BEATS`` 4 it lands in the
cycle of the release. Without the merge the refill would move into the
snapshot cycle and be seen a cell time late.

Dequeue
~~~~~~~

In the cell time after its round, a matched input reads the head cell of the
named queue in the odd slots, corrects each word and streams the beats with
the header on the first beat (``voq_xb_sop``). The header and the cell's
link come back in phase 4, and the link becomes the VOQ's new head if cells
are still queued behind the cell. The link of a packet's last cell leads to
the next packet only if that packet was committed while the cell was still
queued. When the queue was empty at the commit, the commit sets the head
itself and the link read is ignored. The buffer decides this from its counts
and the flag the commit left, not from the header's LAST flag.

The header word itself supplies only BYTES, LAST and DEST. SRC is the port,
CLASS and MC come from the dequeue command, FIRST comes from the queue or the
lane, and LEN of a first cell from the reservation (below). A unicast queue learns whether its head cell is a first cell from
the row accept report of the round (``xpt_row_acc_first``), and a multicast
lane counts the cells it has sent against the admitted length, which also
tells it where the packet ends. An uncorrectable header word therefore
changes no state of the buffer. It sets ``ERR`` from beat 0, and only word 0
of the cell is checked for data errors, because the byte count is not known.
The cell's link is still followed, because it is a separate word that read
back good. From the next cell on the input drains as for any broken word
(see Flush and reinitialization).

The header of a unicast first cell carries the length that the column
reserved, which the buffer keeps from the row accept report of the round
(``xpt_row_acc_len``). The packet-length word is still read and checked at
the dequeue, but its value is not used there. The word can break after its
length went to the tile, and an egress that purges a partial packet returns
the length its context took from the header. For example, take a 4-cell
packet whose length word breaks after its length event. The column reserves
4, the header says 4, and if the input is reinitialized after the first cell
has left, the purge at that output returns all 4.

A double-bit error in a later data word is found after the header has
left, so ``ERR`` is held on the header lane for the rest of the cell and the
egress takes it from every beat. Beat ``b`` leaves the voq in phase
``DEQ_LAT + b`` (5 + b) counted from the start of that cell time. Each
64-bit lane is checked by its own SECDED code.

Crossbar and output side
------------------------

``sxb_xbar`` registers its inputs, selects in two levels of at most 16:1
with a register between them, and registers its outputs, so beat ``b``
reaches ``sxb_egr`` in phase ``DEQ_LAT + 3 + b``. It delays the select
internally to meet the data. Several outputs may select one input. For each
bank, every output keeps its own copy of the select decoded to one hot, so a
select flop feeds the AND-OR tree of one lane (171 bits at the defaults) and
nothing else.

Reassembly
~~~~~~~~~~

``sxb_egr`` writes arriving words into its reassembly memory on even slots
and links them per context (source, class and cast), with its own free list.
A context knows the reserved length of its packet and counts its cells. When
that many cells have arrived the packet joins the completion queue. The
header's LAST flag is not used, because it may come from a broken header
word, and a checker asserts that it agrees with the count on every cell
without ``ERR``. The sender (``sxb_egr_tx``) reads on odd slots through a
small prefetch buffer, so ``tvalid`` has no gaps inside a packet. A cell goes back to the free list once its last word has
been read, and every freed cell returns one credit on ``egr_cred_valid`` and
``egr_cred_cnt``. A packet with ``ERR`` on any beat is dropped whole when its
last cell has been written. It is counted then, and its chain goes back to
the free list in one link write with all its cells credited in one return,
once the purge leaves a slot (see Purge).

Purge
~~~~~

On ``seq_purge_valid`` the egress walks the contexts of the named source,
unicast and multicast in every class, that hold a partial packet. Each chain
is spliced onto the free list, and the context's whole reserved length is
returned in one credit return, cells not yet arrived included. For example,
a jumbo of 72 cells with 10 arrived frees 10 cells and returns 72 credits.
The purge engine, the disable walk and the splice port they share with
error drops are in ``sxb_egr_purge``.

A splice takes a cycle in which the free list has nothing else to do. That
is an even slot without an arrival, or an odd slot in which the sender
frees no cell and no packet is dropped under a first cell. The purge has
the first claim on every such slot, and packets dropped for ``ERR`` take the
ones it leaves, so an error drop never delays a purge.

Packets dropped for ``ERR`` wait as one chain, kept as a head, a tail and a
cell count. A packet completes when its last word is written, always in an
even slot, and ``egr_err_drop`` pulses in the next cycle. With no chain
waiting the packet becomes the chain. Otherwise we write the link of the
chain's tail to the packet's head and move the tail and count to it. That
write uses the arrival link port, which arrivals and drops under a first cell
only use in odd slots. A packet that completes in the cycle the chain is
spliced starts a new chain instead, because the splice writes the old
tail's link to the free-list head in that cycle. The chain goes back in one
splice with one credit return for all its cells, so a return can carry up
to ``EGR_CELLS`` credits. For example, at ``CELL_BEATS`` 4 with a purge
taking the only free slot of each cell time, nine one-cell packets with
``ERR`` can complete during the purge and come back after it as nine cells
and nine credits in one cycle.

Purges of several sources are queued. A source takes two cycles to pick and
scan, and each open context three more on a quiet output: the scan that
finds it, the context read and the splice. The scan reads in the cycle it
finds a context if the context port is free. Cells arrive in one fixed
phase (``a_sop_phase``), at most one per cell time, and an arrival holds the
port for three cycles (its read, its write and the cycle in which the open
flags follow). The port is therefore free in the cycle before the next
arrival, and the even slot two cycles after an arrival is free for a
splice. Once the walk runs, a context takes at most four cycles, and the
first context of a source can wait three more for the port.
``egr_flush_busy`` falls two cycles after the engine goes idle, which gives
these bounds from the strobe:

=================================== ========================= ==============
Purge                               Engine's worst case       Interface
=================================== ========================= ==============
one source, no open context         4                         4
one source, ``N`` open contexts     ``7 + 4 * N``             ``4 + 7 * N``
each further source queued          ``2``, or ``5 + 4 * N``   ``2 + 7 * N``
=================================== ========================= ==============

They hold at every ``CELL_BEATS``. The worst case needs an arrival in every
cell time, a drop under a first cell in the odd slot after it and the sender
freeing a cell in the other odd slot, which leaves the purge one splice slot
and one context read per cell time. At ``CELL_BEATS`` 4 that is one context
per cell time. The directed test ``egr_purge_progress_cb4`` sends exactly
this traffic, with a packet with ``ERR`` completing in every cell time, and
measures 39 cycles for ``N`` of 8 at the worst strobe phase, as do its runs
at ``CELL_BEATS`` 8 and 16 (``egr_purge_progress`` and
``egr_purge_progress_cb16``). ``sxb_egr_chk``
asserts both columns (``a_purge_walk`` and ``a_purge_bound``), also while
tb_egr sends stray cells. A first cell that such a flow sends for a source
under purge can open one more context, and the checker allows 7 cycles for
it.

The sequencer purges only after the cell times in flight have drained, so
in normal operation no cell of a purged packet arrives later.

Cells that fit no packet
~~~~~~~~~~~~~~~~~~~~~~~~

We do not rely on the drain to keep the free list whole, because a late
continuation would be linked behind a cell that is already free. Each
context has an open flag in flops (``ctx_open``), set by a cell that leaves
its packet short of LEN and cleared by the cell that completes it or by the
purge. The flag is looked up in the cycle of the first beat, before the
cell takes a cell from the free list. A continuation without the flag, a
first cell with LEN 0 or above ``MAX_PKT_CELLS`` and a cell whose class has
no context are dropped there: they take no cell, their beats are not
written and the context is not read. A purge that clears the flag in that
same cycle is taken into account, so a continuation racing the purge is
either linked before the purge reads the context or discarded.

The flag is written one cycle after the context record, from the
completion registers, so the context read does not drive the flags' 512
enables at the defaults. That is early enough, because the next cell of a
context comes at least four cycles after the last. The purge does not read
a context in that cycle either, so it never sees a flag that lags its
record.

A first cell that finds the flag set opens its packet as usual, and in its
second cycle the old chain, which the context read has just returned, goes
onto the free list. A first cell writes no arrival link, so that port writes
the old tail's link to the free-list head, and when the sender frees a cell
in the same cycle the chain goes in behind it. The credit return of that
cycle carries the old LEN, plus one for the freed cell. Arrivals come in
even phases, so the second cycle is odd and meets no pop, and a splice
waits for another slot.

A discarded cell and a dropped packet each pulse ``egr_err_drop`` two
cycles after the first beat, which is an even cycle. A packet dropped for
``ERR`` pulses it in an odd cycle, so two error drops never meet in one
cycle and each counts once. The checker ``sxb_egr_chk`` keeps open flags
of its own from the lengths and counts and checks every arrival against
them. It also asserts the normal flow (``a_continuation_open``,
``a_first_idle``, ``a_first_len``, ``a_class_range``), except while tb_egr
sends such cells on purpose (``stray_allowed``).

Port disable
~~~~~~~~~~~~

A disable takes effect when ``csr_port_en`` falls at the apply. From then on
the output starts no packet, and the stream rules still hold:

* A packet whose first beat is already on ``tvalid`` is finished, whether the
  sink has taken that beat or not. The sender keeps a flag (``tx_shown``)
  that is set when ``tvalid`` was up without ``tready`` in the cycle before,
  and never drops a head word while it is set, so a first beat held by a
  stalled sink stays until the sink takes it.
* Words already read for packets whose first beat is not shown are dropped
  from the output buffer without raising ``tvalid``, and later packets are
  walked without reads. Their cells are freed and credited as they are
  walked.
* After the drain the egress purges the partial packets of every source.
  It marks every source for purging at once and takes them in order of
  their number, two cycles each and four more for each context it splices.

The drop is decided from ``csr_port_en`` in the same cycle. The enable
falls at the end of the apply cycle, so a packet first shown in the apply
cycle is finished, and a head word that would have been shown for the first
time from the next cycle on is dropped instead. This includes a packet that
the sender has already taken from the completion queue, so its prefetch
never lets one more packet through.

The packets stored when the disable takes effect, and those completed while
the port is disabled, stay marked for discard if the port is enabled again
before they leave. This matters when the sink holds a packet for a long
time. For example, take a stalled sink with the first beat of packet A on
``tvalid``, packet B already read into the output buffer, packet C stored
and packet D partly arrived. A disable followed by an enable before the sink
moves lets only A leave. B and C are discarded when the sink has taken A,
and D by the purge. The purge of partial packets runs after every disable.

Each packet lost in these ways counts once in ``EGR_DISCARD``. The sender,
its buffer and the purge can each report a discard in the same cycle, so the
egress keeps a small count and reports one per cycle.

``egr_flush_busy`` is high from the cycle after the disable until the
drain, the walk of every source and every purge strobe that arrived
meanwhile are over, and the sequencer holds ``FLUSH_DONE`` until then. On
an enabled output the same flag covers only the purge strobes, and every
pass waits for it (see Flush and reinitialization under the scheduler). It
does not wait for the sender. Stored packets already counted for discard
stay marked when the port is enabled again, so the sender can still be
walking them behind a stalled sink. Without the hold, a port enabled as
soon as ``FLUSH_DONE`` was set could take a new packet from a source that
the walk had not reached yet, and the walk would purge it. For example, at
RADIX 16 with 16 partial packets held at the disable, the walk runs until
about 150 cycles after the apply, while the pass alone would set
``FLUSH_DONE`` within 66.

Register block
--------------

Enables and apply
~~~~~~~~~~~~~~~~~

At an apply cycle (``seq_cfg_apply`` with ``APPLY_PENDING`` set) ``sxb_csr``
copies the shadow registers to the active configuration at the end of the
cycle. The active enables (``csr_port_en``), their copies for the ingress
(``csr_port_en_copy``) and the enables that the group table uses all load
the same value in that edge, so every unit sees the new enables from the
next cycle on.

A port whose enable falls at an apply has a running flush until the edge
that sets its ``FLUSH_DONE``. We keep a flag per port for it
(``flush_running_q``), set at the disabling apply and cleared by the
registered done event (``ev_flush_done_q``), which is the same edge that sets
the bit. The flag follows the event and not the bit, because software may
leave the bit at 1 from an earlier flush or clear it at any time. An apply
that enables a port whose flush is running copies a 0 for that port and
sets its held bit (``enable_held_q``). At every apply strobe, with or
without ``APPLY_PENDING``, a held port whose flush is over gets its enable
and its held bit clears. An apply with ``APPLY_PENDING`` writes every held
bit again from the shadow, so a 0 there cancels the hold, also at the
boundary that would have released it. Other ports and the weights and
thresholds take the apply as usual.

Say the port's ``ev_flush_done_q`` is high in cycle ``d``. ``FLUSH_DONE``
reads 1 from ``d+1`` and the flag is clear there, so the first apply strobe
in a cycle ``a >= d+1`` releases the enable. ``csr_port_en``, every copy
and ``PORT_EN_ACTIVE`` read 1 from ``a+1``, as after an apply in ``a``. A
strobe in ``d`` itself keeps the hold for one more cell time. For example,
at ``CELL_BEATS`` 8 with port 3 disabled at the apply of cycle 100 and
enabled again at 108, ``seq_flush_done`` is high in 288 and the event
register in 289. ``FLUSH_DONE`` reads 1 from 290, and the strobe of 292
releases the enable, which the active enables show from 293.

The next enables are computed from registers only (shadow, flush flag,
held bit and ``APPLY_PENDING``), so the release puts one gate and one mux
in front of each enable flop and of the rebuild's start compare.

The live-group rebuild starts again from entry 0 at every strobe that
changes the enables, a release included. A running rebuild is abandoned,
and every entry, including those it had passed, is read again with the new
enables. A walk result still in flight at the restart is written with the
old enables, and the new walk overwrites it when it reaches that entry, so
the vector ends right for the final enables. A release usually comes about
200 cycles after the disable, while the rebuild that the disable started is
still running, and the rebuild then takes up to 257 cycles from the
release on a quiet block.

The bound checker keeps its own flush flags and held bits from
``csr_port_en`` and the done events. It asserts that no port is enabled
while its flush runs, that a held enable is taken at the first strobe after
its flush, that every copy of the enables agrees, that a change of the
enables restarts the rebuild, and that outside a rebuild every live bit
matches the table and the enables.

Memories
--------

============================ ========= ============================= ============
Memory                       Per       Size at defaults              Kept in
============================ ========= ============================= ============
input data                   input     512 x (256 + 32)              macros
cell links, two write ports  input     128 x (7 + 5)                 flops
cell headers                 input     128 x (42 + 7)                wrapper
packet links                 input     128 x (9 + 5) and (7 + 5)     flops
queue state                  input     256 VOQs: count, head, tail,  flops
                                       slots, undelivered
multicast records, links     input     128 x (24 + 6), 128 x (7 + 5) flops
reassembly data              output    1024 x 256                    macros
egress links, contexts       output    256 x 8, 2 x RADIX x classes  flops, wrapper
completion queue             output    256 x about 20                wrapper
group table                  block     256 x RADIX                   wrapper
============================ ========= ============================= ============

Every write of the input data and header memories starts at the buffer's
write register, which holds the word with its check bits (see Input side).

The layout build (RADIX 8, ING_CELLS 64, EGR_CELLS 128, MAX_PKT_BYTES 8192)
puts the input data on a 256x256 and a 256x32 fakeram macro and the
reassembly data on two 256x256 macros. Everything else there is in flops.

Budgets
-------

Zero-load latency of a 64-byte packet at the defaults, first ingress beat to
first egress beat: 4 beats, about 4 cycles to commit through the ingress
decision register and send the enqueue event, up to 8 cycles until the next
snapshot, 8 cycles of round, 1 cycle to hand the matching over, ``DEQ_LAT``
of 5 to the first beat, 3 crossbar stages, up to 4 beats of store at the
output and about 3 cycles to read and present. That is about 40 cycles plus
up to 2 of slot alignment, 42 at most, within the specification's 56.
