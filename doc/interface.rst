Sullana-XBAR interface specification
====================================

Sullana-XBAR is an input-queued cell switch with ``RADIX`` ports. Each port
receives packets on an AXI4-Stream slave, and every packet leaves, whole and
unchanged, on the AXI4-Stream master of its destination port or of every
member of its multicast group. Inside, packets are cut into cells of
``CELL_BEATS`` beats, wait in virtual output queues at their input, are
matched once per cell time by an iSLIP scheduler, cross the crossbar and are
reassembled at the output. This document says what is seen at the ports and
registers, precisely enough to build a reference model from it alone.
The architecture description gives how the units do it and the scheduler
boundary that the reference model follows cycle by cycle.

Parameters
----------

=============== ======= ================= ==========================================
Parameter       Default Legal values      Meaning
=============== ======= ================= ==========================================
RADIX           64      4 to 128, 2^n     ports
DATA_W          128     64, 128, 256      TDATA width
CELL_BEATS      8       4, 8, 16          beats per cell, cycles per cell time
NUM_CLASSES     4       1 to 8            traffic classes, class 0 strict priority
ITERATIONS      4       1 to CELL_BEATS/2 iSLIP iterations per cell time
ING_CELLS       128     16 to 256, 2^n    cells of buffer per input
EGR_CELLS       256     32 to 512, 2^n    cells of reassembly memory per output
MAX_PKT_BYTES   9216    64 and up         longest accepted packet
=============== ======= ================= ==========================================

Derived values used below:

* ``CELL_BYTES = CELL_BEATS * DATA_W / 8`` (128 at the defaults).
* ``MAX_PKT_CELLS = ceil(MAX_PKT_BYTES / CELL_BYTES)`` (72 at the defaults).
* A packet of ``B`` bytes occupies ``ceil(B / CELL_BYTES)`` cells.

``MAX_PKT_CELLS`` must not exceed ``ING_CELLS`` and twice it must not exceed
``EGR_CELLS``. A parameter set that breaks any rule in this section does not
elaborate.

Ports
-----

Per-port AXI4-Stream signals are flattened into buses. Port ``p`` of a bus
of width ``W`` per port occupies bits ``[p*W +: W]``.

================ ====== ================= =========================================
Signal           Dir    Width             Description
================ ====== ================= =========================================
clk              in     1                 the only clock
rst_n            in     1                 asynchronous reset, active low
s_axis_tvalid    in     RADIX             ingress TVALID
s_axis_tready    out    RADIX             ingress TREADY
s_axis_tdata     in     RADIX*DATA_W      ingress TDATA
s_axis_tkeep     in     RADIX*DATA_W/8    ingress TKEEP
s_axis_tlast     in     RADIX             ingress TLAST
s_axis_tdest     in     RADIX*9           destination, sampled on the first beat
s_axis_tuser     in     RADIX*3           class, sampled on the first beat
m_axis_tvalid    out    RADIX             egress TVALID
m_axis_tready    in     RADIX             egress TREADY
m_axis_tdata     out    RADIX*DATA_W      egress TDATA
m_axis_tkeep     out    RADIX*DATA_W/8    egress TKEEP
m_axis_tlast     out    RADIX             egress TLAST
m_axis_tdest     out    RADIX*8           source port of the packet
m_axis_tuser     out    RADIX*4           class in [2:0], multicast flag in [3]
psel             in     1                 APB4
penable          in     1                 APB4
pwrite           in     1                 APB4
paddr            in     16                APB4 byte address
pwdata           in     32                APB4
pstrb            in     4                 APB4 write strobes
pprot            in     3                 APB4, ignored
prdata           out    32                APB4
pready           out    1                 APB4
pslverr          out    1                 APB4
irq              out    1                 level interrupt
================ ====== ================= =========================================

Every input is sampled and every output changes on the rising edge of
``clk``.

Reset
-----

``rst_n`` is asserted asynchronously and must be deasserted synchronously to
``clk`` by the integrator. While it is low, every control register returns to
its reset value, ``s_axis_tready`` and ``m_axis_tvalid`` are low, and
``pready`` is low. Memory contents are not reset and nothing depends on them:
every queue, free list and table starts empty through reset control state.

The block needs no initialization sequence. ``s_axis_tready`` is high, and
an APB access completes normally, from the first rising edge after ``rst_n``
is deasserted. A reset in mid-traffic discards every packet held in
the block, including a packet partly received or partly sent. The egress
master simply stops, so a sink sees a truncated packet only when ``rst_n``
is asserted in the middle of it. The register block returns to its reset
values, including statistics and logs.

Ingress stream
--------------

A packet is the sequence of accepted beats (``tvalid && tready``) up to and
including the beat with ``tlast`` set. ``tdest`` and ``tuser`` are taken from
the first beat and ignored on the others.

* ``tkeep`` must be all ones on every beat but the last. On the last beat it
  must be a contiguous run of ones starting at byte 0, and not zero.
* ``tdest[8]`` clear means unicast to port ``tdest[7:0]``. ``tdest[8]`` set
  means multicast to group ``tdest[7:0]`` of the 256-entry group table.
* ``tuser`` is the class, 0 to ``NUM_CLASSES-1``.

``s_axis_tready`` is high except in reset and for single cycles in which the
buffer write path is full. That happens only when packets with an odd number
of beats arrive back to back. The ingress never holds ``tready`` low for lack
of buffer space or because of a drop. It drops instead.

Drops
~~~~~

A packet is either accepted whole or dropped whole. A dropped packet is
consumed from the port at full rate and counted once, in the counter of its
input port named by the first reason found. Reasons are checked in the order
of the table, at the beat given.

============== ================ ==============================================
Counter        Checked at       Condition
============== ================ ==============================================
DROP_DISABLED  first beat       the input port itself is disabled, or was
                                disabled while the packet was arriving
DROP_DEST      first beat       unicast port at or above RADIX or disabled,
                                or a group with no enabled member
DROP_CLASS     first beat       ``tuser`` at or above NUM_CLASSES
DROP_KEEP      every beat       ``tkeep`` malformed as defined above
DROP_GIANT     every beat       the byte count exceeds MAX_PKT_BYTES
DROP_THRESH    each new cell    the cells held by this class at this input
                                would exceed the class threshold
DROP_NOBUF     each new cell    no free cell in the input buffer
DROP_DEST      last beat        the unicast destination is disabled at
                                that beat, or the group now has no enabled
                                member
DROP_RUNT      last beat        fewer than 64 bytes
============== ================ ==============================================

Reasons checked at the same beat are taken in table order. Once a packet is
marked for dropping, the rest of its beats are consumed and discarded and no
further reason is counted. A unicast packet goes into its queue only at its
last beat, so a packet whose destination is disabled and enabled again
(after its flush) before that beat is delivered. The cells held by a class
count the cells of packets of that class that are queued, still being
received, or being flushed, at this input. A packet whose count reaches its
threshold exactly is accepted. The threshold of every class resets to
``ING_CELLS``, so only ``DROP_NOBUF`` can limit a class after reset. A new
cell is checked against the thresholds in force when its beat was taken, so
a beat taken at the edge of an apply sees the old ones, as it does for the
enables.

Egress stream
-------------

Each output sends whole packets. Once ``tvalid`` rises on the first beat of a
packet it stays high, beat after beat, until the beat with ``tlast`` has been
accepted, so there are no gaps inside a packet. ``tdata`` carries the
packet's bytes in order, ``tkeep`` is all ones on every beat but the last and
a run of ones from byte 0 on the last, and ``tdest`` and ``tuser`` are
constant over the packet:

* ``tdest[7:0]`` is the input port the packet arrived on.
* ``tuser[2:0]`` is the class and ``tuser[3]`` is set for a multicast copy.

``m_axis_tready`` may be held low for any time. It only slows the output,
and the scheduler stops sending cells to an output whose memory is full.

Cells that fit no packet
~~~~~~~~~~~~~~~~~~~~~~~~

An output reassembles the cells of one input, class and cast (unicast or
multicast) as one packet at a time. The packet opens with its first cell,
whose LEN is the length the scheduler reserved, and is complete when LEN
cells have arrived. LAST is not used. In normal operation every cell fits
this, because an output purges an input only after the cell times in
flight have drained. A cell that does not fit never takes reassembly memory
that the output could not give back:

=============================== ===============================================
Arriving cell                   Action at the output
=============================== ===============================================
continuation (FIRST clear) and  discarded, taking no memory, returning no
no packet of its input, class   credit and changing no packet
and cast open
first cell with LEN 0 or above  discarded in the same way. A packet open for
MAX_PKT_CELLS                   its input, class and cast stays open.
cell with CLASS at or above     discarded in the same way
NUM_CLASSES
first cell while a packet of    the open packet is dropped whole, its cells are
its input, class and cast is    freed and its whole LEN is returned as credit,
open                            and the first cell opens its own packet
=============================== ===============================================

Each row counts once in ``EGR_ERR_DROP`` of the output and sets
``IRQ_EGR_ERR``. A cell beyond the LEN of its packet is therefore
discarded, and a packet that gets fewer than LEN cells is dropped by the
next first cell of its input, class and cast, or purged. A continuation
that arrives while the output purges its input either joins its packet
before the purge reaches it and is freed with it, or is discarded. The
packet's LEN is returned once either way. For example, output 3 holds two
cells of a 4-cell packet from input 5 when it purges input 5, and two more
cells of that packet arrive later. Output 3 returns 4 credits at the purge,
discards the two cells, adds 2 to ``EGR_ERR_DROP`` and sends nothing of the
packet.

Purges and error drops at an output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An output gives the cells of a purged partial packet, and of a packet it
drops for ``ERR``, back to its free memory in one step each, with the
packet's credit. A purge goes first: a packet dropped for ``ERR`` gives its
cells back only in a cycle in which the purge has none to give back, and
several such packets can wait together and be given back in one step. A
packet dropped for ``ERR`` counts in ``EGR_ERR_DROP`` and sets
``IRQ_EGR_ERR`` when its last cell has been stored, not when its cells are
given back, and each such packet and each cell or packet under Cells that
fit no packet counts once, even when two of them meet in one cycle. One
credit return can then carry up to ``EGR_CELLS`` credits.

Neither error drops nor the cells that the output receives, sends or drops
under a first cell can hold a purge beyond the bound given under Passes, at
any ``CELL_BEATS``. For example, at ``CELL_BEATS`` 4 an output that receives
a packet with ``ERR`` and drops a packet under a first cell in every cell
time, while it sends stored short packets, still finishes a purge of ``N``
partial packets within ``4 + 7 * N`` cycles of its start.

Ordering and delivery
~~~~~~~~~~~~~~~~~~~~~

Every accepted packet is delivered exactly once to its unicast destination,
or exactly once to every group member that is enabled when the packet is
admitted (see Multicast), unless it is dropped for an uncorrectable memory
error or discarded by a port disable. Nothing is duplicated.

Packets of one input, output and class leave in the order they were
accepted, separately for unicast and multicast. There is no order between
unicast and multicast packets, between classes, or between inputs. An
output sends packets in the order their last cells arrived at it.

Cells and cell times
--------------------

A packet of ``B`` bytes is cut into ``ceil(B / CELL_BYTES)`` cells. Each cell
but the last holds ``CELL_BYTES`` bytes, and the last holds the rest. Time is
divided into cell times of ``CELL_BEATS`` cycles. In every cell time each
input sends at most one cell and each output receives at most one cell,
except that a multicast cell goes to several outputs at once. The matching
used in one cell time is computed in the cell time before it.

Each cell travels with a header:

=========== ===== ===========================================================
Field       Bits  Meaning
=========== ===== ===========================================================
SRC         8     input port
CLASS       3     class
MC          1     multicast
FIRST       1     first cell of its packet
LAST        1     last cell of its packet (the output counts cells instead)
BYTES       10    valid bytes in this cell, 1 to CELL_BYTES
LEN         9     packet length in cells (meaningful on the first cell)
DEST        8     destination port or group
ERR         1     uncorrectable data or header error in this cell
=========== ===== ===========================================================

The header lane layout is in ``rtl/include/sxb_consts.vh``.

Scheduling
----------

The scheduler computes one matching per cell time with iSLIP of
``ITERATIONS`` iterations, each a grant step followed by an accept step.
This section gives the rules. The architecture description (The snapshot
rule) gives the exact cycle at which each event becomes visible to a round,
which the reference model must follow to reproduce every matching.

State
~~~~~

Per output ``o``:

* ``credit[o]``: reassembly cells neither holding data nor reserved,
  ``EGR_CELLS`` after reset.
* A hold: valid, owner (an input and class for unicast, or an input and lane
  for multicast), length in cells, and whether it is reserved.
* Per class ``c``: a unicast grant pointer ``gptr[o][c]`` and a multicast
  grant pointer ``mptr[o][c]``, and a cast turn ``oturn[o][c]`` (unicast or
  multicast first).
* Weighted round-robin state: a favored class ``fav[o]`` in 1 to
  ``NUM_CLASSES-1`` and a counter ``wcnt[o]``.

Per input ``i``:

* Accept pointers ``aptr0[i]`` (class 0) and ``aptrn[i]`` (classes 1 and up).
* Cast turns ``iturn0[i]`` and ``iturnn[i]``.
* Two multicast lanes. Lane 0 carries class 0 and lane 1 carries every other
  class. Each lane has an active packet (class, fanout, cells left), the
  residue of its current cell, and at most one admitted next packet.

Per unicast VOQ ``(i, o, c)``: the queue of committed packets with their
lengths, and the cells left of the packet whose cells are being sent.

Pointers, turns and holds reset to input or output 0, multicast first and
empty. ``fav`` resets to 1 and ``wcnt`` to the class 1 weight.

Requests and eligibility
~~~~~~~~~~~~~~~~~~~~~~~~

A port takes part as input and as output only while it is enabled. Each round
first decides, per VOQ and per lane, whether a request exists and whether it
is eligible. A unicast VOQ ``(i, o, c)`` requests when it is not empty. Its
next cell is a continuation when cells of its head packet have already been
sent, and a first cell otherwise. Let ``L`` be the head packet's length and
define for output ``o``:

* ``held[o]`` is the length of an unreserved hold at ``o``, else 0.
* ``room0[o] = credit[o] - held0[o]``, where ``held0`` counts only an
  unreserved hold owned by class 0 (unicast class 0 or lane 0).
* ``roomn[o] = credit[o] - held[o] - MAX_PKT_CELLS``. The last term keeps
  room for one class 0 packet at every output.
* Both rooms are reduced by a further ``MAX_PKT_CELLS`` when ``o`` granted a
  unicast first cell in the last iteration of the previous round, and are
  taken as 0 when negative.

Then the request is:

* eligible, when the next cell is a continuation;
* eligible, when it is the first cell of the packet that owns a reserved
  hold at ``o``;
* ineligible, when it is the first cell of the packet that owns an
  unreserved hold at ``o``;
* eligible, when it is any other first cell and ``L <= room0[o]`` (class 0)
  or ``L <= roomn[o]`` (other classes);
* a hold candidate otherwise, when ``o`` has no hold. A hold candidate takes
  part only in the grant step of iteration 1.

A multicast lane of input ``i`` requests output ``o`` when ``o`` is in the
residue of the lane's current cell. Such a request is always eligible,
because the packet's room was reserved at admission.

Rank
~~~~

At output ``o`` a request of class ``c`` and cast ``m`` has a rank. Class 0
ranks first. The other classes follow in rotating order starting at
``fav[o]``: ``fav[o]``, ``fav[o]+1``, and so on, wrapping from
``NUM_CLASSES-1`` to 1. Within a class, the cast named by ``oturn[o][c]``
ranks above the other cast. Every request of one rank has the same class and
cast.

Grant step
~~~~~~~~~~

Every output not matched in an earlier iteration of the round looks at the
eligible requests (and in iteration 1 the hold candidates) from inputs that
can still accept. It takes the best rank present and, among requests of that
rank, the first input at or after ``gptr[o][c]`` (unicast) or ``mptr[o][c]``
(multicast) in increasing port order, wrapping at ``RADIX``. It sends a grant
to that input, except that a winning hold candidate receives no grant.
Instead the output records the candidate as its hold and grants nothing in
this step.

An input can still accept when it is unmatched. An input that accepted
multicast grants of a lane earlier in the round can still accept, but only
further grants for the residue of that lane's current cell. Its other
requests are withdrawn for the rest of the round.

Accept step
~~~~~~~~~~~

An unmatched input sorts its grants into two tiers. Tier 0 holds the lane 0
multicast grants and the class 0 unicast grants. Tier 1 holds the lane 1
multicast grants and the unicast grants of every other class. The input uses
tier 0 when it has any grant there, else tier 1. Within the tier, when both
casts have grants, it takes the cast named by its turn (``iturn0`` or
``iturnn``), else the cast that has grants. Taking multicast means accepting
every multicast grant of that lane. Taking unicast means accepting the one
unicast grant whose output is the first at or after ``aptr0[i]`` (tier 0) or
``aptrn[i]`` (tier 1).

An input that accepted multicast grants earlier in the round accepts every
further grant for the same lane. A multicast cell is complete when its
residue is empty. Every output that accepted becomes matched.

Pointer and turn updates
~~~~~~~~~~~~~~~~~~~~~~~~

Pointers and turns change only for accepts in iteration 1, following iSLIP:

* A unicast accept of ``(i, o, c)`` sets ``gptr[o][c]`` to ``i+1`` and the
  input's accept pointer of the tier used to ``o+1``, modulo ``RADIX``.
* A multicast accept by input ``i`` of class ``c`` sets ``mptr[o][c]`` to
  ``i+1`` at every output ``o`` it accepted.
* The turn of the tier used at the input, and ``oturn[o][c]`` at every output
  that accepted, move to the cast that was not taken.

A grant that is not accepted, a hold, and every accept in later iterations
leave pointers and turns unchanged.

Progress bound
~~~~~~~~~~~~~~

A unicast VOQ ``(i, o, c)`` is granted by ``o`` in at least one of any ``B``
consecutive rounds whose snapshots all see the following:

* the VOQ's request is eligible, and ``i`` and ``o`` are enabled;
* ``roomn[o]``, reduced as the round sees it, is at least ``MAX_PKT_CELLS``,
  so every first cell at ``o`` is eligible and no hold candidate can win
  there;
* when ``c`` is not 0, no input has a class 0 request (a unicast VOQ or a
  packet on lane 0), and no request of another class than ``c`` reaches
  ``o`` (a unicast VOQ, or a lane 1 residue of a packet of another class).

Holds may stand at any output, multicast lanes may hold packets at any
input, and classes other than ``c`` may request other outputs. With
``R = RADIX``, and ``m`` equal to 1 when a multicast lane holds a packet in
any of the rounds and 0 otherwise,

``B = (R-1) * ((R-1 + m*R) * R/2 + 1) + m * R * (R+1) + 1``

``B`` is 22 without multicast and 66 with it at RADIX 4, 204 and 500 at
RADIX 8, and 127,072 and 260,256 at RADIX 64. The grant may come in any
iteration of the round.

The bound follows from the pointer and turn rules. The class conditions put
every grant that matters here in one tier, with class ``c`` ranked first at
``o``, and the room condition keeps a hold from taking ``o`` in grant step 1.
A hold that stands at ``o`` belongs to a packet whose first cell is then an
ordinary request, eligible once the hold is reserved.

In iteration 1, ``o`` grants the cast that ``oturn[o][c]`` names when both
casts request. We call the first unicast requester at or after
``gptr[o][c]`` the leader. A leader granted by ``o`` that does not accept it
takes either another unicast grant, from an output between its accept
pointer and ``o``, so that pointer moves closer to ``o``, or the multicast
grants of its lane, which turns its own cast turn to unicast. It therefore
declines ``o`` in at most ``R-1 + m*R`` such rounds. Its accept moves
``gptr[o][c]`` past the leader, closer to ``i``, and turns ``oturn[o][c]`` to
multicast. With ``i`` at distance ``d`` from ``gptr[o][c]``, the pointer
moves at most ``d`` times before ``i`` leads. A leader can only be displaced
by an input that becomes eligible nearer the pointer, so the stage before a
move that takes the pointer to distance ``k`` has at most ``k + 1`` leaders
and lasts at most ``(k + 1) * (R-1 + m*R) + 1`` rounds.

At the start and after each move, ``oturn[o][c]`` may name multicast. The
first input at or after ``mptr[o][c]`` with ``o`` in its residue is then
granted. It declines at most once, by taking unicast, which turns its cast
turn to multicast, and a nearer input can displace it, so within ``R + 1``
rounds a multicast accept turns ``oturn[o][c]`` back to unicast. Summing the
stages over ``k = R-2`` down to 0 and the ``R`` multicast phases gives the
``B - 1`` rounds in which ``i`` can go without a grant.

A VOQ of class 1 or up that shares ``o`` with requests of other classes of 1
and up has no bound here. The favored class follows whichever class ``o``
was last matched in, so a declined grant can move it away from ``c``.

Class weights
~~~~~~~~~~~~~

Each match of output ``o`` in a class ``c`` of 1 or more, in any iteration
and of either cast, updates the weighted round-robin state. Let ``w(c)`` be
the class weight register, with 0 read as 1.

* If ``c == fav[o]``, ``wcnt[o]`` decreases by 1.
* Otherwise ``fav[o]`` becomes ``c`` and ``wcnt[o]`` becomes ``w(c) - 1``.
* If ``wcnt[o]`` is now 0, ``fav[o]`` moves to the next class after ``c``
  (wrapping from ``NUM_CLASSES-1`` to 1) and ``wcnt[o]`` is loaded with its
  weight.

For example, with weights 3 and 1 for classes 1 and 2 and both saturating
one output, the output serves 1, 1, 1, 2, 1, 1, 1, 2. Class 0 matches do not
touch this state. With a single class the state is unused.

The class order of a round is taken at its snapshot, which does not see a
match made in the last iteration of the round before (the snapshot rule in
the architecture description). When an output is matched in an earlier
iteration, as in the example with ``ITERATIONS`` of 2 or more, the order
follows every match. With ``ITERATIONS`` 1 every match is in the last
iteration, so the favored class lags one round and gets one cell more per
turn. The example then serves 1, 1, 1, 1, 2 repeated, and with weights 2
and 1 it serves 1, 1, 1, 2 repeated instead of 1, 1, 2.

Only the favored class lags. Cast turns and pointers follow every
iteration 1 accept before the next grant step, at ``ITERATIONS`` 1 too.
With one iteration, unicast and multicast cells of one class that saturate
one output are therefore served strictly in turn (U M U M), and an input
with grants of both casts takes them in turn in the same way.

Credits, reservation and holds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A unicast first cell that is accepted reserves its whole packet:
``credit[o]`` falls by ``L``, unless the packet owned the reserved hold at
``o``, which is then released. Continuations use the reservation. Every cell
the output frees after sending returns one credit.

A hold is set by a winning hold candidate (unicast) or by a multicast
admission (see below). While it is unreserved it reduces the room of other
first cells as defined above. It is reserved as soon as ``credit[o]`` covers
its length with the margins of an admission, taking class 0 room and a
pending first cell into account. With ``P`` equal to ``MAX_PKT_CELLS`` while
``pend[o]`` is set and 0 otherwise, a class 0 hold (unicast class 0 or lane
0) needs ``credit[o] - P >= L`` and any other hold
``credit[o] - P - MAX_PKT_CELLS >= L``. ``pend[o]`` is the term of the
admission rule (see Multicast), read in the cycle of the decision. The
first-cell term is needed because the accepted first cell can be charged in
the same cycle as the reservation. Reserving lowers ``credit[o]`` by ``L``.

For example, with ``MAX_PKT_CELLS`` 24, ``credit[0]`` 35 and a pending class
0 first cell of 24 cells at output 0, a lane 0 hold of 22 cells at output 0
is not reserved (35 - 24 < 22). Once the first cell is charged the credit is
11 and the hold waits for 22 cells to be returned. A hold whose owner is flushed or
reinitialized is released and, if reserved, its credit returned.

When the block is idle, with every queue empty and nothing in flight,
``credit[o]`` equals ``EGR_CELLS`` at every output.

Multicast
~~~~~~~~~

A multicast packet is queued at its input per class. Lane 0 serves the class
0 queue. Lane 1 serves classes 1 and up. It takes its next packet in the
cycle after the packet before it is admitted, or retired at its admission,
from the next class after that packet's class that has a packet waiting
then. When none has, it takes the first packet queued after that, in the
same class order when several classes get one in one cycle. The lane keeps
the packet it took until its admission, whatever arrives meanwhile. After
reset and after a reinitialization of the input, the order starts at
class 1. For example, input ``i``'s lane 1 has an active class 1 packet, a
second class 1 packet admitted behind it and a third one waiting, while its
output is busy with class 0. Three class 2 and three class 3 packets then
arrive. The third class 1 packet was taken when the second was admitted, so
the lane serves classes 1 1 1 2 3 2 3 2 3.

Before its first cell is scheduled, the packet is admitted. Admission reads
the group's members from the table, keeps the enabled ones, and reserves the
packet's length at every member at once or not at all. At most one packet in
the block is admitted per cycle. At output ``o`` an admission of length ``A``
fits when

* ``A <= credit[o] - pend[o] - held_other[o]`` for lane 0, and
* ``A <= credit[o] - pend[o] - held_other[o] - MAX_PKT_CELLS`` for lane 1,

where ``pend[o]`` is ``MAX_PKT_CELLS`` while a unicast first cell that was
eligible at ``o`` in the current round may still be accepted there (see the
snapshot rule), else 0, and ``held_other[o]`` is the length of an unreserved
hold at ``o`` owned by someone else, counted for lane 0 only when that hold
belongs to class 0. If the admission owns the reserved hold at ``o``, ``o``
fits and the hold becomes the packet's reservation.

Of the unicast requests of one input at ``o``, only the best-ranked eligible
one can be granted in a round, so ``pend[o]`` counts a first cell only when
it is that request. A first cell ranked below a continuation or another first
cell of the same input and output does not count. Multicast requests are left
out of this comparison, so a first cell that is its input's best unicast
request at ``o`` counts even when a multicast request of that input ranks
above it. For example, input 11 with a class 1 continuation and an eligible
class 2 first cell for output 10, with class 1 ranked higher, does not by
itself set ``pend[10]``.

If every member fits, the packet is admitted: each member's credit falls by
``A`` (except where the admission's own reserved hold is used) and the
fanout is the member set. Otherwise, when no admission owns holds, this
admission sets holds at every member that does not fit and has no hold. At
most one admission in the block owns holds at a time, to avoid a cycle of
admissions each waiting for the other's outputs. The admission is retried
until it succeeds.

A packet whose member set is empty at admission is retired: its cells are
freed and counted in ``MC_RETIRED`` of its input. The next packet of a lane
may be admitted while the active one is still being sent.

Each cell of the active packet starts with its residue equal to the fanout.
Each accept removes the accepted outputs from the residue (fanout
splitting), and the cell is done when the residue is empty. The next cell
then starts, and after the last cell the lane's admitted next packet becomes
active. Each copy uses one cell at its output and returns one credit when
sent.

When an output ``P`` is flushed (see Port disable and enable), ``P`` leaves
the fanout of every admitted packet at every input, active or next, and the
residue of every current cell. A cell whose residue becomes empty is done,
and the lane moves on in the next round. A packet whose fanout becomes
empty is retired:
the cells it still holds are freed, it is counted once in ``MC_RETIRED`` of
its input, and none of its cells are counted in ``FLUSH_CELLS``. The other
outputs of a packet keep serving it during and after the flush.

The reservation ``A`` of an admitted packet at an output is returned when
that output can no longer use it:

* at a flush of output ``P``, at ``P`` for every packet of which ``P`` has
  received no cell;
* at a reinitialization of input ``i``, at every output that has received no
  cell of a packet of ``i``;
* an output that has received some but not all cells of such a packet
  returns the whole ``A`` when it purges the packet's source, or discards
  the packet at its own disable.

For example, a 10-cell packet admitted to outputs 2, 3 and 5 has sent 4
cells to output 2 and none to 3 and 5 when output 3 is disabled. Output 3
gets its 10 credits back at the flush, and outputs 2 and 5 keep serving the
packet. If its input is reinitialized instead, output 5 gets 10 credits back
from the reinitialization, and output 2 returns 10 when it purges the input.

The first two kinds of return are made by the pass before the cycle of the
flush or reinitialization, one input after another, so a round can see them
some cycles before that cycle. The reservation walk under Flush and
reinitialization in the architecture description gives the order.

Errors
------

The input data memory is protected by SECDED per 64 data bits, and the cell
link, cell header, packet link and multicast record memories per entry.
Errors are counted per memory word read. A two-beat data word with corrected
errors in several lanes counts once, and words of different memories read
by one input in the same cycle each count. For example, a data word and a
cell link word read together, both with a corrected error, add 2 to
ECC_CORR of the input. An input adds at most 7 to each counter in a cycle.

================================== ============================================
Event                              Action
================================== ============================================
single-bit error, any of them      corrected, ECC_CORR of the input counted,
                                   ECC_CORR_LOG written, IRQ_ECC_CORR
double-bit error, data             cell sent with ERR set, its packet dropped
                                   whole at the output (EGR_ERR_DROP of the
                                   output), ECC_UNCORR of the input counted,
                                   ECC_UNCORR_LOG written, IRQ_ECC_UNCORR,
                                   IRQ_EGR_ERR at the drop
double-bit error, cell header      cell sent with ERR set and its packet
                                   dropped whole at the output (EGR_ERR_DROP,
                                   IRQ_EGR_ERR) unless the reinitialization
                                   purges it first, and the input
                                   reinitialized, counted and logged as in
                                   the row below
double-bit error, link, packet     the input is reinitialized (below), its
link or multicast record           lost cells counted in FLUSH_CELLS,
                                   ECC_UNCORR counted and logged, IRQ_REINIT
================================== ============================================

A cell whose header word is uncorrectable takes every header field that the
input knows without the word from its own state: SRC (the input port), CLASS
and MC (the dequeue), FIRST (the queue or multicast lane) and, on a first
cell, LEN (the length the outputs reserved). BYTES, LAST and DEST stay as
read. The output ends a packet when it has received the LEN cells its first
cell gave and does not use LAST or DEST, so the broken cell stays in its own
packet, which is then dropped whole. Only the first data word of such a cell
is checked, because its byte count is not known. For example, a header whose
LAST flag breaks on the second cell of a 3-cell packet still leaves that
packet open at the output. Its third cell arrives if it was matched before
the input was masked, and the packet is dropped as ``EGR_ERR_DROP``.
Otherwise the purge at the reinitialization discards it.

From the cycle an input finds an uncorrectable word in a cell link, cell
header, packet link or length, or multicast record until its
reinitialization, it never uses that word or anything reached through it.
Every cell it still sends in the cell times in flight carries ERR and the
header fields it knows from its own state (as above), so the packet is
dropped whole at the output or purged by the reinitialization. Such a cell
may carry the data of another cell of the same input. No cell goes onto or
leaves the free list through a broken word in that time, and FLUSH_CELLS
leaves out the cells that were sent.

A multicast record is checked when its packet is offered for admission and
when the packet is admitted. An input with an uncorrectable word in any of
these memories offers no further admission until it is reinitialized.

Reinitialization of an input masks it from the next round and lets the cell
times in flight drain. Then, in one cycle, the input's unicast queues,
multicast queues and lanes and every packet it still holds are discarded,
its holds at every output are released, its partial packets are purged at
every output, and the reservations of its admitted multicast packets are
returned as given under Multicast. ``FLUSH_CELLS`` of the input counts every
cell in use at that moment: all queued cells, unicast and multicast, and the
cells already allocated to a packet being received. After an error, with
the port still enabled, a packet still arriving is consumed up to its
``tlast`` without allocating cells. It is not counted as a drop, and its
cells are not returned a second time. No cell is ever handed out twice. The
input takes traffic again afterwards.

Port disable and enable
-----------------------

A port is disabled by clearing its ``PORT_EN`` bit and applying. The disable
takes effect at the apply, and from the next round the port takes part
neither as input nor as output. Its ingress drops the packet in progress
(``DROP_DISABLED``, an ordinary abort whose cells are returned at once) and
every later packet, without lowering ``tready``. Packets to the port from
other inputs are dropped as ``DROP_DEST``.

After the cell times in flight have drained, the port is flushed in one
pass. In one cycle:

* the port's input is reinitialized as described under Errors;
* every input discards the cells of its unicast queues to the port, in every
  class and including the unsent cells of a partly sent head packet, and
  counts them in its ``FLUSH_CELLS``;
* the port leaves every multicast fanout and residue (see Multicast);
* every output purges the port as a source;
* holds owned by the port as input, and any hold at the port as output, are
  released, and reserved credit is returned with them;
* the port's egress discards every stored packet except one whose first
  beat is already on ``m_axis_tvalid``, which it finishes, and counts them
  in ``EGR_DISCARD``.

The port's own output also purges the partial packets of every source, once
the cells in flight to it have drained, and counts them in ``EGR_DISCARD``.
It takes the sources one after another, two cycles for each and four more
for each partial packet it holds.

A packet is on the egress stream from the cycle ``tvalid`` rises with its
first beat, taken or not. The stream rules hold at a disable too: ``tvalid``
never falls before its beat is taken, so a packet presented to a stalled
sink is finished once the sink takes it, and no packet starts on a disabled
output after the disable takes effect. A packet first shown in the apply
cycle is finished, and none starts from the next cycle. Packets discarded
at a disable stay discarded when the port is enabled again.

The purge of the port as a source, which every output starts in that
cycle, takes some cycles at each output (see Passes below). The pass is not
over until each output that can receive from the port again has finished
it. That is every output except a disabled one whose own ``FLUSH_DONE`` is
still to come. Such an output is
not enabled again before its flush is over (below), which waits for every
purge it was given, so it gets no new packet before its purge is over either. The
port's input takes part in no round until its pass is over. A packet that
the port sends after it is enabled again, or that a reinitialized input
sends after its pass, therefore never meets a purge of its own source at
any output, even when the port is enabled at the first round boundary
after its flush is over.

``FLUSH_DONE`` of the port and ``IRQ_FLUSH_DONE`` are set when both the
pass and the purge of the port's own output are over. Setting ``PORT_EN``
again and applying brings the port back from the next round.

A port's flush is running from the apply that disables it until the cycle
in which the block sets its ``FLUSH_DONE`` bit for that flush, the first
cycle in which the bit reads 1 because of it. This holds whatever software
did with the bit: a bit left at 1 from an earlier flush, or cleared by a
write in the cycle the block sets it, does not change when the flush is
over. An apply that enables the port while its flush is running does not
enable it at once. The block holds the enable, and the port stays disabled,
with its bit of ``PORT_EN_ACTIVE`` reading 0, until the first round boundary
(apply cycle) at or after the cycle in which the flush is over. There the
enable takes effect as if applied in that cycle: the port takes part from
the next round, and the multicast group vector is rebuilt as after any
apply that changes an enable. Other fields of the holding apply, and the
enables of other ports, take effect at that apply as usual. An apply that
disables the port again while the enable is held cancels the hold: the port
stays disabled, the running flush goes on, no second flush starts, and
``FLUSH_DONE`` is set once, when the running flush ends. When such an apply
falls at the boundary that would have released the enable, the apply's
value wins and the port stays disabled.

For example, at ``CELL_BEATS`` 8 port 3 is disabled at an apply in cycle
100, so the round boundaries fall at 108, 116 and so on. ``PORT_EN`` bit 3
is written back to 1 and applied at 108, and the block sets ``FLUSH_DONE``
bit 3 in cycle 290. Port 3 stays disabled at the boundaries from 108 to 284
and is enabled at 292, and it takes part from the round that starts there.
Software need not wait for ``FLUSH_DONE`` before it writes the enable, but
the port is enabled only once ``PORT_EN_ACTIVE`` says so.

Passes
~~~~~~

The block runs one pass at a time, for a disable or a reinitialization. A
port waits for a pass from the second cycle after the apply that disabled
it, or from the cycle after its input raised a reinitialization request,
until its pass starts. A port waiting for both gets one pass, which does
both. A request that the input raises before the action cycle of its own
pass (below), or in that cycle, is served by that pass. Only a request
raised after it makes the port wait again.

A pass starts only in a snapshot cycle (the cycle of an apply, phase ``S``
of the cell time, see the architecture description) in which no pass runs.
It takes, among the ports waiting in that cycle, the first one in order of
port number after the port of the previous pass, wrapping from
``RADIX - 1`` to 0. The first pass after reset looks from port 0. Ports
waiting in the same snapshot cycle are therefore served in round-robin
order. A request raised in a snapshot cycle is not seen by a pass starting
in that cycle and waits for the following pass, whatever its number. For
example, with ports 5 and 2 disabled at the same apply and port 3 served
last, port 5 is served first and port 2 in the next pass.

Call the cycle of the pass in which the input is reinitialized and the
purges start its action cycle. It is the cycle after the first snapshot
cycle that comes ``2 * CELL_BEATS + RADIX + 14`` or more cycles after the
start of the pass. An output whose purge of the port starts with ``N``
partial packets of the port finishes it at most ``4 + 7 * N`` cycles after
the action cycle, whatever cells the output receives, frees or drops in that
time: a purge never waits for a packet dropped for ``ERR`` or under a first
cell (see Purges and error drops at an output). ``N`` is at most
``2 * NUM_CLASSES``, one packet per class and cast. The pass is over in the
first cycle in which every output that it waits for has finished, and the
next pass can start at the first snapshot cycle after that one, never in
it. A reinitialized input is matched again from the round of that same
snapshot.

Let ``M`` be the largest ``N`` over the outputs that a pass waits for.
Under any traffic, at most ``PASS = 4 * CELL_BEATS + RADIX + 19 + 7 * M``
cycles lie between the start of a pass and the start of the next
one. At the defaults that is 115 cycles with ``M`` 0 and 171 with ``M`` at
its largest of 8. The purges at the outputs that a pass waits for delay the
next pass, and the purge of a disabled port's own output does not.

Let ``k`` count the passes that end after the apply that disabled the port
and before its ``FLUSH_DONE``, its own included, and ``N`` the partial
packets its output holds when its own purge starts. Each of them holds at
least one cell, so ``N`` is at most ``EGR_CELLS``. With
``EGR = 6 * CELL_BEATS + 2 * (RADIX + k) + 4 * N + 15``, ``FLUSH_DONE`` of
the port is set at most the larger of ``7 + k * PASS`` and ``EGR`` cycles
after the apply, where ``PASS`` takes the largest ``M`` of those passes.

At the defaults, a port disabled on an otherwise quiet block with no partial
packet anywhere is done within 193 cycles of its apply, and the output is
the longer part. With a second port disabled one round later and still no
partial packet, the second is done within 237 cycles of its own apply
(``k`` is 2), and there the passes are the longer part. At RADIX 16 a
single port is done within 97 cycles with no partial packet, and within
130 when other outputs hold 8 partial packets of it, where the pass is the
longer part.

A disabled output counts in ``EGR_DISCARD`` every packet it loses from the
disable to its own flush, including a partial packet purged earlier because
its source was disabled or reinitialized. An enabled output does not count the
partial packets it purges for a source. For example, with ports 9 and 2
disabled one round apart, a packet from input 9 that has sent 36 of its 42
cells to output 2 is purged at the pass of port 9. It counts once in
``EGR_DISCARD`` of output 2 and is not counted again at the pass of port 2.

Registers
---------

Registers are 32 bits at byte addresses on ``paddr``. An access to an
address not in the map or not aligned to a word completes with ``pslverr``
set, reads zero and writes nothing. A write to a read-only register, and an
access to the counters of a port at or above ``RADIX``, also complete with
``pslverr``. ``pstrb`` selects the bytes written. ``pready`` is held low for
wait states: two for a read of a counter of a port below ``RADIX`` and one
for every other access, refused ones included, and never more than 4.
Fields not listed read as zero.

======== ================== ====== ===================================================
Offset   Name               Access Fields
======== ================== ====== ===================================================
0x0000   ID                 RO     0x58420100: [31:16] 0x5842 ("XB"), [15:8] major
                                   release 1, [7:0] minor release 0
0x0004   CONFIG0            RO     [7:0] RADIX, [11:8] NUM_CLASSES, [15:12] ITERATIONS,
                                   [20:16] CELL_BEATS, [29:24] DATA_W/8
0x0008   CONFIG1            RO     [9:0] ING_CELLS, [25:16] EGR_CELLS
0x000C   CONFIG2            RO     [15:0] MAX_PKT_BYTES, [24:16] MAX_PKT_CELLS
0x0010   CTRL               RW     [0] APPLY, write 1 to apply the shadow registers
0x0014   STATUS             RO     [0] APPLY_PENDING, [1] GRP_BUSY
0x0020   IRQ_RAW            W1C    interrupt events, sticky
0x0024   IRQ_ENABLE         RW     interrupt enables, reset 0
0x0028   IRQ_STATUS         RO     IRQ_RAW and IRQ_ENABLE
0x0030   GRP_INDEX          RW     [7:0] group table entry
0x0034   GRP_CTRL           RW     [0] WRITE, [1] READ, [31] BUSY (RO)
0x0040   GRP_DATA0..3       RW     member bits, port ``32*k+b`` at word k bit b, reset 0
0x0080   PORT_EN0..3        RW     shadow port enables, port ``32*k+b``, reset 1
0x0090   PORT_EN_ACTIVE0..3 RO     port enables in use; an enable held for a
                                   running flush reads 0 (Port disable and enable)
0x00A0   FLUSH_DONE0..3     W1C    port flush done, port ``32*k+b``
0x00C0   WEIGHT0..7         RW     [7:0] shadow weight of class k, reset 1
0x00E0   THRESH0..7         RW     [9:0] shadow threshold of class k, reset ING_CELLS
0x0100   ECC_CORR_LOG       RO/W1C [31] VALID (W1C), [26:24] MEM, [22:16] PORT,
                                   [10:0] ADDR
0x0104   ECC_UNCORR_LOG     RO/W1C same layout
0x0108   DROP_LOG           RO/W1C [31] VALID (W1C), [22:16] PORT, [3:0] REASON
0x1000   STATS              RO     per-port counters, below
======== ================== ====== ===================================================

Words of ``PORT_EN``, ``PORT_EN_ACTIVE``, ``FLUSH_DONE`` and ``GRP_DATA``
beyond ``RADIX`` ports exist and read zero. ``WEIGHT`` and ``THRESH`` words
of classes at or above ``NUM_CLASSES`` exist, read zero and ignore writes.
Bits of ports at or above ``RADIX`` read zero and ignore writes.

Shadow registers and apply
~~~~~~~~~~~~~~~~~~~~~~~~~~

``PORT_EN``, ``WEIGHT`` and ``THRESH`` are written to shadow copies. Writing
1 to ``CTRL.APPLY`` sets ``STATUS.APPLY_PENDING``. At the next round boundary
every shadow register is copied to the active configuration at once and
``APPLY_PENDING`` clears. Software should wait for ``APPLY_PENDING`` to clear
before writing the shadows again. A write is done at the end of its first
access cycle (the first with ``penable`` high). A shadow write whose first
access cycle is the apply cycle is not taken by that apply, because the apply
copies the value the shadow held before the write. The new value waits in the
shadow for the next apply. A ``CTRL.APPLY`` write in the apply cycle leaves
``APPLY_PENDING`` set, so it is taken at the following round boundary. Reads
of the shadow registers return the shadow value. ``CTRL`` reads as 0. A
``THRESH`` value above ``ING_CELLS`` reads back as written and acts as
``ING_CELLS``. ``CONFIG2`` holds the low 16 bits of
``MAX_PKT_BYTES``.

Multicast group table
~~~~~~~~~~~~~~~~~~~~~

The table has 256 entries of ``RADIX`` member bits, all empty after reset.
To write entry ``g``, software writes ``GRP_INDEX`` and the ``GRP_DATA``
words and then writes 1 to ``GRP_CTRL.WRITE``. Let ``w`` be the first access
cycle of that write. The entry is written at the end of the first round
boundary (apply cycle) after ``w``, except when that boundary is cycle
``w+1``, where it can be deferred to the boundary after it. A write
therefore takes effect at most ``CELL_BEATS + 1`` cycles after ``w``, under
any traffic and while the live-group vector below is rebuilt, because the
write takes the table ahead of the rebuild and of software reads. ``BUSY``
reads 1 from cycle ``w+1`` through the cycle in which the entry is written.
An admission whose table read comes before that cycle uses the old entry.
No admission reads the table in that cycle, and every later one uses the new
entry.

To read an entry, software writes ``GRP_INDEX`` and then ``GRP_CTRL.READ``,
waits for ``BUSY`` to clear and reads ``GRP_DATA``. A write to
``GRP_INDEX``, ``GRP_DATA`` or ``GRP_CTRL`` while ``BUSY`` is set completes
with ``pslverr`` and is ignored. A ``GRP_CTRL`` write with both bits set
performs the write only. Bits 0 and 1 read as the pending write and read.

The ingress checks a multicast packet against a vector of groups that have
an enabled member. A table write updates its own group at once, for every
beat taken after the cycle in which the entry is written, as the enables do
at an apply. After an
apply that changes port enables, a held enable's release included, the
vector is rebuilt in the background, one
entry per free cycle of the table's read port, which takes at most 256 cell
times and 257 cycles on a quiet block. While it is rebuilt, a packet to a
group whose only enabled member was just enabled can be dropped as
``DROP_DEST``, and a packet to a group whose last member was just disabled is
accepted and retired (``MC_RETIRED``).

Interrupts
~~~~~~~~~~

``irq`` is high while ``IRQ_STATUS`` is not zero. An event sets its
``IRQ_RAW`` bit. Writing 1 clears a bit, but an event in the same cycle
keeps it set.

=== ============== ==========================================================
Bit Name           Event
=== ============== ==========================================================
0   ECC_CORR       a single-bit error was corrected
1   ECC_UNCORR     a double-bit data error was found
2   REINIT         an input was reinitialized after a memory error
3   DROP           an ingress packet was dropped
4   FLUSH_DONE     a port disable completed
5   EGR_ERR        an output dropped a packet with an uncorrectable error, or a
                   cell or packet that fit no packet
=== ============== ==========================================================

``REINIT`` is set when the input is reinitialized, not when the error is
found. The reinitialization of a disabled port's own input does not set it.

Logs
~~~~

``ECC_CORR_LOG``, ``ECC_UNCORR_LOG`` and ``DROP_LOG`` keep the most recent
event of their kind and set ``VALID``. When several ports report in one
cycle, the lowest port is logged. A new event overwrites the log even when
``VALID`` is set, and an event in the cycle software clears ``VALID`` wins.
``MEM`` is 0 for data, 1 for cell links, 2 for cell headers, 3 for packet
links and 4 for multicast records. ``ADDR`` is the word or entry address in
that memory, the first cell of the packet for a multicast record. When one
input reports errors of one kind in several memories in a cycle, the log
names the first of them in this order. ``REASON`` is the counter index of the
drop, 2 to 9.

Statistics
~~~~~~~~~~

Port ``p`` has 16 counters at ``0x1000 + 0x40*p + 4*k``. Counters are 32
bits, wrap, are read-only and reset to zero. A read in the cycle an event
counts returns the value before it. Events reach the counters, logs and
``IRQ_RAW`` one cycle after they happen, so a counter read leaves out events
of its setup and first access cycles. An ingress packet's acceptance or drop
happens two cycles after the beat that decides it is taken. ``FLUSH_CELLS``, ``ECC_CORR`` and
``ECC_UNCORR`` add the count reported with each event, reports in
consecutive cycles included, and every other counter adds one.

== ================== =========================================================
k  Name               Counts
== ================== =========================================================
0  RX_PKTS            packets accepted at this input
1  TX_PKTS            packets sent whole on this output
2  DROP_RUNT          ingress drops by reason, see Drops
3  DROP_GIANT
4  DROP_KEEP
5  DROP_DEST
6  DROP_CLASS
7  DROP_THRESH
8  DROP_NOBUF
9  DROP_DISABLED
10 FLUSH_CELLS        cells of this input discarded by flush or reinitialization
11 EGR_ERR_DROP       packets this output dropped for an uncorrectable error,
                      and its cells and packets that fit no packet (see
                      Egress stream)
12 ECC_CORR           corrected errors in this input's memories
13 ECC_UNCORR         uncorrectable errors in this input's memories
14 MC_RETIRED         multicast packets of this input retired with no member
15 EGR_DISCARD        packets this output discarded at a port disable
== ================== =========================================================

Concurrent events
-----------------

Where two events meet on one resource in one cycle the outcome is:

* Credit return, reservation, hold reservation and admission at one output:
  all apply. No order is visible because each round sees the sum.
* Several outputs' requests for admission: one admission per cycle,
  round-robin over the input lanes. The order between lanes is otherwise
  free.
* A statistics event and a read of its counter: the read returns the old
  value.
* A log event and a write that clears the log: the event wins.
* An interrupt event and a write that clears its bit: the bit stays set.
* A group table write and an admission's table read: they never fall in
  one cycle (see Multicast group table).
* An apply that enables a port and that port's running flush: the enable
  is held until the first round boundary at or after the cycle in which the
  flush is over (see Port disable and enable).
* A purge and a packet dropped for ``ERR`` at one output: the purge takes
  the free list first, and the dropped packet's cells and credit are
  returned after it (see Purges and error drops at an output).
* An apply and a port's packet in progress: a packet whose first beat was
  taken before the apply keeps the enables checked then, and is checked
  again at its last beat.
