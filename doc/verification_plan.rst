Sullana-XBAR verification plan
==============================

We check the whole subsystem in one module-based testbench, ``tb_top``,
against a reference model built from the interface specification and the
architecture description alone. The model has two halves. The packet scoreboard
(dv/model/sxb_ref_scoreboard.sv) watches every AXI4-Stream port and decides
which packets must arrive where. The cell-time matcher
(dv/model/sxb_ref_matcher.sv) follows the scheduler boundary inside the top
and recomputes every matching. Unit testbenches and the bound checkers in
dv/checkers/ cover the units on their own and are described with them.

Testbench
---------

``tb_top`` instantiates ``sxb_top`` with the parameters given as overrides,
one AXI4-Stream source and one sink per port, an APB4 master, the scoreboard
and the matcher. The test is chosen with ``+test=NAME`` and the seed with
``+seed=N``. Every test ends with the same checks, then prints ``TEST
PASSED`` or ``TEST FAILED``:

* the scoreboard has no open packet and no packet left undelivered;
* at idle, ``seq_col_room0`` of every enabled output equals ``EGR_CELLS``
  and no hold is left, and the matcher's own credits agree;
* all 16 statistics counters read over APB equal the scoreboard's counts
  (every port up to RADIX 16, else the first and last four ports). Two
  counts are ranges: ``EGR_DISCARD`` (see Flush and reinitialization) and
  the ECC counters of an input with injected errors, whose range the test
  sets from what it injected;
* the sinks saw no AXI4-Stream rule broken, and every APB access finished
  within 4 wait states.

Throughout every test, ``s_axis_tready`` must not stay low for two cycles
in a row (from the fifth cycle after reset), and a cycle watchdog ends any
test that hangs, as a failure.

========================= ===================================================
Component                 Job
========================= ===================================================
sxb_axis_source           sends queued packet descriptors, data from a hash
                          of the packet number, optional TKEEP faults and
                          idle gaps, junk on TDEST and TUSER after beat 0
sxb_axis_sink             random TREADY per port, checks that a beat holds
                          until taken and that a packet has no gaps
sxb_apb_master            read and write tasks with PSLVERR returned
sxb_ref_scoreboard        expected deliveries, drop reasons and counts
sxb_ref_matcher           expected matching per cell time
========================= ===================================================

Scoreboard
----------

The scoreboard takes each packet from the ingress bus as it is sent and
keeps a 64-bit signature of its bytes (bytes outside TKEEP are masked). It
computes the drop reason from the Drops table in table order: the input's
enable, the destination, the class, TKEEP and the byte count on every beat,
and the destination and runt check on the last beat. A packet that passes is
expected once at its unicast output, or once at every enabled member of its
group, and it must leave with the same length and signature, with
``TDEST`` equal to its input and ``TUSER`` equal to its multicast flag and
class. Expected packets are queued per input, output, class and cast, so a
loss, a duplicate or a reordering within that flow is reported as such.

The scoreboard also follows the matching presented at the scheduler
boundary (``seq_deq_*`` and ``seq_xb_*``, which the matcher checks every
cell time), so it knows how many cells of each packet have crossed to each
output. A packet may leave only after all its cells have crossed.

Drops for threshold and buffer space depend on the input buffer's
occupancy, which the model keeps as a lower and an upper bound per input and
per class. A cell counts in both from its first beat. It leaves the lower
bound when its dequeue is presented and the upper bound two cell times
later, when its read has surely ended. Multicast cells count only in the
upper bound, until the last copy has left. A new cell is refused for
certain when the lower bound is past the limit, and accepted for certain
when the upper bound is within it. Only in between does the model take the
outcome from the ingress outcome wires (``ing_rx_pkt``, ``ing_drop``,
``ing_drop_rsn``) and check that the reason is one the rules allow. A
threshold drop is also certain when a packet has more cells than its class
threshold. Expected counter values use the model's reason where it is
certain and the observed one otherwise.

The ingress reports every packet once and in arrival order, so each report
belongs to the oldest packet at that input that has no report yet. This
holds for packets that arrive back to back as well, because no search is
needed. A report for a packet that did not arrive, or a packet left without
a report, fails the test.

The active port enables are taken from ``csr_port_en``, whose changes the
matcher ties to ``seq_cfg_apply``. A packet arriving at an input when it is
disabled is dropped as ``DROP_DISABLED``. The specification does not say
in which cycle the ingress takes a new enable, so a packet that begins, or
ends, within 2 cycles of a change of its input's enable may be dropped as
``DROP_DISABLED`` or handled under the other enable. For 256 cell times and 257 cycles
after an apply that changes enables, a multicast packet to a group with a
member whose enable changed may be judged on the old group vector, so it
may be dropped as ``DROP_DEST`` or accepted. An accepted one with no
enabled member is expected in ``MC_RETIRED``.

A reset forgets every packet and returns the model's configuration to its
reset values.

Flush and reinitialization
~~~~~~~~~~~~~~~~~~~~~~~~~~

The scoreboard and the matcher both act on ``seq_flush_valid`` with
``seq_flush_port`` and on ``seq_reinit``, in the cycle they are shown. When
both come in one cycle the reinitialization is taken first.

At a flush of output P, every expected copy for P is given up except the
packet whose first beat is already on P's port (``TVALID`` high or a beat
taken) and the copies of multicast packets not yet admitted. Those keep P
until their admission, which takes the members enabled then. For each
given-up unicast packet from input i, the cells that have not crossed are
added to the expected ``FLUSH_CELLS`` of i. For example, a
72-cell jumbo from input 1 with 24 cells across when output 6 is flushed
adds 48 to input 1. A given-up multicast copy takes P out of the packet's
fanout. When the fanout becomes empty and the copy for P had not fully
crossed, the packet is expected once in ``MC_RETIRED`` of its input. A
given-up packet whose cells had all crossed must be counted in
``EGR_DISCARD`` of P, and one with only some of its cells across may be.

The scoreboard follows every admission (``seq_adm_*``) in every test. The
admitted packet is the oldest accepted multicast packet of its input and
class, and its fanout must be the group's members (old or new around a
table write) masked with the port enables of one of the last 4 cycles. The
expected copies then move to that set. For example, a packet to outputs 5
and 6 that was accepted before output 5 was disabled and is admitted after
it was enabled again is still expected at both.

At a reinitialization of input i, every expected copy from i whose cells
have not all crossed is lost. A test that breaks a header word marks the
packet of that cell in the scoreboard. Such a packet must never be
delivered. If all its cells have crossed when the input is reinitialized, it
is expected once in ``EGR_ERR_DROP`` of its output, because the output ends
the packet by its reserved length and drops it whole for the cell with
``ERR``. Otherwise it is lost like the other copies. The cells in use are added to the expected
``FLUSH_CELLS`` of i: the uncrossed cells of unicast packets, for each
multicast packet its cells less those that every remaining member has, and
the cells given to a packet still arriving, where a cell whose first beat
came in the last 3 cycles may not be allocated yet and so may be left out.
That packet is then consumed without a report and without a drop count.
Between ``voq_reinit_req`` and the reinitialization the buffer hands out
only cells never used, so a cell asked for in that time is not proven by
the bounds, and a drop for buffer space is allowed.

The same window is the drain of the input, and the specification (Errors)
says what leaves it then: every cell it sends carries ``ERR``, it follows no
link, and it offers no admission. We check what this guarantees at the
ports, for unicast and multicast alike. The scoreboard attributes each
presented cell to a copy, the packet whose turn it is in that flow. A copy
that gets a cell presented in or after the cycle of ``voq_reinit_req`` must
never be delivered, and if all its cells have crossed at the
reinitialization it is expected in ``EGR_ERR_DROP`` of its output. A cell
presented up to ``CELL_BEATS + 5`` cycles before the request may still be
leaving the buffer when the error is found (its last beat leaves
``CELL_BEATS + 3`` cycles after it is presented, and the request follows the
error by up to two cycles), so a whole copy that got such a cell may be
delivered or dropped. It is then allowed in the range of ``EGR_ERR_DROP``,
and when a later packet of its flow leaves first it counts as dropped. An
admission of the input more than 4 cycles after its request is an error,
because the sequencer may have sampled the request just before. Copies
whose cells all crossed before that are delivered in order as usual, and
the copies that were lost must not leave afterwards.

What cannot be checked inside the window is the order of the cells
themselves. A queue or lane that follows no link sends its held cell again
in every cell time still matched, so a cell in the drain may carry the data
of another cell of the input, and the egress drops it anyway. For example,
a multicast lane that reads the second cell of a 3-cell packet and finds
its link broken sends that cell again in the next cell time matched. The
scoreboard counts it as the third cell, the output completes the packet
with ``ERR`` and drops it, and neither the model nor the specification says
which data it held.

The matcher empties the unicast queues of column P at every input at a
flush and counts the cells it held (``flush_cells``), which must equal the
scoreboard's count for each input at the end of the test. It takes P out of
every lane's fanout and residue, finishes a cell whose residue becomes
empty, retires a packet whose fanout becomes empty and releases the hold at
P. At a reinitialization of input i it empties i's queues and lanes and
releases the holds i owns. A reserved hold's credit comes back at the
strobe. The reservation of an admitted multicast packet at an output that
none of its cells reached comes back earlier, in the reservation walk of the
pass. When ``seq_walk_row`` selects row ``w``, the matcher adds, two cycles
later, what it owes at the disabled output for that row and, when ``w`` is
the reinitialized input, at every output, all taken from its own lane state.
It keeps, per port, the cycles from which the port waits for a disable pass
(two cycles after the snapshot of the apply) and for a reinitialization pass
(the cycle after ``voq_reinit_req``). A pass starts only at a snapshot in
which none runs and serves the first waiting port after the last one served,
in port order. The matcher does not predict when a pass ends. Row 0 of a
pass's walk comes ``2 * CELL_BEATS + 14`` cycles after its start (the DRAIN
state and one cycle), so the matcher picks the port there from the waits of
the start cycle, and fails when the strobes name another. A request of the
served port raised up to and including its strobe is taken by that pass,
and one raised later makes the port wait again. A packet admitted after its
row was walked is returned at the strobe. Other reservations come back from
the egress purge on ``egr_cred_*``.

The input is masked from every round from the cycle after its
``voq_reinit_req`` until the strobe. After the strobe the row stays masked
until the first cycle in which no output raises ``egr_flush_busy``, leaving
out the outputs whose own flush is open. An output's own flush is open from
the second cycle after the apply that disabled it until the cycle before its
``seq_flush_done``. The row takes part again from the next snapshot. A
request raised after the strobe keeps the row masked for its own pass.

Tests
-----

The suite is dv/tests/suite_top.txt. Runs at RADIX 64 are kept short,
because a RADIX 64 build takes minutes to elaborate and simulates slowly.

============================== ========================================================
Test                           What it checks
============================== ========================================================
top_random_r4 .. r64           mixed sizes from 64 bytes to MAX_PKT_BYTES, all classes,
                               random destinations, random TREADY between 30% and
                               100% per sink, 5% malformed packets (runt, giant, TKEEP,
                               destination out of range, class out of range)
top_drops_r8                   every ingress drop reason one packet at a time: runt,
                               giant, TKEEP on first, middle and last beats,
                               destination out of range, empty group, class, threshold,
                               disabled input, disabled destination, and no buffer
                               behind a stalled output
top_occupancy_b2b_r8           back-to-back packets of whole cells behind a stalled
                               output until a class threshold and then the buffer run
                               out: every drop decided by the model alone
top_multicast_r8               one packet to each of six groups on an idle fabric
                               (single member, all ports, halves, empty group), then
                               40% multicast mixed with unicast under backpressure
top_port_disable_r8            disable at idle, FLUSH_DONE, traffic from and to the
                               disabled port dropped, enable again
top_port_disable_load_r8,      a port disabled under random mixed traffic (every
top_port_disable_load_r16      class, 20% multicast to three groups with the port,
                               64 to MAX_PKT_BYTES bytes, random TREADY) with cells
                               queued for it at every input, FLUSH_DONE and
                               IRQ_FLUSH_DONE within the poll limit, then enabled
                               again and carrying traffic both ways
top_port_disable_stalled_r8,   the same with the disabled port's sink stalled until
top_port_disable_stalled_r16   the flush is done, and no new multicast while the
                               sink stalls before the disable
top_port_disable_two_r8,       the same with a second port disabled one round later
top_port_disable_two_r16
top_flush_reenable_r8,         the port's output holds 16 to 25 partial packets of
top_flush_reenable_r16         the other inputs at the disable, and the port is
                               enabled through the APB in the cycle the interrupt
                               is seen, with packets for it waiting at every other
                               input from the enable on. Four rounds, each checking
                               that the output sends exactly the packets sent to it
                               after the enable, whole
top_flush_reenable_poll_r8,    the same, enabled as soon as a read of
top_flush_reenable_poll_r16    ``FLUSH_DONE`` returns the bit
top_dw64, top_dw256            DATA_W 64 and 256
top_cb4_it1,                   CELL_BEATS 4 with one and two iterations
top_cb4_it2
top_cb16_it1,                  CELL_BEATS 16 with one and eight iterations
top_cb16_it8
top_nc1, top_nc8               one and eight classes
top_layout                     the layout build (RADIX 8, ING_CELLS 64, EGR_CELLS 128,
                               MAX_PKT_BYTES 8192)
top_small                      RADIX 4 with the smallest buffers (16 and 32 cells)
top_reset_mid_r8               reset in mid-traffic, then a beat and an APB read in
                               the first cycle after reset, then traffic again
top_rand_init_r8               random traffic from a random two-state start of the top
top_latency                    zero-load latency of a 64-byte packet at the defaults
top_throughput_r16             uniform Bernoulli traffic at 90% load
top_fairness_r4 .. r64         every input saturating one output
top_jumbo_hold_r8              a 72-cell packet among single cells at a half-rate sink
top_b2b_flow_r8                one flow of back-to-back single-cell packets
top_b2b_64_r8                  back-to-back 64-byte packets at one input
top_disable_jumbo_r8           output disabled while a jumbo to it is a third across
                               and its sink is stalled, with packets of other inputs
                               stored there, then idle credits after enabling again
top_disable_arriving_r8        a jumbo to the port and one from it are arriving at
                               the disable: ``DROP_DEST`` at the last beat and
                               ``DROP_DISABLED``
top_disable_mc_member_r4,      the port is a member of the active multicast packet's
top_disable_mc_member_r8       group and of three queued packets of that group. A
                               witness member that stays enabled (the last port, or
                               port 1 at RADIX 4) has part of the active packet when
                               the port is disabled and must receive the rest
top_disable_mc_only_r8         the port is the only member of a group with packets
                               in four streams: two class 0 jumbos part way across,
                               two class 2 packets admitted on lane 1 with no cell
                               sent, a packet admitted behind each jumbo, and three
                               more per stream waiting, each followed by a packet of
                               a live group, with unicast queued for the port. Five
                               retirements per stream, then more packets of the
                               group sent after the flush, which the ingress still
                               accepts while it rebuilds its group vector (group
                               250 is reached late) and which are retired at
                               admission. MC_RETIRED and FLUSH_CELLS equal to the
                               model's. The streams take inputs 1 to 4 and the
                               port is ``RADIX - 3``. At RADIX 4 the port is 3 and
                               the streams take inputs 1, 2, 0 and 1, so input 1
                               has a jumbo on lane 0 and a class 2 packet on lane 1
top_regs_r8                    register map, reset values, shadow and apply, PSLVERR,
                               strobes, group table, interrupt and drop log
top_ecc_single_r8,             one or two flipped bits in every word of one input's
top_ecc_double_r8              data memory while 64 cells wait behind a stalled
                               output: data intact, or the hit packets dropped at
                               the output with EGR_ERR_DROP equal to the packets
                               lost, ECC_CORR or ECC_UNCORR equal to the words read
                               after the flips, plus the log and the interrupt
top_ecc_*_double_r8            two flipped bits in one entry of the cell-link,
                               header, packet-link or multicast-record memory,
                               belonging to a packet that waits at the input (see
                               Error injection): exactly one reinitialization,
                               ECC_UNCORR of 1, the log naming the memory and the
                               entry, IRQ_RAW equal to REINIT alone (and EGR_ERR
                               when the packet of a broken header is dropped at
                               its output), FLUSH_CELLS
                               equal to the model's cells in use, every packet of
                               the other inputs delivered once, then traffic from
                               and to the input
top_ecc_*_single_r8            one flipped bit in the same entry: no
                               reinitialization, nothing lost, ECC_CORR equal to
                               the reads of the entry, the log naming the entry and
                               IRQ_RAW equal to ECC_CORR alone
top_ecc_two_r8                 single-bit errors in every word of four memories of
                               one input: some cycle reports two or more, and
                               ECC_CORR equals the sum of the buffer's counts
============================== ========================================================

Further top-level cases are in dv/tests/suite_top_cases.txt, with their
code in dv/tb/tb_top_cases.svh. They use the same testbench, scoreboard and
matcher, and end with the same checks.

========================= ====================================================
Test                      What it checks
========================= ====================================================
top_mc_load_r8, _r16      40% multicast to eight random groups (one of them
                          every port) mixed with unicast, every class, each
                          source two packets ahead with 8 to 12 idle cycles
                          between packets, TREADY between 50% and 100%; at
                          least one admission per class and at least one hold
                          set by an admission and reserved
top_mc_split_r8           a multicast stream to outputs 1 to 4 against one
                          unicast VOQ of the same class at each of them, with
                          the cast turns of outputs 1 and 2 offset, so that
                          every cell splits over two cell times
top_mc_preempt_r8         a class 1 multicast cell whose residue is blocked by
                          class 0 unicast, then a class 0 multicast packet
                          from the same input, which must leave within 40 cell
                          times while the class 1 copy still waits
top_group_rewrite_r8,     group entries rewritten every 20 to 60 cell times
top_group_rewrite_r16     under 70% multicast traffic
top_occupancy_edges_r8    DROP_THRESH and DROP_NOBUF at exactly their limits
top_room_edge_r8          a unicast first cell that needs exactly the room
                          left, and one that needs one cell more, in class 0
                          and class 1
top_jumbo_stall_r8        a jumbo whose sink stalls after its first cell
                          arrived, while single cells use up the credit
top_b2b_flow_*            the single flow of ``top_b2b_flow_r8`` at CELL_BEATS
                          4, 8 and 16 with ITERATIONS 1, 2 and CELL_BEATS/2
top_hold_round_r8,        long packets from two inputs among single cells at a
top_hold_round_it1        half-rate sink, with four iterations and with one
top_ecc_mc_next_*_r8      the memory cases of ``top_ecc_*_double_r8`` and
                          ``top_ecc_*_single_r8`` for the multicast next link
top_ecc_pkt_len_*_r8      the same for the packet length, which is read twice
                          (two corrected errors for one flipped bit)
top_ecc_len_all_double_r8 two flipped bits in every packet length of the input,
                          so that lengths read while it drains are broken too:
                          one reinitialization, and credits back to EGR_CELLS
top_reset_edge_r8         reset asserted between edges with packets in
                          progress on both streams, every ingress port offering
                          a beat and an APB access pending for eight cycles in
                          reset, none taken, then a 64-byte packet and a read
                          of ID started at the first rising edge after the
                          release: the first beat taken at the second edge and
                          the read done within 4 wait states
top_disable_mc_stream_r8  single-cell packets to a group of one member on both
                          lanes of seven inputs while that member is disabled,
                          so admissions meet the apply, mixed with a group of
                          two members (``+delay=N`` moves the disable by N
                          cycles)
top_mc_retire_adm_r4,     output 2 is filled from input 0 behind its stalled
top_mc_retire_adm_r8      sink and held by that input's last packet, so no
                          packet of a group whose only member is output 2 can
                          be admitted. Every other input queues four such
                          packets on each lane, each followed by a packet of a
                          live group, and output 2 is disabled. Each packet of
                          the group must be retired at its admission
                          (``seq_adm_retire``, counted per input against the
                          packets sent and the model's count, and MC_RETIRED
                          read over APB), and each live packet admitted after
                          it. Nothing of the group may be admitted before the
                          disable
top_ecc_link_drain_whole  the cell-link case of ``top_ecc_link_double_r8``
_r4, _r8                  with 2-cell unicast packets (``+uc_cells=2``). The
                          first cell is sent with its broken link and read
                          again in the next cell time, which the scoreboard
                          counts as the second cell, so the packet is whole
                          at the output with a cell sent in the drain. It must
                          be dropped there (EGR_ERR_DROP and IRQ_EGR_ERR), and
                          the test fails unless the scoreboard saw such a copy
                          (``+drain_whole``)
top_ecc_hdr_last_r8,      a 3-cell class 1 packet from input 1 waits for
top_ecc_hdr_middle_r8     output 2 behind its stalled, full sink, and two bits
                          of one cell's header break: LAST and a CLASS bit of
                          the third cell, or LAST and FIRST of the second.
                          The packet is never delivered, nor any packet of
                          another class or length. It is dropped whole at the
                          output (EGR_ERR_DROP and IRQ_EGR_ERR) or, for the
                          middle cell only, purged at the reinitialization.
                          ECC_UNCORR of 1, the log naming memory 2 and the
                          cell, IRQ_REINIT and FLUSH_CELLS equal to the model's
========================= ====================================================

Every multicast admission in these cases is checked against the group table
as the test wrote it (``seq_adm_*``): the packet is the oldest accepted
multicast packet of its input and class, the length is its cell count, the
lane follows the class, and the fanout is the group's members masked with
the port enables. While a group write is pending, that is from the
``GRP_CTRL`` write until four cycles after ``BUSY`` is read clear, an
admission may use the old or the new members. The new members must not be
used before the first round boundary (``seq_cfg_apply``) after the write,
and the old ones must not be used after the new ones were. The
specification does not say in which cycle of a deferred write the entry
changes, so the window is what we check. When an admission uses another
member set than the scoreboard assumed at the packet's last beat, the
expected copies move to the set used.

The split case checks two bounds. With one unicast VOQ and one multicast
lane of the same class at an output, both eligible and neither input
holding other requests, the output grants by its cast turn in iteration 1,
the grant is accepted, and the accept turns the cast. The two casts
therefore alternate, so a residue missed in one cell time is served in the
next (a cell is done in at most two cell times), and the unicast VOQ is
granted at least every second cell time. The specification gives no bound
for more competitors or other classes.

In the edge cases the input's cells are held in its buffer by an output
whose credit is used up by class 0 packets from another input behind a
stalled sink. The threshold of class 1 is set to 10: 4 and then 6 cells are
accepted, and 1 and 2 cells are dropped as ``DROP_THRESH``. The buffer is
then filled to exactly ``ING_CELLS`` with accepted packets, and a packet of
one cell of another class is dropped as ``DROP_NOBUF``. Each outcome is read
from the ingress outcome wires one packet at a time. For the room case the
output's credit is first reduced to 20 cells (class 0) or to 20 plus
``MAX_PKT_CELLS`` (class 1). A 20-cell packet must cross within 60 cell
times and a 21-cell packet must not. In the jumbo case the test counts the
cells stored and committed at the output from the crossbar headers and the
credit returns, and checks both never exceed ``EGR_CELLS``, that all 72
jumbo cells arrive during the stall, that the matcher's credit reaches 0 and
that both counts are 0 at idle. Class 0 ranks first, so the single cells of
class 0 may delay the jumbo's continuations until the credit is gone, and
the stall lasts ``EGR_CELLS + 2 MAX_PKT_CELLS + 100`` cell times.

The hold cases count holds won in grant step 1 at an output that already
has a hold. A hold won in grant step 1 must be seen by the snapshot of its
own round, so with unicast traffic alone this never happens. With admission
holds it can, because an admission may set a hold after the snapshot.

The identity and configuration words (ID, CONFIG0 to CONFIG2) are read at
the end of every test, so they are checked at every parameter set the suite
runs, the defaults included.

Scheduling, purge and group-write rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases in dv/tests/suite_top_rules.txt (code in
dv/tb/tb_top_rule_cases.svh) check the rules that the grant step, the pass
choice, the purge at every output and the group table write rest on. The
first four rows come from the review of the grant step, where the matching
must not change. Each compares every matching with the matcher and ends
with the idle credit check.

============================== ========================================================
Test                           What it checks
============================== ========================================================
top_dr_iter1_fair_r8           ITERATIONS 1, every input keeping single cells for
                               output 0: unicast alone, then unicast and multicast
                               (a group of output 0 alone) in class 0 and in class
                               1. Every window of RADIX cells of one cast holds
                               each input once, and the casts alternate.
top_dr_jumbo_last2_r8,         two inputs send class 1 or 2 jumbos of one length to
top_dr_jumbo_last2_r16,        output 0 together, with room beside the class 0
top_dr_jumbo_last2_it2_r8      reserve for one (EGR_CELLS 64, MAX_PKT_CELLS 24),
                               while other inputs keep class 0 cells queued for
                               every output (for every output but 0 in every
                               fourth burst, except at RADIX 16). The matcher
                               counts the second jumbos kept back by
                               the iteration of the first one's accept, and
                               iterations K-1 and K must each be seen (K-1 only at
                               RADIX 8 with four iterations). Nothing may be
                               committed at the output beyond EGR_CELLS.
top_dr_adm_jumbo_r8,           output 0 filled to 35 free cells behind its stalled
top_dr_adm_jumbo_it2_r8        sink, then a 22-cell lane 0 multicast packet and a
                               24-cell class 0 unicast jumbo for it, the first
                               pushed at 24 offsets from the second. At least one
                               jumbo must be kept back only by an admission of the
                               cycle before the snapshot, and the credit never goes
                               below 0.
top_dr_wrr_31_it1_r8 .. _it4,  weights 3:1 and 2:1 for classes 1 and 2, each
top_dr_wrr_21_it1_r8 .. _it4   saturating output 0, at 1, 2 and 4 iterations.
                               The class weight rule is run beside the design from
                               the classes served in the warm-up, with the favored
                               class taken one match late at one iteration, as the
                               specification states. Over 240 cells every cell is
                               of the class the rule ranks first, and class 1 takes
                               the rule's share (180 of 240 at 3:1, 192 at one
                               iteration).
top_purge_reenable_r8, _r16,   a port whose input has partial packets at every
top_purge_reenable_poll_r8,    other output is disabled one apply after a helper
top_purge_reenable_poll_r16    port, so that its pass comes second and its own
                               output is idle by the strobes. The end of the pass
                               then sets ``FLUSH_DONE``. The port is enabled by an
                               apply written as soon as ``irq`` rises or a poll
                               sees the bit, and sends one packet per class to
                               every output at once. Every packet is delivered
                               whole, none is dropped after the enable, and nothing
                               of the old packets appears. Each round must have
                               partial packets at two or more outputs and its own
                               output idle before their purges end.
top_pass_order_r8,             two and three ports disabled by one apply, then 26
top_pass_order_it2_r8,         trials of one port disabled and one input
top_pass_order_load_r8         reinitialized by a broken free-list link, its next
                               packet pushed at offsets of 0 to 25 cycles from the
                               apply. Waits must start in one cycle and in
                               adjacent cycles at least once. The matcher checks
                               the port of every pass.
top_group_write_bound_r8,      eight writes on a quiet block, one at every phase of
top_group_write_bound_r16      the access, then 24 rewrites under 85% multicast
                               traffic. From the first access cycle ``w`` of each
                               ``GRP_CTRL`` write the testbench takes the apply
                               cycle due (the first after ``w``, or the one after
                               it when the first is ``w+1``). ``BUSY`` must read
                               clear in a read started after it. An admission shown
                               at most two cycles after the earliest due cycle must
                               use the old entry, and one shown four or more cycles
                               after the latest must use the new one. At least one
                               admission must come after a write was due.
============================== ========================================================

The group write bound and the three cycles from an admission's table read
to ``seq_adm_*`` are those of the sequencer's group write slot. The tests
of this table that fail are listed in doc/known_issues.rst.

Targets
~~~~~~~

=============================== ========================== ======================
Target                          Measured by                Limit
=============================== ========================== ======================
zero-load latency, 64 bytes,    first ingress beat to      56 cycles
defaults                        first egress beat, worst
                                of 8 packets at different
                                phases
throughput, RADIX 16, 90% load  delivered over offered     89.5/90 at every
                                cells per output in a      output, no drops
                                window of 20,000 cell
                                times after 2,000 of
                                warm-up. A cell counts as
                                offered when its packet is
                                handed to its source in
                                the window, and as
                                delivered when the
                                scoreboard completes it at
                                its output in the window.
matching quality                matcher's maximal-match    97% after four
                                count, same traffic        iterations
fairness                        each window of RADIX       one cell from each
                                consecutive packets at the input
                                saturated output
jumbo hold                      last ingress beat to last  2 x (EGR_CELLS +
                                egress beat of the jumbo   2 MAX_PKT_CELLS) x
                                                           CELL_BEATS x 2 cycles
single flow                     gap between cells of the   CELL_BEATS after 16
                                flow at the crossbar       cells
                                output (``xb_eg_sop``)
=============================== ========================== ======================

Each of these prints its measured value in every run. In the throughput test
the sources stay ahead of the offered load, because a packet of one cell
takes exactly one cell time on its port, so the offered count is the load
itself. In the fairness test each input keeps at most 6 cells outstanding (3 at
RADIX 64), which keeps its queue busy without a drop.

Scheduler testbench
-------------------

``tb_sched`` drives the sequencer and the tile array, wired together by
``tb_sched_core`` as in ``sxb_top``, with a model of the buffers and the
egress and the reference matcher (dv/tests/suite_sched.txt). The buffer
model keeps per VOQ the packet lengths, the lengths given to the tile and
the length slots used. It learns that a slot was used from the row accept
report of a unicast first cell (``xpt_row_acc_first``) and sends the next
length event from the cycle after that report. It also checks the first
flag of every row report against its own count of accepted cells.

``sched_back_to_back*`` commits 40 single-cell packets to one VOQ and
requires them to take exactly 40 cell times, at CELL_BEATS 4, 8 and 16 with
ITERATIONS 1, 2 and CELL_BEATS/2. ``sched_hold_round`` and
``sched_hold_round_it1`` are the hold cases above at RADIX 4.

Invariants
----------

======================================================== ===================
Invariant                                                Where
======================================================== ===================
every accepted packet leaves once per destination        scoreboard
bytes, length, TDEST and TUSER unchanged                 scoreboard
order kept per input, output, class and cast             scoreboard
drop reason follows the table order                      scoreboard
no drop when the model proves there was room             scoreboard
a beat holds until taken, no gaps inside a packet        sxb_axis_sink
TKEEP all ones but the last beat, a run from byte 0      scoreboard
TREADY high through back-to-back packets of even beats   top_b2b_64_r8
TREADY never low for two cycles in a row                 every test
matching equal to the reference every cell time          sxb_ref_matcher
credits back to EGR_CELLS and no hold at idle            every test
TREADY, PREADY and egress TVALID low in reset            every test
a retirement leaves its lane free in the next cycle      every test
counters equal the scoreboard's counts                   every test
APB wait states at most 4                                sxb_apb_master
======================================================== ===================

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================================ ==============================
Corner case                                      Tests
================================================ ==============================
jumbo packet whose output runs out of credits    top_jumbo_hold_r8,
mid-packet                                       top_disable_jumbo_r8
port disabled under traffic, queued cells        top_port_disable_load_r8, r16,
flushed and counted, no hang                     top_port_disable_stalled_r8,
                                                 r16, top_port_disable_two_r8,
                                                 r16, top_disable_arriving_r8
port enabled again as soon as FLUSH_DONE is set  top_flush_reenable_r8, r16,
                                                 top_flush_reenable_poll_r8, r16
multicast head cell split over several cell      top_multicast_r8,
times while unicast VOQs compete                 top_disable_mc_member_r8
buffer exhaustion exactly at a threshold         top_drops_r8
single-bit and double-bit errors written into    top_ecc_single_r8,
the memories                                     top_ecc_double_r8,
                                                 top_ecc_*_single_r8,
                                                 top_ecc_*_double_r8,
                                                 top_ecc_two_r8
================================================ ==============================

Cover points
~~~~~~~~~~~~

Each cover point is a named ``cover property`` in dv/coverage/sxb_cover.sv,
bound into every ``sxb_ing``, into ``sxb_seq`` and into the reference
matcher, so it counts in every testbench that holds one of them. The
Coverage section gives the hits of the last run and the tests that made
them.

=========================== =================================================
Cover point                 Event
=========================== =================================================
``c_drop_runt``,            a drop with that reason at any input, one point
``c_drop_giant``,           per drop counter
``c_drop_keep``,
``c_drop_dest``,
``c_drop_class``,
``c_drop_disabled``
``c_drop_thresh``,          the two occupancy drops, threshold and no buffer
``c_drop_nobuf``
``c_hold_reserved``         a hold at an output that has reserved its credit
``c_mc_admission``          a multicast packet admitted
``c_mc_retired``            a multicast packet retired at its admission
                            (``seq_adm_retire``)
``c_adm_hold``              a hold set by an admission
``c_maximal_after_1`` to    a cell time whose matching is maximal after k
``c_maximal_after_4``       iterations and not after k-1, for k from 1 to 4
``c_tready_low_odd``        a beat refused by ``s_axis_tready`` at an input
                            whose last packet had an odd beat count
=========================== =================================================

The iteration points read the matcher's maximality counts, the same that
``top_throughput_r16`` reports. The matcher is compared with the design in
every cell time, so they follow the design's matching.

Error injection
---------------

Every memory of an input that carries SECDED can be reached from a testbench
below the input's ``sxb_voq`` instance, which is ``u_dut.g_port[p].u_voq``
in tb_top and ``u_voq`` in tb_voq. Flipping one bit of an entry gives a
corrected error when the entry is next read, and flipping two gives an
uncorrectable one. An entry is checked only when its contents are used, so
a flip in an entry that is not in use is never reported, and the next write
of the entry removes it. In every entry the Hamming check bits sit above the
data bits, with the overall parity bit at the top. ``W`` is
``log2(ING_CELLS)`` (7 at the defaults).

========================= ============================ =====================================
Path below u_voq          Entry n                      Layout of an entry
========================= ============================ =====================================
``u_read.u_data_ram``     cell * CELL_BEATS/2 + word   data in bits 0 to 2*DATA_W-1, then 8
                                                       check bits per 64-bit lane, lane l
                                                       at 2*DATA_W + 8l
``u_read.u_hdr_ram``      header of cell n             header in bits 0 to 41, check bits
                                                       42 to 48
``u_links.link_mem``      link of cell n               next cell in bits 0 to W-1, check
                                                       bits W to LINK_W-1
``u_queue.pkt_len_mem``   packet starting at cell n    length in cells in bits 0 to 8, check
                                                       bits 9 to 13
``u_queue.pkt_next_mem``  packet starting at cell n    first cell of the packet behind it in
                                                       bits 0 to W-1, check bits W to
                                                       LINK_W-1
``u_mc.rec_mem``          multicast packet starting    tail cell in bits 0 to W-1, length in
                          at cell n                    cells in the next 9 bits, group in
                                                       the next 8, check bits above them
                                                       (24 to 29 at the defaults)
``u_mc.next_mem``         multicast packet starting    first cell of the multicast packet
                          at cell n                    behind it in its class queue in bits
                                                       0 to W-1, check bits W to LINK_W-1
========================= ============================ =====================================

An entry is read and checked at these points. A data word is checked when it
is sent and the cell holds bytes there, and a header when its cell is sent.
A cell link is checked when the cell is sent with another cell queued behind
it, and when the cell leaves the free list with another free cell behind it.
A packet length is checked when the packet's first cell is sent and when
the length goes to the tile from the waiting packets. A packet link is
checked when the packet behind goes to the tile from the waiting packets,
so it holds a value only while that packet waits with no length slot free.
A multicast record is checked while its packet is one of the two lane
candidates, the heads of the class queues that the lanes serve next, and a
multicast next link when the packet ahead of it is admitted. A corrected
error in either is counted once, at the admission. An uncorrectable one is
logged as memory 4 with the entry as ``ADDR`` and reinitializes the input as
a link error does.

``LINK_W`` is ``W + clog2(W + clog2(W) + 1) + 1`` (12 at the defaults, 13
at ING_CELLS 256, 8 at ING_CELLS 16). The two RAM wrappers take a flip
through their bound helper, ``u_inject.inject(entry, bit_a, bit_b,
double)``, and the five arrays are written directly, for example
``u_voq.u_links.link_mem[n][0] ^= 1``. tb_voq uses each of these
paths: a double-bit error in the cell link, header, packet length and packet
link of a queued cell and in the link of the free-list head, each followed
by the reinitialization, and single-bit errors in a data word and its header
found in the same cycle. A single-bit error in each of the cell link,
header, packet length, packet link and free-list head is also made alone,
so that each is logged as the first of its cycle, and a double-bit error
in the record of a lane 1 candidate and in a multicast next link.

The last two steps of tb_voq find eight damaged words in one cycle, once
with single-bit and once with double-bit errors: word 0 of the cell being
sent with its header and link, the free-list head of an allocation, the
length and packet link of the packet that refills a released slot, and the
record and next link of a multicast packet admitted one cycle before (its
report is one cycle later). A ninth source, the packet length checked at a
dequeue, is read in phase 1, while data words are checked only in even
phases, so eight is the most. They meet in phase 4, where the header is
checked, if the row accept report comes in phase 3 as it does for an accept
in the second iteration. The step therefore moves the tile model's pick to
phase 2. ``voq_ecc_corr_cnt`` or ``voq_ecc_uncorr_cnt`` must then read 7
with the data word logged, and the testbench checks that the count reached
8 before it was held. In the single-bit case the damaged packet length is
read and corrected again when its packet is sent, and must be reported then
on its own.

In tb_top the memory tests (``+test=ecc_memory``) damage one entry of a
packet that is still waiting at the input, so that the entry is surely read
after the flip and the count, the log and the loss are exact. An output is
blocked first. ``EGR_CELLS / MAX_PKT_CELLS + 1`` jumbos from the last
inputs are sent to it behind its stalled sink, so the first ones reserve all
but a few of its cells and the last one holds it unreserved, and no first
cell or admission of any class fits there. At RADIX 4 these jumbos need
every input, the one under test included. Its jumbo is sent first and
crosses whole into the output's memory before the others are sent, so no
packet of the input is left to move when the sink is released. At RADIX 4
and 8, inputs 0 and 3 send the other traffic. The input under test then
queues five 3-cell unicast packets of one class to that output and three
2-cell multicast packets to a group that contains it. The testbench records the
cells handed to that ingress (``ing_alloc`` with ``voq_free_cell``) to find
the first cell of each packet, checks that nothing of the input was
dequeued or admitted, flips the entry and releases the sink. When the first
packet of the input moves, a jumbo starts to arrive there, so that in the
double-bit cases it is still arriving at the reinitialization and its cells
are part of FLUSH_CELLS.

===================== ================================= ==============================
Memory                Entry flipped                     Read when
===================== ================================= ==============================
cell link, header     first cell of the first unicast   that cell is sent
                      packet
packet link, packet   first cell of the third unicast   a length slot of the queue
length                packet                            frees, and the length again
                                                        when the first cell is sent
multicast record      first cell of the second          the first one is admitted and
                      multicast packet                  it becomes a lane candidate
multicast next link   first cell of the first           it is admitted
                      multicast packet
===================== ================================= ==============================

A single-bit error must be counted once per read of the entry (twice for a
packet length) and a double-bit error exactly once. The flushed cells and
the packets lost come from the scoreboard. With ``+every_entry`` the test
flips every entry of the memory instead and accepts any entry in the log and
1 to ``2 * ING_CELLS`` errors, which reaches words read while the input
drains.

Register block
--------------

``tb_csr`` drives ``sxb_csr`` on its own. It plays the sequencer, with an
apply strobe in the snapshot phase of every cell time and group table reads
in every other phase but the one after the snapshot, and it drives every
event input directly. A model written from the Registers section of the
interface specification predicts every register, counter, log and interrupt bit.
The active configuration, ``irq`` and the members returned to each
sequencer read are compared with the model every cycle, and everything else
is read back over APB.

=================== =========================================================
Check               Stimulus
=================== =========================================================
reset values        every register and 40 random counters, after reset and
                    after a reset in the middle of an access
decode errors       every word below 0x1000 that is not in the map, the
                    counters of absent ports up to 0x2FFC (every third word
                    above RADIX 32), 64 random words above them, and each
                    register at byte offsets 1 to 3, read and written
read-only writes    ID, CONFIG0 to CONFIG2, STATUS, IRQ_STATUS,
                    PORT_EN_ACTIVE and 48 counters
shadow and apply    random words and strobes, a threshold above ING_CELLS,
                    APPLY_PENDING held over a withheld boundary
apply cycle         a PORT_EN write, a WEIGHT write, CTRL.APPLY with and
                    without an apply pending, and GRP_CTRL.WRITE, each with
                    its first access cycle in the apply cycle
group table         24 writes and reads, every group register written while
                    BUSY, and the live vector after writes and after an
                    apply that disables the only member of spread entries
counters            300 cycles of random events at every port, twice, then
                    every counter read
counter wrap        every counter of every port loaded 1 to 1024 below 2^32
                    and carried past it by 16 cycles of every event
interrupts          each of the six sources raised while masked, enabled,
                    and cleared with its event reaching IRQ_RAW in the
                    clearing cycle (the bit stays set) and a cycle earlier
                    (the bit clears), plus a disable's own reinitialization
                    and a link error, which set nothing
ECC counts          two memories of one input in one cycle (adds 2, both
                    logs written), counts up to 7 at two inputs on
                    consecutive cycles
flush counts        six back-to-back flush reports of one input, and
                    MC_RETIRED and EGR_DISCARD events on consecutive cycles
FLUSH_DONE          set again by an event in its clearing cycle, words above
                    RADIX read zero
logs                lowest port logged, VALID cleared only with byte 3
                    strobed, an event beats a clear
held enables        an enable applied at the boundary after the disable's
                    apply, during the flush and at the boundary in which
                    FLUSH_DONE first reads 1 (released there) or one cycle
                    before it (held one more cell time), at 8 and 4 beats
                    per cell; a disable applied again while held
                    (cancelled, one FLUSH_DONE); FLUSH_DONE cleared while
                    held; two ports interleaved; a release during the
                    rebuild of the live-group vector (``csr_hold_*``)
=================== =========================================================

The model follows the hold rule of the interface specification (Port
disable and enable) from the done events it drives, not from the
``FLUSH_DONE`` bit, and compares ``csr_port_en`` and every ingress copy
(``csr_port_en_copy``) with it every cycle. ``sxb_csr_chk`` keeps flush flags
and held bits of its own and asserts that no port is enabled while its
flush runs (``a_flush_keeps_disabled``), that a held enable is released at
the first strobe after its flush (``a_release``), that every copy of the
enables agrees (``a_enable_copies``, ``a_group_enables``, ``a_group_next``),
that a change of the enables restarts the rebuild (``a_rebuild_start``) and
that outside a rebuild every live bit matches the table and the enables
(``a_live_outside_rebuild``). Each of the nine ``csr_hold_*`` tests failed
on a copy of the RTL before the hold, also with the checker of that RTL.
Seven faults planted in copies of ``sxb_csr.v``, as deliberate test bugs,
were each caught by at least one of them: copies for the ingress loaded
only at an apply, a rebuild started only at an apply, the release taken from
the ``FLUSH_DONE`` bit, the release a cycle late, the release a cycle early,
the release winning over a disable at its boundary, and a cancel ignored.

The counters are brought near their wrap by a hierarchical deposit into the
counter flops (``u_stats.g_port[p].g_cnt[k].cnt_q``), because counting to
2^32 by events would take hours. The suite runs at RADIX 4, 8, 16 and 64,
with one and eight classes, and with 4 and 16 beats per cell.

Egress unit
-----------

``tb_egr`` drives one ``sxb_egr`` as the crossbar and the sequencer would,
one cell per cell time, and takes its stream with a sink of random
``TREADY``. A packet model written from the interface specification picks
each cell the way a scheduler could (a continuation of an open packet or a
new packet that fits the credit it keeps) and checks every beat that
leaves: bytes, ``TKEEP``, ``TLAST``, ``TDEST``, ``TUSER`` and the order of
completion. The credit returned must never take the model's credit above
``EGR_CELLS``, and at the end the credit is back at ``EGR_CELLS`` and the
``EGR_ERR_DROP``, ``EGR_DISCARD`` and ``TX_PKTS`` pulses equal the model's
counts. Every line of dv/tests/suite_egr.txt runs all the scenarios below
at one parameter set and seed.

=================================== ===============================================
Scenario                            What it checks
=================================== ===============================================
mixed traffic, line rate, slow sink unicast and multicast packets of 1 to 6 cells,
                                    and full cells every cell time with no idle
                                    cycle while a packet waits
uncorrectable cells, broken headers ERR on a late beat or a broken header word:
                                    the packet dropped whole after LEN cells
                                    whatever LAST says
purge, purge with a stalled sink    partial packets of one or two sources purged,
                                    their whole LEN returned
port disable (three cases)          a presented first beat kept, stored and
                                    prefetched packets discarded, also when the
                                    port comes back before the sink moves
stray cells                         for each cast: a continuation on an idle
                                    output, two continuations after their source
                                    was purged, a cell beyond LEN, first cells
                                    with LEN 0 and ``MAX_PKT_CELLS + 1`` alone
                                    and over an open packet, a continuation and
                                    a first cell of a class at or above
                                    NUM_CLASSES from the last input (when
                                    NUM_CLASSES is below 8), and a first cell
                                    over an open packet with one or two of its
                                    cells stored (one carrying ERR)
purge against a continuation        the purge strobe 3 cycles after to 8 cycles
                                    before the first beat of a middle cell of
                                    the purged packet, then of its last cell
bad cells among random traffic      up to 8% of cell times carry one of the four
                                    kinds of bad cell, at 70% ``TREADY``
=================================== ===============================================

In the stray steps each bad cell or dropped packet must count once in
``EGR_ERR_DROP``, the credit must come back to ``EGR_CELLS`` with no more
than the reserved lengths returned, the packet of the next first cell must
leave intact, and ``fl_free_cnt`` must read ``EGR_CELLS`` at idle. The race
step accepts either order of the purge and the cell. A packet that its last
cell completed must then be sent whole, any other packet must not be sent,
its LEN must come back exactly once, and both orders must occur across the
offsets. At every parameter set of the suite the cell was discarded at 6 of
the 12 offsets, for the middle and for the last cell.

``sxb_egr_chk`` is bound into every ``sxb_egr`` of tb_egr and tb_top. It
checks the stream rules, the slots of the reassembly memory, the free list
against a bitmap of the cells held (every splice and dropped chain walked
cell by cell), the credit of every return and the arrival of every cell
against its own open flags. ``a_continuation_open``, ``a_first_idle``,
``a_first_len`` and ``a_class_range`` state the normal flow, and only the
three stray scenarios above turn them off. They held in every egress and
top-level test run after the change.

The checker also follows the flush work of a disable through
``egr_flush_busy``, the flag on which the sequencer holds ``FLUSH_DONE``.
The flag must rise in the cycle after a disable and after every purge strobe
(``a_busy_at_disable``, ``a_busy_at_purge``). Once it is low again with the
port still disabled, no context may be open by the checker's own flags and
the purge engine must have no source left (``a_idle_after_disable``), and it
must have fallen within the bound of the interface specification (Port
disable and enable), with ``k`` taken as the purge strobes and ``N`` as the
purged packets the checker saw (``a_flush_bound``). ``sxb_seq_chk`` asserts
that ``seq_flush_done`` of a port never follows a cycle in which its egress
was busy (``a_flush_done_egress``). Together they give the rule that no
purge or discard of the disable is left when ``FLUSH_DONE`` is set.

The bound of ``FLUSH_DONE`` (interface specification, Passes) needs the
partial packets held at every output, so it is checked by
``sxb_seq_flush_chk``, which is defined in dv/checkers/sxb_seq_chk.sv and
bound into ``sxb_top``. It therefore runs in tb_top only, and in the unit
testbenches the simulator warns that its bind has no target. It keeps its
own open flag for every packet at every output from the cells arriving
there, by the rules for cells that fit no packet. A purge strobe drops the
source's packets at every output, and a done drops every packet of the
port's own output. At each ``seq_flush_done`` the cycle must be at most
the larger of ``7 + k * PASS`` and ``EGR`` cycles after the apply
(``a_flush_done_bound``), with the terms counted as follows:

====== ====================================================================
Term   Counted as
====== ====================================================================
``k``  passes that end after the apply and before the done. A pass ends in
       the first cycle after its strobes in which ``egr_flush_busy`` is low
       at every output except a disabled one whose own done is still to
       come.
``M``  the most packets of the served source open at one of those outputs
       in the strobe cycle, the largest over the ``k`` passes
``N``  packets open at the port's own output at the disable, plus every
       packet that opens there before the done
====== ====================================================================

``M`` is counted, not taken at its largest value. The start of the port's
own purge cannot be seen from the top, so ``N`` counts every packet that
could still be open then, which is never fewer than the packets purged.
The earlier form of the check let a done pass whenever the egress was
still busy two cycles before it. The specification bounds that case by
``EGR``, so the exception was dropped. In ``top_purge_reenable_r8`` the
helper port is done 76 cycles after its apply against a bound of 81
(``k`` 1, the egress term), and the port behind it 95 to 98 cycles after
against 167 to 181 (``k`` 2, ``M`` 3 or 4). The 109 flush, disable,
purge, memory-error and sequencer smoke tests at RADIX 4 to 16 pass with
it, checking 142 dones with a least margin of 5 cycles. Their lines at
RADIX 64 were not run. Copies of the RTL whose done came ``CELL_BEATS``
cycles late, or whose pass ended 32 cycles after its purges, fail the
check (see the planted faults in ``sxb_seq_flush.v`` under Formal, Input
buffer).

``tb_seq_smoke`` plays the egress flag: it holds the flag of a disabled port
high for ``2 * RADIX`` cycles past the strobes and checks that the done
waits, and that a second port disabled one round later is done while the
first still waits. It also checks that a second reinitialization request
raised during the drain of its port's pass is served by that pass, and that
one raised after the strobes gets a pass of its own.

Every pass waits for the purge of its port at the outputs that can receive
from it again. ``sxb_egr_chk`` asserts the two halves of that rule at each
output. No cell of a source arrives from a purge strobe of that source
until the flag is low again (``a_purge_no_arrival``), and on an enabled
output the flag falls within ``4 + 7 * N`` cycles of the strobe, with ``N``
the partial packets of the source by the checker's own flags, plus two and
``7 * N`` for every further source queued behind it (``a_purge_bound``).
``a_purge_walk`` checks the engine's tighter worst case, ``7 + 4 * N``
(architecture description, Purge), and ``a_sop_phase`` the single arrival
phase that both bounds rest on. ``a_purge_no_arrival`` is off while tb_egr
sends stray cells on purpose, and the two bounds stay on, with 7 cycles
more for each context that a stray first cell opens for a source under
purge. A bound lowered to ``1 + 2 * N`` in a copy of the checker failed
``egr_default``, so the bound is evaluated there.

Packets dropped for ``ERR`` wait for the slots a purge leaves, as one chain.
The checker follows that chain and checks every splice of it (head, tail
and cell count), that a completion comes only in an even slot and meets no
other use of the arrival link port (``a_err_done_even``,
``a_err_join_port``), that a completion in the cycle the chain is spliced
starts a new chain (``a_err_join_when``), that the purge splices first
(``a_err_splice_order``) and that each packet is counted once in
``EGR_ERR_DROP`` at its completion (``a_err_count_alone``,
``a_err_counted``).

``egr_purge_progress_cb4``, ``egr_purge_progress`` and
``egr_purge_progress_cb16`` purge a source with 8 partial packets at every
phase of the cell time while each cell time brings a one-cell packet with
``ERR`` that is also a first cell over an open packet of another source,
and the sender frees a stored one-cell packet of 64 bytes in the other odd
slot (37 cells in 150 cycles at ``CELL_BEATS`` 4) after its sink was stalled
to build the backlog. Up to 9 packets with ``ERR`` waited as one chain and
came back in one 9-credit return, and a completion met the chain's splice 4
times. The purge took at most 39 cycles against the bound of 60 at all
three sizes. On a copy of the RTL before the change, in which error drops
went first, ``egr_purge_progress_cb4`` failed: ``a_purge_walk`` at 40
cycles after the strobe, ``a_purge_bound`` at 61, and the testbench saw a
purge of 8 packets take 174 cycles, ending only when the flow ran out of
open packets. Faults planted in copies of the RTL, as deliberate test bugs,
were each caught: a packet linked behind the chain in the cycle the chain
is spliced, and error drops put back ahead of the purge. Every egress test
passes on the RTL as it stands.

``sxb_seq_chk`` asserts the sequencer's half. From a purge strobe until the
flag of an output is low again, the source's row takes part in no round and
its ``seq_flush_done`` is not set, unless that output is disabled with its
own done still to come (``a_row_after_purges``, ``a_done_after_purges``).
The ``top_purge_reenable_*`` tests reach the case where this matters for a
disable: the port's partial packets are purged at every other output while
its own output is already idle, so the end of the pass sets ``FLUSH_DONE``.
Their purges of 3 or 4 partial packets per output end 13 to 16 cycles after
the strobes. On a copy of the RTL whose pass did not wait for them,
``FLUSH_DONE`` came 5 cycles after the strobes, the port was enabled 11
cycles later and its first new cell reached those outputs 43 cycles after
the done, long after the purges were over. No new cell met a purge, and
only ``a_done_after_purges`` (with ``a_flush_done_bound``) caught the fault.

The ``top_flush_reenable_*`` tests were run on the RTL before the hold, with
the checkers of that RTL, and all four failed:

================================ ==============================================
Test                             Seen before the hold
================================ ==============================================
``top_flush_reenable_r8``        FLUSH_DONE seen 3 cycles after the strobes,
                                 a first cell over a partial packet and
                                 continuations with no packet at output 4, one
                                 of 14 packets missing in rounds 2 and 3,
                                 EGR_ERR_DROP 9 where the model counts 0
``top_flush_reenable_poll_r8``   output 4 sent 15 packets after the enable in
                                 round 3 where 14 were sent to it, the extra
                                 one a copy that the scoreboard had given up
                                 at the disable
``top_flush_reenable_r16``       first cells over partial packets and
                                 continuations with no packet at output 8, 29
                                 and 28 of 30 packets in rounds 0 and 3,
                                 EGR_ERR_DROP 11 where the model counts 0
``top_flush_reenable_poll_r16``  28 of 30 packets in round 0, a packet of
                                 input 12 out of order, EGR_ERR_DROP 4
================================ ==============================================

With the hold all four pass, and ``FLUSH_DONE`` is seen 88 to 136 cycles
after the strobes of the pass, while the output purges 16 to 25 partial
packets. Two faults planted in copies of the RTL were each caught in the
first round of ``top_flush_reenable_r8``: a done that ignores the egress flag
by ``a_flush_done_egress``, and a flag that leaves out the sources still
marked for purging by ``a_idle_after_disable``.

The ``top_enable_held_*`` tests apply an enable while the port's flush
runs, with traffic at every port and short packets to and from the port:
at the round boundary after the disable (``next``), during the purges at
other outputs with 3 partial packets of the port held at one of them
(``purge``), and followed by a second disable before ``FLUSH_DONE``
(``redisable``), each at RADIX 8 and 16. A monitor rebuilds the enable rule
of the interface specification (Port disable and enable) from the APB
writes, the round boundaries and ``irq`` and compares it with the active
enables every cycle. Every ``PORT_EN_ACTIVE`` read is checked against it,
``FLUSH_DONE`` must come exactly once, packets from or to the port whose
first beat falls while it is disabled must be dropped and those after the
enable delivered once, and every counter must equal the model's. Each test
fails unless it reaches its case. All six failed on the RTL before the
hold, at the first cycle in which the port was enabled early.

``top_purge_err_cb4_it2`` disables a port at ``CELL_BEATS`` 4 while another
output holds two of its partial packets, receives a packet with ``ERR`` in
every cell time (double-bit errors in every word of one input's data
memory) and sends a backlog of stored 64-byte packets. It checks the
``FLUSH_DONE`` bound with ``k``, ``M`` and ``N`` measured in the run, and
requires an ``ERR`` cell, an error drop and a sent packet at that output in
every cell time of the purge. The top cannot send a drop under a first
cell (see the known issues), and the test also passed on the RTL before the
purge went first.

Faults planted one at a time in copies of ``sxb_egr.v`` were each caught by
``egr_default`` (the class fault also with NUM_CLASSES 1):

================================================ ==============================
Fault                                            First failure
================================================ ==============================
continuations never checked for an open packet   ``a_stray_discarded``, then a
                                                 dropped chain of 13 cells
                                                 counted as 3
open flag read without the purge of that cycle   ``a_stray_discarded``, then a
                                                 spliced chain of 257 cells
first cell over an open packet keeps the old     credit 253 at idle and 255
chain                                            cells free
LEN above ``MAX_PKT_CELLS`` accepted             ``a_stray_discarded``, credit
                                                 above ``EGR_CELLS``
dropped packet returns its cells, not its LEN    ``a_credit_return``
bad cells not counted                            ``a_stray_counted`` and the
                                                 step's drop count
cells of a class with no context accepted        ``a_stray_discarded``, then 255
                                                 cells free at idle
purge reads a context in the cycle its open flag a cell freed twice, credit above
is written                                       ``EGR_CELLS``
================================================ ==============================

Seed sweep
----------

The top-level tests run at one fixed seed each, so we ran 14 of them at
RADIX 4 and 8 with seeds 301 to 310, 280 runs in all:
``top_port_disable_load`` with its ``_stalled`` and ``_two`` variants,
``top_disable_jumbo``, ``top_disable_arriving``, ``top_disable_mc_member``,
``top_disable_mc_only``, ``top_ecc_link_double``, ``top_ecc_hdr_double``,
``top_ecc_two``, ``top_random``, ``top_multicast``, ``top_mc_load`` and
``top_reset_mid``.
223 passed and 57 failed. A second batch ran seeds 311 to 320 of the same
tests (without ``top_disable_mc_only`` at RADIX 4), and three more runs
failed there. Every failing run is a line of dv/tests/suite_top_seeds.txt,
with eight passing runs of the flush and reinitialization tests beside
them. Seeds of the other top-level tests, and RADIX 16 and 64, were not
swept. We found four groups of failure by rerunning each one with prints
added to a copy of the matcher and the scoreboard:

1. **Admission reported as over-committed (matcher).** The matcher counted
   ``pend`` for every eligible first cell in a tile, including one of a
   class that the tile does not present in that round. It now counts only
   the presented request, as the interface specification (Multicast) says.
2. **EGR_DISCARD above the scoreboard's range (scoreboard).** A copy that a
   reinitialization loses with some but not all cells across, at a disabled
   output, is counted in ``EGR_DISCARD`` by the egress. The scoreboard now
   allows it.
3. **top_disable_mc_only at RADIX 4 (testbench).** The case was not
   reached. The test took inputs 1 to 4 as its sources and port
   ``RADIX - 3`` as the only member of its group, which at RADIX 4 is input
   1, and input 4 does not exist. It now takes its port and its four
   streams from RADIX (Tests). At RADIX 4 the port is 3
   and input 1 carries two of the streams, one on each lane.
4. **Credit returned by the reservation walk (matcher).** The sequencer
   returns the reservations of admitted multicast packets row by row during
   its walk, and the matcher returned them at the strobe, so a hold
   reservation or an admission in between could use credit that the matcher
   did not have yet. For example, in ``top_port_disable_load_r4_s318`` the
   walk for input 3 returns 10 credits to output 1 at cycle 2162, and the
   sequencer reserves there the 8-cell hold of input 2 in the next cycle.
   The matcher now follows the walk (Reservation walk in the architecture
   description).

One run listed as passing in the sweep failed when it was run again:
``top_ecc_link_double_r4_s310``. At RADIX 4 the memory test blocked output
2 with jumbos from inputs 0 to 3, the input under test among them, so a
jumbo of input 1 was still waiting when the packets under test were queued
behind it. It left before the flip, and the jumbo meant to be arriving at
the reinitialization had already arrived. The jumbo of the input under
test now crosses whole before the other jumbos are sent (Error injection).

In the last run of every line of dv/tests/suite_top_seeds.txt, at RADIX 4
and 8, every run passed. We also ran ``top_disable_mc_only``,
``top_disable_mc_member`` and ``top_ecc_link_double`` at RADIX 4 with
seeds 301 to 320, and the double-bit cases of the other five memories and
``top_ecc_link_single`` at RADIX 4 with seeds 301 to 305, 90 runs, and
``top_ecc_link_drain_whole`` at RADIX 4 and 8 with seeds 301 to 305. All
of them passed. These runs are not in a suite.

Formal
------

``make formal`` runs every SymbiYosys proof in dv/formal/ and passes only
when every proof ends in PASS. An undecided proof, an error and a time-out
(``FORMAL_TIMEOUT``, 3,600 s) all fail. It prints one line per proof with
its result, its kind (bounded with its depth in cycles, unbounded with the
length ``k`` of its induction, or a cover run, which passes only when every
cover statement is reached within its depth) and its wall-clock and CPU
time. Yosys reads the design through its slang frontend, which takes
immediate assertions and a clocked ``assert property`` of one expression,
so the harnesses are written that way. Each property is also written as a
concurrent SVA property in the bound checkers, so every simulation that
binds them runs it as well.

At most ``FORMAL_JOBS`` proofs run at once, one per core by default, and
the longest start first. Each .sby file opens with the CPU seconds its
proof took alone (``# cpu 320``), and the Makefile sorts the proofs by that
figure. A proof without the line starts ahead of all the others. The time
limit counts from a proof's own start, so a proof that waits for a free
core loses none of it. We used to start every proof at once, and on the two
cores of CI four of them then reached the limit undecided. When a proof's
engine or harness changes, run it alone again (``make formal-sched_progress``
and so on) and update its line.

We measured the proofs on the RTL of commit ``3e4d42e``, each alone with
``make formal-<name>`` on the eight-core machine shared with other jobs,
with at most three of our proofs running at once. A proof takes one core,
since each runs one engine. The other engines ran by the same sby command
on copies of the .sby files that differed only in their engine. CPU time is
the user and system time of sby and every process it starts, Yosys
included. Wall-clock time follows the machine's load (a load average of 10
to 39 during these runs), so only the CPU times can be compared, and even
these grow by some percent on a busy machine. Every run in the table
passed.

==================== =========== =============== ======== ======== =============== ========
Proof                Kind        Engine          CPU time Wall     Earlier engine  CPU time
==================== =========== =============== ======== ======== =============== ========
sched_progress_cover cover, 24   smtbmc yices    375 s    866 s
sched_progress       bounded, 10 smtbmc bitwuzla 353 s    490 s    smtbmc yices    445 s
voq_voq_conserve     bounded, 15 abc bmc3        346 s    925 s    smtbmc yices    568 s
voq_voq_conserve_uc  bounded, 18 abc bmc3        319 s    709 s    smtbmc yices    676 s
sched_match_cover    cover, 16   smtbmc yices    196 s    372 s
sched_match          bounded, 12 abc bmc3        195 s    210 s
sched_pointer        k = 8       smtbmc yices    173 s    278 s
voq_voq_invariants   bounded, 17 abc bmc3        167 s    185 s    smtbmc yices    428 s
sched_permutation    bounded, 8  smtbmc yices    147 s    141 s
sched_mc_pointer     bounded, 8  smtbmc yices    142 s    140 s
voq_voq_order        bounded, 17 abc bmc3        87 s     282 s    smtbmc yices    111 s
voq_voq_cover        cover, 20   smtbmc yices    50 s     186 s
voq_voq_mc_order     bounded, 17 abc bmc3        36 s     35 s     smtbmc yices    70 s
voq_voq_alloc        bounded, 18 abc bmc3        19 s     21 s     smtbmc yices    30 s
==================== =========== =============== ======== ======== =============== ========

The kind gives the depth in cycles or the length of the induction. An empty
earlier engine means the engine did not change. With the earlier engines
the proofs took 3,606 s of CPU time in all and the longest,
voq_voq_conserve_uc, 676 s. They now take 2,605 s, and the longest is
sched_progress_cover at 375 s. Two cores therefore spend about 22
minutes on ``make formal`` even with nothing beside it.

The other runs given in this section were made on the RTL of commit
``8c6203a`` unless they name another.

Scheduler
~~~~~~~~~

The harness (dv/formal/sched/sxb_sched_fv.sv) holds ``sxb_seq`` and
``sxb_xpt`` as ``tb_sched_core`` wires them, at RADIX 4, CELL_BEATS 4,
ITERATIONS 2, DATA_W 64, ING_CELLS 16, EGR_CELLS 32 and MAX_PKT_BYTES 64, so
``MAX_PKT_CELLS`` is 2 and packets of one and two cells, with continuation
cells, occur. Each proof sets NUM_CLASSES as the table gives. The matching
proof and its cover run raise MAX_PKT_BYTES to 512, so ``MAX_PKT_CELLS`` is
16. The class 0 reserve and the pending first cell then take half of an
output's 32 credits each, and the second round of a trace can already meet
a short output, a hold and the reserve. The progress proof and its cover
run use 384 (``MAX_PKT_CELLS`` 12). That still makes an output short in the
second round, and it leaves room for a multicast admission of up to 8 cells
at an output where a VOQ is counted by the bound, which needs ``roomn`` of
at least ``MAX_PKT_CELLS``. Every input of the pair is free except for these
assumptions:

* reset is asserted in the first cycle only and the class weights keep
  their first value;
* in every proof but the progress proof the port enables change only in
  the cycle after ``seq_cfg_apply``, as the register block moves them, and
  ``voq_reinit_req`` is free, so ports are disabled, enabled again and
  flushed, and inputs are reinitialized, at any time. The progress proof
  keeps the enables fixed and reinitializes no input;
* a row event commits 1 to ``MAX_PKT_CELLS`` cells, with at most
  ``ING_CELLS`` cells queued per input, and a length event fills a free slot
  with the length of a committed packet (Row events in the architecture
  document). Without flushes both ports of an event must be enabled. With
  flushes they are left free, because the tiles and the harness both drop a
  port's queues at its flush, so a commit to a disabled port is covered too;
* without flushes an output returns credit only for cells it has received.
  A purge returns the whole reservation of a partial packet, so with
  flushes the return is bounded instead by what the sequencer has handed
  out (``EGR_CELLS`` less its credit count);
* a multicast request stays up with the same class and length until its
  admission is shown or its input is reinitialized, lane 0 carries class 0
  and lane 1 class 1, and the group table returns any member set. The
  unicast pointer proof ties the requests off.

The harness keeps its own model of the buffer: per VOQ the cells queued, the
committed cells and packets whose lengths have not gone to the tile, and the
slots the buffer believes the tile holds. Only the sum of the waiting
lengths is kept, so one model covers every order of packet lengths. A flush
strobe (``seq_flush_valid``) empties the model's VOQs of the flushed output
and ``seq_reinit`` those of the input, in the cycle in which the tiles clear
them, and the cells a multicast lane owes are dropped the same way. The
matching and progress proofs check that the tiles' pending counts and length
slots agree with this model.

Three proofs are unbounded. smtbmc with yices proves them by k-induction:
the base case is a bounded check of ``k`` cycles from reset, and the step
shows that any ``k`` cycles in which every assertion held are followed by
one more in which they hold. The step starts from any state, reached or not,
so the harness asserts two helper invariants, which are proved with the
properties. The flush strobes come only in the cycle after a snapshot, and
with the multicast requests tied off no lane, residue bit, admission or
multicast hold is live, since a stray lane would take part in the grants.

The tile registers the keys of each grant step in the cycle before it, so
the step can also start from key registers that no row state gives. The
three induction proofs therefore assert three more helper invariants,
written from the checks of ``sxb_xpt_garb_chk``. In every grant step the
registered keys and their thermometer equal those of the step's own row
state and requests (``a_keys_registered``), and the turn, pointer and
position copies of an open step agree with the column (``a_el_copy``,
``a_hc_copy``, ``a_mc1_copy``). The sequencer's class ranks of every output
are a permutation with class 0 first. We needed the ranks because the step
otherwise started from two classes of equal rank, whose snapshot keys merge
into a key that does not match its thermometer. With these invariants the
pointer proofs still failed their step at ``k = 4``, on a rank made from an
accept class out of range, so they now run at ``k = 8`` like the
permutation proof, which holds a whole round and the matching register
that presents it. On this RTL the permutation proof
failed its step at ``k = 8`` on the matching check before it took the same
invariants.

These three proofs leave the check against the buffer model, and the test
that every accept is of a queued cell, to ``sched_match``, because those
hold in the step only with invariants of the snapshot registers. With the
model check, the unicast pointer proof failed its step at ``k = 6`` on a
snapshot's first-cell flag that disagreed with the tile's count, and the
unicast matching proof failed at ``k = 11`` on an accept of a VOQ that the
model held empty, both in states that reset never reaches. ``sched_match``
therefore stays bounded.

The other two proofs are bounded. sched_match runs abc bmc3 and
sched_progress smtbmc with bitwuzla. A flush pass takes at
least 31 cycles from a disable or a reinitialization request to its strobe
(a drain of 21 cycles, a walk of RADIX rows and two waits for a snapshot),
so within their depths the bounded proofs see the disabled ports and masked
rows but never a strobe. Only the induction proofs reach the strobes.
Starting the bounded proofs from an arbitrary state was not tried, because
the model check fails in states that reset never reaches (see above). Two
cover runs with the same settings show at which step the bounded proofs
first meet each case. A case lies within a proof when its step is below
the proof's depth, so sched_match (12 cycles) reaches the holds and the
reserve but not the multicast residue, and sched_progress (10 cycles)
reaches every case of its column but the unicast hold candidate and the
residue after an accept. Its holds within the depth are those of
multicast admissions.

============================================= ============= ================
Case                                          match_cover   progress_cover
============================================= ============= ================
a unicast hold candidate wins and sets a hold 10            10
a hold is reserved                            11            8
a class 0 first cell is eligible only through 8             8
the class 0 reserve
a multicast cell keeps a residue after an     15            11
accept
a VOQ counted by the bound waits while a hold n/a           7
stands in the array
a VOQ counted by the bound waits beside a     n/a           9
multicast residue at its output
a class 1 VOQ is counted by the bound         n/a           5
a counted VOQ goes a round without a grant    n/a           9
a flush strobe                                not reached   no flushes
============================================= ============= ================

On the RTL of commit ``3fb9033`` the induction steps of sched_permutation
and sched_mc_pointer fail at ``k = 8``, on the helper invariant of the class ranks
(``ranks_ok``), after their base cases of 8 cycles passed. Yosys's solver
then stops with an error while it writes the trace. The ranks invariant is
not inductive on its own, and we have not found the invariant that closes
it. Both proofs now run as bounded model checks of 8 cycles, the depth
their base cases passed, so the permutation property and the multicast
pointer rule are proved only to that depth. sched_pointer still closes by
induction at ``k = 8``. The times of every proof are in the
table at the start of this section.

==================== =============================================== ======= ========== =============== ======
Proof                Property                                        Classes Kind       Engine          Result
==================== =============================================== ======= ========== =============== ======
sched_permutation    every round's accepts are a partial permutation 2       bounded,   smtbmc yices    PASS
                     (an output once, a unicast input once, a                8 cycles
                     multicast input on one lane), and the matching
                     register presents exactly the round's accepts
sched_match          the same, and every accept is of a queued       1       bounded,   abc bmc3        PASS
                     unicast cell or of an output owed a cell by an          12 cycles
                     admitted multicast packet, and the tiles'
                     request state agrees with the buffer model
                     (16-cell packets)
sched_pointer        every grant and accept pointer, per class and   2       induction, smtbmc yices    PASS
                     tier, equals a reference that moves only on an          k = 8
                     iteration 1 accept, to one past the accepted
                     port (unicast traffic)
sched_mc_pointer     the same for every pointer, the multicast grant 2       bounded,   smtbmc yices    PASS
                     pointers included, with multicast traffic               8 cycles
sched_progress       the progress bound of the interface             2       bounded,   smtbmc bitwuzla PASS
                     specification and the two round rules it rests          10 cycles
                     on (multicast requests, 12-cell packets, fixed
                     enables)
sched_match_cover    the cases of sched_match in the table above     1       cover,     smtbmc yices    PASS
                                                                             16 cycles
sched_progress_cover the cases of sched_progress in the table above  2       cover,     smtbmc yices    PASS
                                                                             24 cycles
==================== =============================================== ======= ========== =============== ======

Step 0 is the reset cycle and the first cell time takes steps 1 to 4, so 12
cycles hold two full rounds and the matching of the second, and 10 cycles
hold two full rounds. With 12- and 16-cell packets an output runs short of
room in the second round, so the bounded proofs reach holds and the class 0
reserve as the table above shows. The induction proofs cover them as well,
because their result holds in every reachable state. sched_match ran at 15
cycles before (with 2-cell packets). At a load average of 50, abc needed
646 s for the first 12 frames of sched_match with 16-cell packets, 420 s of
them for the 12th, and 247 s for the first 9 frames of sched_progress, 180
s of them for the 9th. With frame times growing that fast, both were cut to
the depths given, and sched_progress moved to smtbmc, which took 424 s of
CPU time for all 10 steps. On commit ``3e4d42e`` we ran sched_progress alone
with four engines. abc bmc3 passed in 418 s of CPU time, and yices took 410
s in a second run at a lower load than the one in the table. btormc had
reached only bound 5 after 267 s when we stopped it. bitwuzla was the
fastest, so sched_progress now runs it. On sched_progress_cover bitwuzla
had reached 2 of the 8 cover statements after 366 s of solver time, when
we stopped it, so the cover run stays on yices.

The bound ``B`` (22 rounds at RADIX 4, 66 with multicast) lies far beyond
these depths, so the progress proof checks the bound directly only where it
can be reached and relies on two round rules for the rest: in grant step 1
every output grants the first input at or after its pointer among the best
class's requests, and an input granted in iteration 1 accepts the first
granting output at or after its accept pointer in its best tier. An output
that grants multicast in grant step 1, and an input that holds a multicast
grant in iteration 1, are left out of these rules, because the cast turns
decide there. The steps of the bound that rest on the cast turns
(interface specification, Scheduling, Progress bound) are therefore proved
by no proof and are checked only as the whole bound in simulation. A VOQ
counts for the bound under the conditions of the specification, with ``B``
taken with multicast whenever a lane held a packet at one of the window's
snapshots.

abc pdr ran 8 minutes on the unicast pointer proof, before the helper
invariants were added, and had reached frame 5 without closing.

Faults planted in copies of the RTL, one per run and outside ``make
formal``, show that the proofs can fail. Each was caught at the step
given, the first round in which its effect can be seen. The pointer fault
was caught at step 8 by the earlier bounded form of ``sched_pointer``. It
lies beyond the four cycles of the induction's base case, and the
induction step fails on it. The grant fault lies beyond the eight cycles of
``sched_permutation``'s base case, and its induction step fails on the
matching check. These faults were run against sched_match at 15 cycles with
2-cell packets and sched_progress at 16 cycles with one class. After
sched_progress moved to bitwuzla we ran two of them against its present
form (10 cycles, two classes) on commit ``3e4d42e``. With the grant fault
the proof fails on its grant rule (``grant_rule_ok``) at step 6. With the
pointer fault it passes, because the fault first shows at step 10, one step
beyond the depth. We did not run the pointer fault with yices at this
depth, and sched_match has not been run against the grant fault in its
present form.

================================================= ================= =========
Fault                                             Proof             Step
================================================= ================= =========
a grant slice ignores the keys of the tiles above sched_match       10
it (``garb_first`` without ``~col_prev``), so two
inputs are granted one output
the same grant fault                              sched_permutation induction
an accept pointer moves to two past the accepted  sched_pointer     induction
output (``<`` for ``<=`` in ``aarb_ptr_new``)
the eligible request's pointer bit is held at 1   sched_progress    10
in its key, so an output grants from input 0
the grant fault, commit ``3e4d42e``               sched_progress,   6
                                                  bitwuzla
the pointer bit fault, commit ``3e4d42e``         sched_progress,   passes
                                                  bitwuzla
================================================= ================= =========

The same properties run in every simulation of tb_sched and tb_top as these
assertions:

============================ ===================================================
Checker                      Assertions
============================ ===================================================
sxb_xpt_chk                  ``a_round_column_once``, ``a_round_unicast_row_once``,
                             ``a_round_one_lane``, ``a_col_update_first_accept``,
                             ``a_row_update_first_accept``,
                             ``a_col_report_accept``, ``a_row_report_accept``,
                             ``a_progress``, ``a_grant_rule``, ``a_accept_rule``
sxb_xpt_tile_chk             ``a_pending_underflow``, ``a_mc_accept_in_residue``
sxb_xpt_garb_chk             ``a_pointer_rule``
sxb_xpt_aarb_chk             ``a_pointer_rule``
sxb_seq_chk                  ``a_match_consistent``, ``a_match_from_reports``,
                             ``a_round_report_once``
sxb_progress_chk             ``a_progress_bound``
============================ ===================================================

The pointer rule is split in simulation: the array checker ties each update
to the iteration 1 accept and its port, and each slice checks its own
thermometer bit. The progress bound and its round rules are checked in
rounds without multicast, for every class, with the rooms and holds the
round sees. ``sched_*`` (all but the two long runs) and twelve ``top_*``
tests at RADIX 4 and 8 (``top_random_r4``, ``top_fairness_r4``,
``top_random_r8``, ``top_multicast_r8``, ``top_jumbo_hold_r8``,
``top_cb4_it1``, ``top_nc8``, ``top_mc_split_r8``,
``top_port_disable_load_r8``, ``top_hold_round_it1``, ``top_small``,
``top_fairness_r8``) pass with them, as do the ``xpt_smoke_*`` tests,
``seq_smoke_r4`` and ``top_fairness_r64``, and ``sched_pointers`` on
Verilator. The wide loops of these checks run only at the clock edges that
need them. ``top_fairness_r64`` took 195 s with them, and 145 s without
them in a run at another machine load.

``a_progress_bound`` checks the whole bound of the interface specification
(Scheduling, Progress bound), with multicast, holds and the class
conditions, where ``a_progress`` covers only rounds without multicast and
with one class in the array. It counts a VOQ's wait from the snapshots and
takes ``B`` with multicast when a lane held a packet at any snapshot of the
window. It was run in the seven ``xpt_smoke_*`` tests, in twelve ``sched_*``
tests (``sched_mc_turns``, ``sched_mc_class0``, ``sched_mc_pend``,
``sched_hold_round``, ``sched_class0_reserve``, ``sched_class_weights``,
``sched_r8_reweight``, ``sched_nc8``, ``sched_pointers``,
``sched_jumbo_hold``, ``sched_r8_random_mc``, ``sched_r4_random_seed7``) and
in ``top_mc_split_r8``, ``top_random_r4``, ``top_jumbo_hold_r8``,
``top_multicast_r8`` and ``top_fairness_r4``, and all pass. A copy of the
checker with ``B`` lowered to 2 and 3 rounds, in the build folder, fails in
``sched_r4_random_seed7`` and ``sched_r8_random_mc``, so the counted waits
do occur there. The other tests of the suites were not run with it.

Yosys's slang frontend takes a write indexed by a signal as a driver of the
whole vector, so the row's write of its cast turn (``xpt_row_turn_uc_q``)
is written as two constant-index cases in the RTL.

Input buffer
~~~~~~~~~~~~

The harness ``sxb_voq_fv`` in dv/formal/voq/ holds one ``sxb_voq`` at
RADIX 4 and ING_CELLS 16, with two classes, four beats per cell, two
iterations, DATA_W 64, EGR_CELLS 32 and MAX_PKT_BYTES 512. Small models in
the harness stand in for the ingress, the sequencer and the tiles of the
row. They are driven by free inputs and keep to these rules:

* The ingress allocates only while ``voq_free_valid`` is set and at least
  CELL_BEATS cycles after its last allocation. A packet has 1 to 16 cells
  and commits in the cycle of its last allocation or later. It aborts only
  after its first allocation and never in a cycle that allocates. A unicast
  packet starts and commits only to an output that was enabled a cycle
  earlier. The header word of each cell, with its first and last flags, is
  taken in the next write slot (an even phase with ``voq_wr_ready``) and
  presented for one cycle in the odd phase after it. The buffer writes it
  from its write register in the next even phase. A packet still open at a reinitialization ends
  with ``ing_abort_keep``.
* The tiles keep the pending cells and the two length slots of every VOQ
  from the row events. At most one unicast cell is accepted per round, in an
  accept phase, for an enabled output whose VOQ has a pending cell and a
  known length. The row report follows one cycle later and the dequeue
  command is presented at the end of phase 0 of the next cell time.
* A flush of an output is raised only when the output has been disabled for
  two cell times, and at least 12 cycles (4 x NUM_CLASSES + 4) after the
  previous flush. A reinitialization is raised only after a drain of three
  cell times without an accept. The tiles forget the output, or the row, at
  the strobe.
* Multicast packets are committed to the class queues. An admission for this
  input is presented only for a lane that requested in the cycle before. It
  either retires the packet, as for a group with no enabled member, or
  gives it a fanout of 1 to 4 outputs. The sequencer's side of each lane is
  modelled as the active packet, the residue count of its current cell and
  at most one admitted packet behind it, and a packet is admitted only into
  a free place there. One accept per round, unicast or multicast, takes 1
  to 4 outputs of a lane's residue, and the dequeue that follows names the
  lane's class and the count. Admissions of other inputs may come in any
  cycle. A flush leaves every fanout alone, as for an output in no group,
  so the multicast flush counts (``xpt_row_flush_adj``) stay at zero and
  are covered only by simulation.

The proofs read the buffer's RTL with two changes, both in the harness's
script. The data memory's output is a free value, because no property reads
data. The SECDED encoders and decoders are replaced by error-free stand-ins
(dv/formal/voq/sxb_secded_ideal.sv), since the solver would otherwise spend
its time in the syndrome trees of words that are never corrupted. Every
memory starts with arbitrary contents. Uncorrectable errors, and the
never-used allocation that follows them, are therefore covered only by the
simulation tests.

The expected values come from the harness. Ghost counts follow every
unicast VOQ from commits, dequeues and splices, every multicast class from
commits and admissions, and the cells between dequeue and release. One cell
is picked freely during reset and followed from its allocation through its
packet, its queue and its read back to the free list, which is how order
and ownership are stated for every cell at once.

Each proof is a bounded model check of the depth given, in cycles from
reset, and is run as ``sby -f -d <build dir> <name>.sby`` from
dv/formal/voq/. The proofs marked unicast leave multicast out, which keeps
them fast enough to reach a cell that comes back through a read and is
offered again (step 12 of voq_cover). The others dequeue multicast cells
through the lanes. The bounded proofs run abc bmc3, which needed less CPU
time than smtbmc with yices at the same depths, and the cover run stays on
smtbmc, which reports every cover point it reaches. Every proof passed on
the RTL named at the start of this section, with the times given there.

=============================== ========================= ============ ===== ======
Property                        Harness                   Engine       Depth Result
=============================== ========================= ============ ===== ======
free-list conservation          voq_conserve              abc bmc3     15    pass
free-list conservation          voq_conserve_uc           abc bmc3     18    pass
                                (unicast)
exclusive ownership             voq_alloc (unicast)       abc bmc3     18    pass
order within a VOQ              voq_order (unicast)       abc bmc3     17    pass
multicast queue order           voq_mc_order              abc bmc3     17    pass
read and drain invariants       voq_invariants (unicast)  abc bmc3     17    pass
reachability                    voq_cover                 smtbmc yices 20    pass
=============================== ========================= ============ ===== ======

The harness assertions behind each row are these:

* voq_conserve, and voq_conserve_uc with unicast traffic only: free, queued
  and arriving cells add up to ING_CELLS in every
  cycle, flushes and reinitializations included (``a_conserve``). The free
  cells are those never used, the two offered to the ingress
  (``offer0_valid_q``, ``offer1_valid_q``), those on the free list, and
  those on their way to it: a freed cell, a returned chain and a flushed
  chain held in the splice register (``splice_pend_q``). After reset and
  after a reinitialization the never-used counter starts at 2 with cells 0
  and 1 offered. The
  packet chain, the VOQ counts and the multicast packet counts equal the
  ghost counts (``a_chain_cells``, ``a_queue_cells``, ``a_mc_packets``), a
  dequeue finds a cell (``a_deq_queued``), a flush splices exactly the
  queued cells and ends within 12 cycles (``a_flush_cells``,
  ``a_flush_bound``), ``voq_flush_cells`` reports exactly the spliced cells
  or, two cycles after a reinitialization, the cells that were in use
  (``a_flush_report``), and the
  tile is never given a third length (``a_len_slot``). With multicast, every
  multicast dequeue finds its lane active (``a_mc_deq_lane``), and a cell
  leaves the multicast count when it is read for its last output.
* voq_alloc: the watched cell is allocated only while free, never while it
  is in a packet, a queue or a read (``a_alloc_free``), and it is released
  after a read only once and only while being read (``a_release_once``).
* voq_order: a dequeue yields the watched cell exactly when its turn in its
  VOQ has come, so no cell is skipped, repeated or taken from another VOQ
  (``a_deq_order``), and a first cell exactly at a packet boundary
  (``a_deq_first``).
* voq_mc_order: an admission takes the packets of a class in commit order
  with their lengths (``a_adm_order``, ``a_adm_len``).
* voq_invariants: the cells being read match the read pipeline, a freed cell
  joins the free list within the cell time, nothing of a flushed output is
  accepted, dequeued or committed, the drain before a reinitialization is
  long enough, the tile counts equal the VOQ counts, and with unicast only
  the multicast side stays idle (14 assertions, ``a_read_count`` to
  ``a_mc_idle``).
* voq_cover: the watched cell is allocated a second time (step 6) and
  is offered again straight from a read (step 12), a flush (step
  12) and a reinitialization (step 3) find it queued, a retired
  multicast packet reaches the free list (step 6), a multicast cell
  is read for some of its outputs and kept (step 7) and the watched
  cell is read for its last output and freed (step 7), and a freed
  cell waits for the free list while an abort returns its chain (step
  12). A cell just read now goes to an offer first, so its next
  allocation comes at least a cycle later and lies beyond the 20 cycles of
  the run. The cover of a read cell (``c_reuse_read``) therefore asks for
  the offer, not the allocation, and a cell that comes back through a read
  is followed to its next allocation only by the simulation checkers.

An unbounded proof of conservation for unicast traffic was tried by
k-induction at k = 8, with the invariants of voq_invariants as its
strengthening. The base case passed and the induction step had not finished
after 20 minutes. abc pdr on conservation and on order, on an earlier form of
the harness, ran 10 minutes each without converging. We tried shorter
inductions too (smtbmc with yices, unicast traffic, the assertions of
voq_conserve_uc and voq_invariants as strengthening). Every step that failed
did so on a helper, never on ``a_conserve``:

* At k = 4 the step failed on ``a_flush_report``, then without it on
  ``a_len_slot``, whose slot counts need an invariant tying the buffer's own
  count to the harness's tiles, then on ``a_accept_enabled``, which rests on
  the harness's age counters, and then, with those left out, on
  ``a_read_count``, where a cell still being read meets a reinitialization
  that the drain rule forbids.
* At k = 6, with every helper but ``a_flush_report``, ``a_flush_bound`` and
  ``a_len_slot``, it failed on ``a_flush_port_off``: a flush walk still busy
  after the harness's flush age has run out. With ``a_flush_bound`` added
  the base case passed and the step had not finished after 32 minutes.

The walk's own counter would have to be tied to the harness's flush age, and
the read pipeline to the drain counter, before a short induction can close,
so the conservation proofs stay bounded.

The same properties are concurrent assertions of ``sxb_voq_chk``, which is
bound into every ``sxb_voq`` of tb_voq and tb_top and keeps the cells of
each VOQ in order from the chains it sees committed:

=============================== =================================================
Harness assertion               Checker assertion
=============================== =================================================
a_conserve                      a_conserve_parts, a_reinit_empty
a_flush_report                  a_reinit_count
a_flush_cells                   a_flush_chain
a_flush_bound                   a_flush_bound
a_deq_queued                    a_deq_queued
a_len_slot                      a_slots_max
a_alloc_free                    a_alloc_owned, a_drain_alloc_new
a_release_once                  a_return_once
a_deq_order                     a_deq_head, a_commit_owned
a_deq_first                     a_deq_first_cell, a_deq_boundary
a_adm_order                     a_mc_order
=============================== =================================================

The checker covers more than the harness, because it also follows
multicast cells through the lanes. A cell read for its last output, and a
chain given up by a lane, leave its multicast count when the buffer frees
them.

The buffer keeps the first flag and the reserved length of the next unicast
dequeue in one register each, taken from the row accept report.
``a_deq_reported`` checks what this rests on: the last accept report before
a unicast dequeue, with no dequeue between them, is unicast and names the
dequeued VOQ. No flush or reinitialization has to clear the register,
because a VOQ is dequeued again only after a new report. After the flag
moved from one bit per VOQ to this register, the tb_voq suite, the 57
tb_top tests at RADIX 4, 8 and 16 (with ``a_deq_reported``) and the proofs
voq_order (which holds ``a_deq_first``) and voq_invariants passed again.
The tests at RADIX 64 and the other proofs were not run again.

The checker was run in the whole tb_voq suite (and voq_radix4 on
Verilator), in top_ecc_*, top_port_disable_load_r8 and top_random_r8, and in
the port disable and multicast tests at RADIX 8. Its assertions hold in all
of them. From an uncorrectable word to the reinitialization the buffer
keeps the cells it reads out of the free list, and the checker counts them
as their own part of the conservation sum (``a_drain_window`` checks that
window against the buffer's drain flag). Planted faults on copies of the RTL (a flush that splices
to the wrong tail, a last cell whose link is always taken, a free list that
does not count allocations, a dequeue that calls every cell a first cell)
each made tb_voq fail on these assertions.

A freed cell that waits for the free list while an abort returns its chain
was reached by no test and no proof, and a fault that dropped the cell there
survived tb_voq at seed 10 and voq_conserve_uc at 17 cycles. The free list
takes one chain per cycle and the abort goes first, so the cell freed by a
read in the cycle before must wait one more cycle. tb_voq now has a step
for it. With one cell read in every cell time, it aborts a one-cell packet
(a bad TKEEP on its last beat) at each phase of the cell time in turn and
fails unless one abort met a freed cell. It then stops the dequeue and
compares the cells in use and the count of every class with its model, and
drains to an empty buffer. Every test of the tb_voq suite reaches the
collision once.

We planted the fault again as a deliberate test bug, each time on a copy of
rtl/ in the build folder with tb_voq and the checker unchanged:

======================================================= =================================
Planted fault in sxb_voq_links.v                        voq_radix4 and voq_small
======================================================= =================================
the freed cell's pending flag also clears on an abort   fail: ``a_conserve_parts``,
return (``free_taken || abort_return``)                 ``a_shadow_free``, and the
                                                        testbench's count (in voq_small 5
                                                        cells in use against 4, and a
                                                        class left holding a cell)
the freed cell is pushed without waiting for the abort  fail: ``a_conserve_parts`` and
(``!abort_return`` left out of ``free_push``)           the testbench's count
the first fault, with tb_voq as it was before the step  pass (the fault survives)
======================================================= =================================

The first assertion fires in the new step in every failing run. The product
holds no switch for either fault.

The proofs reach the case too. The freed cell now waits only when both
offers are full, since a read cell goes to an empty offer before the free
list. voq_cover shows a freed cell waiting while an abort returns its chain
at step 12 (``c_free_abort``), so a dropped cell shows in the
conservation sum a step later, within the depth of both conservation proofs.
We planted the first fault again as a deliberate test bug, on a copy of
rtl/units/sxb_voq_links.v in the build folder with the harness's
assertions as committed, and ran voq_conserve_uc on it alone with smtbmc
and yices on commit ``8c6203a``. After the move to abc bmc3 we ran the
fault again on commit ``3e4d42e`` against both conservation proofs, and
against voq_invariants, whose assertions do not see a lost cell. A second
fault, a freed cell whose pending flag clears only on an abort return,
shows that voq_invariants with abc bmc3 still fails when the buffer breaks
one of its assertions:

=================================================== ================ ============ ==================================
Planted fault in sxb_voq_links.v                    Proof            Engine       Result
=================================================== ================ ============ ==================================
``free_taken || abort_return`` for ``free_taken``   voq_conserve_uc  smtbmc yices fail: ``a_conserve`` at step 13
                                                                                  (409 s, 102 s of CPU time)
the same                                            voq_conserve_uc  abc bmc3     fail: ``a_conserve`` at step 13
                                                                                  (117 s, 49 s of CPU time)
the same                                            voq_conserve     abc bmc3     fail: ``a_conserve`` at step 13
                                                                                  (123 s, 88 s of CPU time)
the same                                            voq_invariants   abc bmc3     pass (the fault survives)
``free_taken && abort_return`` for ``free_taken``   voq_invariants   abc bmc3     fail: ``a_free_pend_phase`` at
                                                                                  step 14 (61 s, 43 s of CPU time)
none                                                every proof      as committed pass (see the table of the proofs)
=================================================== ================ ============ ==================================

The flush checks of the sequencer were tried the same way. Each fault below
is a deliberate test bug in a copy of rtl/ taken at commit ``e92108e`` in
the build folder, run on the simulator with the testbench and checkers of
that commit, unless the row names older ones (those of ``d7e65cf``). The
product holds no switch for any of them.

================================== ============================== ============================================
Planted fault in sxb_seq_flush.v   Tests                          Result
================================== ============================== ============================================
PURGE waits for no other output    the four                       pass (the fault survives). ``FLUSH_DONE``
                                   ``top_purge_reenable_*``, test waits 27 cycles for the port's own output,
                                   and checkers of ``d7e65cf``    after the purges are over.
the same                           the same, test of ``d7e65cf``  pass
                                   with the new checkers
the same                           the same, new test with the    pass. No new cell meets a purge.
                                   checkers of ``d7e65cf``
the same                           the same, as committed         fail in every round: ``a_done_after_purges``
                                                                  and ``a_flush_done_bound`` (86 cycles
                                                                  against 81 at RADIX 8, 102 against 97 at
                                                                  RADIX 16, with ``k`` 1 because the done
                                                                  comes before the pass is over)
done ``CELL_BEATS`` cycles late    ``top_purge_reenable_r8``,     three fail on ``a_flush_done_bound`` (84
                                   ``top_port_disable_r8``,       against 81, and 103 against 101 at RADIX
                                   ``top_port_disable_two_r8``,   16). ``top_port_disable_two_r8`` passes
                                   ``top_port_disable_two_r16``   (87 against 89, and 95 against 125).
PURGE ends 32 cycles late          the same four                  all four fail on ``a_flush_done_bound``
                                                                  (86 against 81 at ``k`` 1, 150 against 125
                                                                  and 178 against 155 at ``k`` 2)
================================== ============================== ============================================

In the first fault ``purge_busy`` is tied low, so PURGE ends in the cycle
after the strobes. In the last, PURGE ends 32 cycles after the first cycle
in which the flags it waits for are low.

Not covered yet
---------------

tb_top reaches the memories of an input by the paths given in Error
injection. Each path is a macro (``SXB_TB_DATA_RAM``, ``SXB_TB_HDR_RAM``,
``SXB_TB_LINK_MEM``, ``SXB_TB_PKT_LEN_MEM``, ``SXB_TB_PKT_NEXT_MEM``,
``SXB_TB_MC_REC_MEM``, ``SXB_TB_MC_NEXT_MEM``), so a changed build can set
it on the command line. The memory tests of the suites run at RADIX 8,
apart from one seed of the cell-link case at RADIX 4
(``top_ecc_link_double_r4_s310``), where blocking the output takes every
input. Weighted class service at a shared output is checked only through
the matcher.

Running
-------

``make test T='top_*'`` runs this suite on the simulator and
``make test T='top_*' SIM=verilator`` on Verilator. A name given to ``T``
that matches no test fails.

On Verilator the runner first groups the selected tests by build: the
testbench, its file list, its parameters and the build options. Each build
is made once, in a step of its own with a limit of 3,600 s
(``--build-timeout``), and the tests that share it then run under their own
limits (600 s unless the suite line sets ``+timeout_s``). At most two builds
run at once, because a build of tb_top can take 3 to 4 GB, and they share
the cores that the runner may use (``-j``, counted from its CPU affinity, so
that ``taskset`` narrows it). A build's tests start as soon as it is made. A
build that fails or runs out of time fails every test that needs it, and its
log is in the build folder under ``build/test/verilator/``. The simulator
has no build step. It keeps its compiled work in ``build/test/sim_cache``
and compiles whenever a test finds nothing there, so tests of one testbench,
file list and parameter set that start together would each compile the same
design. The runner therefore groups the tests as it does for Verilator and
lets one test of each group run alone. The others of that group start once
it has ended, whatever its result, and find its compile in the cache.

The runner starts the tests in the order of their time limits, longest first
(a test held back behind the first of its group is passed over until that
one ends), and keeps the tests that run at once within a memory budget. A
suite line gives a test's peak memory in GB with ``+mem_gb`` (0.5 GB when it
gives none), and a test waits while its memory does not fit beside the tests
already running. The budget is ``MEM_GB``, or what the machine has available
when the runner starts, less 1 GB. A test larger than the budget runs alone.
The RADIX 64 and 128 runs carry their figure, so a smaller CI machine, or
one shared with other work, runs fewer of them at once rather than running
out of memory.

Every ``PASS``, ``FAIL`` and ``BUILD`` line gives the wall time and the CPU
time of its command, the processes it started included. The runner also
writes ``cpu.tsv`` to the output folder (``build/test/cpu.tsv`` for
``make test``), one row per test and build with its group, result, start,
wall time and CPU time. The CPU time of a test that runs out of time is read from its
processes just before they are killed.

We measured the suites with ``JOBS=2`` on two cores of the shared machine
(``taskset``), on the 247 tests below RADIX 64. RADIX 64 is the default of
most testbenches, so the 35 tests that set no smaller one were not run. The
selection has 63 builds, and in neither run did two tests of one build run
side by side. The compiles of 61 of them took 153 s of CPU time in all,
measured as a first run of their shortest test from an empty cache less a
second run from the full one (the builds of ``top_dr_jumbo_last2_r8`` and
``_r16`` were not measured this way). In one run the tests took 4,231 s of
CPU time and 46 minutes. There ``top_dr_jumbo_last2_r16`` ran out of its
1,800 s after the simulator had restarted it twice (1,273 s of CPU time),
and ``top_port_disable_two_r16`` restarted too and took 470 s. In a second
run neither restarted (249 s and 25 s), and the tests took 2,590 s and 23
minutes. The simulator already sizes its compile threads by the cores it may
use, and capping them at one saved no CPU time on two cores (the CI section
below gives what it saves on eight).

With the build step, ``make test SIM=verilator T='voq_*,egr_*'`` made 24
builds and passed its 25 tests in 11 minutes with ``JOBS=2`` on the shared
machine, and ``top_random_r8`` passed after a build of 1,458 s. The same
tests pass on the simulator.

A build of tb_top spends most of its time in the C++ compiler, which
Verilator runs at ``-Os``. ``VERILATOR_CXX_OPT=-O0`` on the make command line
compiles without optimization, as the coverage builds do. On the loaded
shared machine the build of ``top_dw256`` took 3,293 s at ``-Os``, the RADIX 16
build did not finish within its 3,600 s, and the builds with 4 beats per
cell took 1,003 s and 1,021 s at ``-O0``. The tests run slower from such a
build (``top_cb4_it1`` took 27 s and ``top_cb4_it2`` 38 s).

Every testbench builds on Verilator at RADIX 4 to 16, which is where line
and branch coverage is measured (see Coverage). The random start of
``top_rand_init_r8`` needs a simulator option, so its file list
(tools/top_rand_init.f) lives with the tool settings and Verilator cannot
read it. ``top_rand_init_r8_vl`` runs the same test from dv/tb/top.f and
takes its random start from ``+verilator+rand+reset+2``. On the simulator it
is an ordinary random test.

CI
~~

``.ci/run`` installs what the machine lacks and then starts one
``make -j N ci``, where N is the number of cores it may use (``nproc``, so
``taskset`` narrows it). Each step (formal, test, coverage, lint, elab and
mutants) is a goal of that make and writes ``build/ci_<step>.log``, and a
line per step gives its result and the second it ended. The logs are
printed after the last step, followed by the closing line of ``make test``.

The steps share the jobserver of that make. A step's own sub-make takes no
``-j`` of its own under it, and the test runner takes a token from the
jobserver for every build or test beyond its first, so N jobs run at once
across all the steps, however they overlap. A proof, test or lint check
therefore starts only when a core is free, and its time limit runs from
its own start. We used to start lint, the 14 proofs and elaboration beside
coverage, and on two cores four proofs then ran out of their 3,600 s. The
steps whose single jobs are longest start first (the proofs, longest first,
and the tests, which start with the RADIX 128 and 64 runs), and the
mutants follow the tests, whose logs on the unchanged RTL are their
baseline. The tests may hold all but 8 GB of the memory available when CI
starts (``MEM_GB``, at least 12 GB), which leaves room for the jobs of the
other steps.

We rehearsed CI on commit ``63fc943`` from a fresh clone with an empty
HOME on two cores (``taskset -c 0,1``, so ``nproc`` gave 2), while the
other six cores ran a few top-level tests at RADIX 8 and 16. It passed
every step, with 301 tests passed and none failed, in 5,223 s. The table
gives the second each step ended and its CPU time where the step gives it
(the proofs' lines, the runners' ``cpu.tsv`` and the mutants' rows).

========= ======== ========== ============================================
Step      Ended    CPU time   Jobs
========= ======== ========== ============================================
formal    2,226 s  2,176 s    14 proofs, the longest 377 s
test      4,106 s  4,225 s    301 tests, ``sched_r128_random_long`` 604 s
coverage  4,914 s  2,527 s    9 builds (tb_top at RADIX 8 510 s), 53 tests
elab      4,955 s             39 s after it started
lint      5,009 s             135 checks, format and file lists
mutants   5,220 s  396 s      30 rows, baseline taken from the tests' logs
all       5,223 s
========= ======== ========== ============================================

The earlier rehearsals on commit ``5398501``, with 282 tests, took 4,433 s
on two cores (cores 0 and 1 alone, through a cpuset) and 2,105 s on eight.

On all eight cores that run was over its aim of half an hour. The
steps ended at 56 s (elab), 1,002 s (lint), 1,044 s (formal), 1,759 s
(coverage), 2,006 s (test) and 2,104 s (mutants), and the whole run used
16,581 s of CPU time, almost twice as much as on two cores. Most of the
difference is the simulator: the tests took 8,308 s of CPU time against
3,531 s. The simulator sizes its helper threads by the cores it may use,
and on eight cores they cost far more CPU time than they save. Three runs
of ``top_random_r8`` from a full compile cache took 16 to 21 s of user
time and 5.6 to 6.4 s of wall time on eight cores, and 2.6 to 3.7 s and
1.7 to 2.4 s with ``--build-threads 1`` on the simulator's command line.
On two cores the two forms took the same time (2.4 to 5.2 s of user time).
That option is not yet in tools/tools.mk. Also note that the test runner
asks the jobserver for a token once a second, while the sub-makes of the
other steps wait on it, so on many cores the tests get fewer jobs than the
other steps and end last.

Before these changes the same run on two cores, on commit ``3e4d42e``,
took 7,197 s and failed, because four proofs ran out of their 3,600 s
beside everything else. It used 12,318 s of user CPU time. What saved the
most: proofs that no longer wait beside other work, the engines chosen per
proof (2,605 s against 3,606 s with the earlier engines, each proof alone
on the busy machine), one coverage build per testbench that counts every
kind at once (2,576 s against 3,273 s in a run of each form on the busy
machine), and a mutants' baseline read from the tests' logs. The CPU times of the proofs and tests also come out lower on
a machine with few other jobs than in the figures measured beside other
work (Formal, and the runner figures above).

Verilator in CI
~~~~~~~~~~~~~~~

CI runs every suite on the simulator, and on Verilator the tests of the
coverage run (dv/coverage/tests.txt, described under Coverage). These build
each unit testbench and tb_sched once at RADIX 4 and tb_top once at RADIX 8,
and every test of the list runs on one of those builds, so the coverage run
is also CI's Verilator run. The other Verilator builds stay outside CI
because of their C++ compile times, and are run with
``make test SIM=verilator`` before a release.

Verilator sweep
~~~~~~~~~~~~~~~

The last sweep ran every test at RADIX 4 to 16 (and the RAM tests, which
have no RADIX) on Verilator 5.052, 79 tests in all. Each build was made
before its tests, which the runner now does by itself. 69 passed,
one failed, one did not build, and 8 were not run because their builds had
not finished on the shared machine when the sweep was stopped.

============== ===================================================== ===========
Testbench      Tests                                                 Result
============== ===================================================== ===========
tb_ram_secded  ram_secded, ram_secded_seed7                          pass
tb_csr         csr_radix4, csr_radix8, csr_radix16                   pass
tb_egr         egr_r4, egr_layout, egr_r16_vl                        pass
tb_voq         voq_radix4, voq_layout, voq_r16_vl                    pass
tb_seq_smoke   seq_smoke_r4, seq_smoke_r8, seq_smoke_r16,            pass
               seq_smoke_layout
tb_xpt_smoke   xpt_smoke_r4, xpt_smoke_r8, xpt_smoke_nc1,            pass
               xpt_smoke_nc8, xpt_smoke_it1, xpt_smoke_cb4,
               xpt_smoke_cb16
tb_sched       the other 27 tests at RADIX 4 to 16                   pass
tb_sched       sched_back_to_back_it1                                fails, as
                                                                     on the
                                                                     simulator
tb_top         top_random_r4, top_fairness_r4, top_small,            pass
               top_layout, top_nc1, top_nc8, top_dw64, and the 13
               tests at RADIX 8 with the default parameters,
               top_rand_init_r8_vl included
tb_top         top_rand_init_r8                                      does not
                                                                     build
tb_top         top_random_r16, top_fairness_r16, top_dw256,          pass
               top_cb4_it1, top_cb4_it2, top_cb16_it1, top_cb16_it8
tb_top         top_throughput_r16                                    pass, past
                                                                     its limit
============== ===================================================== ===========

The sweep ran before the register block's checker gained its two
assertions on events that meet a clear. The simulator runs include them.
The tests of the last two rows ran later, on the RTL and testbench of this
release, from ``-O0`` builds but ``top_dw256`` (``-Os``):

================== ========= ======== ======
Test               Build     Build s  Run s
================== ========= ======== ======
top_dw256          ``-Os``   3,293    6
top_cb4_it1        ``-O0``   1,003    27
top_cb4_it2        ``-O0``   1,021    38
top_cb16_it1       ``-O0``   806      21
top_cb16_it8       ``-O0``   796      15
top_random_r16     ``-O0``   773      53
top_fairness_r16   ``-O0``   773      23
top_throughput_r16 ``-O0``   773      1,707
================== ========= ======== ======

``top_throughput_r16`` simulates 22,000 cell times of traffic (177,569
cycles) and ran out of its 900 s limit in ``make test`` on the ``-O0``
build. Run again from the same build without the limit, it passed in
1,230 s of CPU time (1,707 s on the clock). The worst output delivered
0.9995 of its offered cells, and the matching was maximal after four
iterations in 99.98% of the measured cell times (0.52%, 54.40% and 97.36%
after one to three). The figures differ a little from the simulator's,
because the two draw different random traffic from the same seed.


``make test-long`` runs the suites in dv/tests/long_*.txt, which CI does not
run. ``top_mc_load_r64`` is there: the mixed multicast load of the default
build with 12 packets per input took 768 s and 1,105 s in two runs on a
shared machine, more than a ten-minute CI allows beside the other tests.

Time of the large runs
~~~~~~~~~~~~~~~~~~~~~~

On the simulator the RADIX 64 and 128 runs take most of the suite's wall
time. We timed ``top_fairness_r64``, and the same test at RADIX 16 and 32,
from the CPU time of each run and, at RADIX 64, a sample of its CPU time,
memory and log every 5 s. The shared machine was heavily loaded, so only runs
made side by side compare closely. ``sched_r128_random_long`` was timed only
through its compile, which we stopped after 653 s of CPU time, before the
first cycle, when it held 11.3 GB and the shared machine was running short
of memory. Most of the 842 s it took in the last CI rehearsal is therefore
compiling.

A RADIX 64 run of tb_top spends about 67 s of CPU time compiling before its
first cycle. In four of our six runs of the whole testbench the simulator
then reported an internal fault a few cycles in and started the run anew
twice (the notes ``starting anew`` in the log, the second ``at level 5``),
compiling the build again, so the real run began after about 120 s. The
same command line restarted in one run and not in another, and we saw no
restart at RADIX 16 or 32, nor in four runs at RADIX 64 with the checkers,
the tile and grant arbiter checkers or the matcher's per-cycle work left
out. A run that restarted leaves no reusable entry in the compile cache. In
CI ``top_fairness_r64`` starts after ``top_random_r64``, whose build it
shares, and ``top_latency``, which sets no RADIX, is a group of its own. A
run without the restart peaked at 4.3 GB of memory, one with it at 2.3 GB.

Most of the time is simulation of the design and its bound checkers. At
RADIX 32 the fairness test takes about 8 ms per cycle, at RADIX 64 about
170 ms. At RADIX 32 it took 84 s of CPU time in all, 40 s without the
checkers and 66 s without the tile and grant arbiter checkers, in runs made
one after another from an empty cache. Leaving out the matcher's per-cycle
work saved no measurable time, and the scoreboard and the test sequence do
work in proportion to RADIX per cycle. Two options of the simulator did not
help: ``--threads 4`` made the RADIX 32 run slower (354 s against 300 s side
by side) and turning its run-time checks off changed nothing.

What we cut is the end of ``top_fairness_r64``. After the window check the
test drains every cell still queued through the one output, one per cell
time, and then reads the statistics. With three cells queued per input the
drain alone was 192 cells, 1,536 cycles. At RADIX 64 an input is served once
every 64 cell times, far longer than it takes to queue its next cell, so one
queued cell keeps every input backlogged. The test now queues one cell per
input and warms up over 64 cells instead of 128. The window check still
covers 128 cells, and the run passed with no bad window. The two runs of
the table did not restart and ran one after the other at a load average of
about 40. Two earlier runs that did restart, at different loads, took
1,092 s of CPU time before the change and 631 s after it.

====================================== ================ ================
Run                                    Before           After
====================================== ================ ================
``top_fairness_r64``, cycles           4,351            2,815
``top_fairness_r64``, CPU time, wall   797 s, 825 s     584 s, 468 s
Same change at RADIX 32, side by side  21.2 s CPU time  14.9 s CPU time
                                       (2,559 cycles)   (1,791 cycles)
====================================== ================ ================

The suites give the peak memory of each large run with ``+mem_gb``: 4.5 GB
for a RADIX 64 run of tb_top (4.3 GB measured), 3 GB for the array at
RADIX 64 (2.7 GB seen in a run) and 12 GB for the array at RADIX 128, which
held 11.3 GB when its compile was stopped. Other tests count as 0.5 GB. All
the large runs together would need 28.5 GB, more than a machine of 24 GB
has. With a budget of 22 GB the array at RADIX 128 starts with the two
RADIX 64 tests of 2,700 s, and the other large runs and part of the small
ones wait until one of them ends, which lengthens CI but keeps it out of
swap.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL, toggle
coverage of the modules that hold only continuous assignments, and the hits
of the cover points, on Verilator 5.052, because the simulator counts
none of them. It builds every testbench that the chosen tests need once,
with ``--coverage-line --coverage-toggle --coverage-user``, through the
runner's build step. It then runs every test named in dv/coverage/tests.txt
or dv/coverage/toggle_tests.txt once, from its suite line (so on its fixed
seed), into ``build/coverage/tests``. The data of the tests of tests.txt is
merged with ``verilator_coverage`` into ``build/coverage/merged.dat``, and
the line and branch figures of each RTL file and in total are printed
against the target of 90% for each. Only the design is counted.
dv/coverage/coverage.vlt turns coverage off in the testbenches, the model,
the checkers, the BFMs and the RAM models.

Verilator places a point on every statement block, ``case`` item and arm of
an ``if`` or ``?:``, in every instance of every build. We merge the points of
all instances and parameter sets by their place in the source, so a point
counts as hit when any instance hit it in any test. The figures are then:

* lines: the source lines that a point spans, each hit when a point that
  spans it was hit;
* branches: the arms of every ``if`` (with the ``else`` that Verilator adds
  when none is written) and of every ``?:``. A ``case`` item counts as a
  line, not as a branch.

A continuous assignment without ``?:`` carries no point, so it is in neither
figure. That leaves out the whole of ``sxb_top.v``, the Brent-Kung prefix
(``sxb_bk_prefix.v``) and the SECDED coders (``sxb_secded_enc.v``,
``sxb_secded_dec.v``), so we count toggles of those four files instead.
Verilator places two points on each bit of each signal up to 4,096 bits
wide (wider than its default of 256, so the flattened port buses of the top
count too), one for a rise and one for a fall. A control file can only turn
every kind of coverage on or off together, and toggles counted in every file
made the tests two to four times slower. So make writes
``build/coverage/toggle_off.vlt``, which turns coverage off on each line of
the other RTL files and of the cover points that declares a signal at module
level and holds nothing else. Such a line carries no line or branch point,
and declarations inside a procedure or function are left alone, because
they count among the lines of their block. A few toggles of other files are
still counted (signals declared with an assignment), and the report drops
them. The toggle figures come from the tests of
dv/coverage/toggle_tests.txt only, whose data is merged into
``build/coverage/toggle.dat``. We merge the points by declaration, bit and
direction over all instances and builds. Each of the four files must reach
90% of its toggle points on its own.

The run writes the uncovered lines, branch arms and toggle points to
``build/coverage/uncovered.txt``, largest block of lines first.

``make coverage`` fails when a build or a test fails, a test leaves no data,
the merge fails, a line of the data or of the exclusions cannot be read,
an exclusion no longer holds its text or matches no point, the total line
or branch figure is below 90%, a cover point of dv/coverage/sxb_cover.sv
is missed or not built, or a toggle figure is below 90% or has no points.
The data of a failed test is left out, and the figures of the others are
printed before the target fails. The line or branch figure of a single
file below 90% is printed as a ``MISS`` line and does not fail the target.
Each such miss is listed in the known issues.

A subset runs from a list of its own in the same form, for example
``make coverage COV_TESTS=build/voq_tests.txt COV_DIR=build/coverage_voq
COV_SCOPE=subset`` with ``voq_radix4`` as its only line. The figures then
hold only what those tests reach, and the files that no test of the subset
builds are printed as misses. ``COV_SCOPE=subset`` has the line and branch
totals below 90% and the missed cover points printed as ``MISS`` lines too,
where the default ``COV_SCOPE=full`` fails on them. A subset still fails on
an exclusion in a file that none of its tests builds, because that
exclusion matches no point, so the example fails on the exclusion of
``sxb_seq_adm.v``.

The coverage builds compile their C++ at ``-O0``. The test sequence of
tb_top becomes one coroutine of about 150,000 lines, which took more than
five CPU minutes to compile at ``-Os`` and 45 s at ``-O0``. The tests run
slower: ``top_random_r8`` took 7 s from the ``-Os`` build of ``make test``
and 25 to 66 s in the coverage runs, which also count coverage, under
different loads. We also tried ``-O1`` (``COV_CXX_OPT=-O1``). The C++ of
tb_sched took 316 CPU seconds against 61 s at ``-O0``, and its 11 tests
saved 2 s between them. The C++ of tb_top had used 1,091 CPU seconds, more
than twice its 454 s at ``-O0``, when we stopped it with two of its files
still compiling. All 34 tests of tb_top take about 930 CPU seconds at
``-O0``, so faster tests could not repay the build, and we kept ``-O0``.

Tests of the run
~~~~~~~~~~~~~~~~

The run needs one build per testbench and parameter set, and the C++ of a
build that holds the tile array takes minutes, so the tests are chosen to
share eight builds:

============== ========== ====================================================
Testbench      Build      Tests
============== ========== ====================================================
tb_ram_secded  default    ram_secded, ram_secded_no_hold
tb_csr         RADIX 4    csr_radix4
tb_egr         RADIX 4    egr_r4
tb_voq         RADIX 4    voq_radix4
tb_seq_smoke   RADIX 4    seq_smoke_r4
tb_xpt_smoke   RADIX 4    xpt_smoke_r4
tb_sched       RADIX 4    the 10 tests of the CI subset on Verilator and
                          ``sched_hold_round``
tb_top         RADIX 8    34 tests: random traffic, drops and occupancy,
                          multicast, port disable and flush, reinitialization
                          and memory errors but the known failures, holds,
                          reset and random start, and registers
============== ========== ====================================================

The toggle figures come from 14 of these tests, listed in
dv/coverage/toggle_tests.txt. They are ``ram_secded`` and
``ram_secded_no_hold``, whose testbench holds the coders at eight widths from
8 to 256 bits, and twelve tests of tb_top that between them send random and
multicast traffic, rewrite groups, drop, disable a port under load, reset in
mid-traffic, access the registers and inject memory errors. Each of the
twelve adds toggles of the top that the others miss. The other tests of
tb_top would add toggles too, so their data is kept out of the toggle
figures to hold them to the list. A test in toggle_tests.txt that is not in
tests.txt runs as well, and its data goes into the toggle figures only.

Run time
~~~~~~~~

The table gives the CPU time of each build (Verilator and its C++ compile)
and of the tests, measured with ``make coverage JOBS=2`` on two cores of the
shared machine. Before is commit ``3e4d42e``, where a line run and a toggle
run each made their own builds and the twelve toggle tests of tb_top ran
twice. After is the run described above.

============== ========== ================ ==========
Testbench      Build      Before (s)       After (s)
============== ========== ================ ==========
tb_ram_secded  default    50 (line),       51
                          53 (toggle)
tb_csr         RADIX 4    51               41
tb_egr         RADIX 4    36               44
tb_voq         RADIX 4    85               74
tb_seq_smoke   RADIX 4    42               36
tb_xpt_smoke   RADIX 4    231              89
tb_sched       RADIX 4    73               86
tb_top         RADIX 8    640 (line),      513
                          610 (toggle)
All builds                1,871            934
All tests                 1,259            1,325
make coverage             3,273            2,576
============== ========== ================ ==========

The last row is the CPU time of the whole target, with the merges and the
report. Most of a build is C++. The build of tb_top spends 210 s in
Verilator and 303 s compiling. Before, each build compiled with four jobs
from the runner, so up to eight compilers of up to 2 GB each shared two
cores, and the target spent 584 s in the kernel against 48 s now. The tests
of tb_top now take 37 s each on average against 27 s on the line build,
because every test counts toggles of the top and the prefix, and 1,253 s
in all against 1,211 s for the line and toggle runs together. The target
took 1,464 s of wall time after. The run before took 1,981 s, but it had
more than two cores for part of that time, so the two are not compared.

Results
~~~~~~~

The figures below come from a run of ``make coverage`` with two jobs on
the loaded shared machine, on the RTL of commit ``f76b8d1``. All 52 tests
of the line run and all 14 of the toggle run passed, and the target was
met. The run took 1,009 s. Its line builds were kept from the run before,
and the toggle build of tb_top was made again beside the line run (751 s).
Every line, branch and cover point figure came out equal to the run before
that (six jobs, 602 s, on the RTL with the held first cell of the lane 1
admission candidate). An earlier toggle list with other tests of tb_top
left ``sxb_top.v`` at 89.7% and failed the target.

On the RTL of commit ``3e4d42e``, the shared builds gave the same line,
branch, toggle and cover point figures as the separate line and toggle
builds, file by file, and the same list of uncovered lines, arms and toggle
points. All 52 tests passed and ``make coverage`` passed, with
``sxb_bk_node.v`` and ``sxb_seq_sum.v`` printed as misses because they carry
no point in either run. Those figures come from later RTL than the tables
below (``sxb_top.v`` reached 20100/22046 toggle
points, 91.2%, and the total 2634/2634 lines and 1093/1094 branches).

========================= ================= ===============
RTL file                  Lines             Branches
========================= ================= ===============
sxb_ing.v                 122/122 100.0%    54/54 100.0%
sxb_voq_read.v            66/66 100.0%      24/24 100.0%
sxb_voq_queue.v           135/135 100.0%    44/44 100.0%
sxb_voq_ecc.v             70/70 100.0%      14/14 100.0%
sxb_voq_links.v           135/135 100.0%    40/40 100.0%
sxb_voq.v                 52/52 100.0%      20/20 100.0%
sxb_xbar.v                46/46 100.0%      18/18 100.0%
sxb_egr.v                 260/260 100.0%    122/122 100.0%
sxb_csr_grp.v             51/51 100.0%      30/30 100.0%
sxb_csr_stats.v           22/22 100.0%      10/10 100.0%
sxb_csr.v                 244/244 100.0%    97/98 99.0%
sxb_egr_tx.v              142/142 100.0%    54/54 100.0%
sxb_voq_mc.v              237/237 100.0%    92/92 100.0%
sxb_ram_sp.v              15/15 100.0%      10/10 100.0%
sxb_tile.v                198/198 100.0%    82/82 100.0%
sxb_garb.v                70/70 100.0%      44/44 100.0%
sxb_aarb.v                16/16 100.0%      10/10 100.0%
sxb_xpt.v                 169/169 100.0%    70/70 100.0%
sxb_seq_adm.v             73/73 100.0%      22/22 100.0%
sxb_seq_col.v             86/86 100.0%      50/50 100.0%
sxb_seq_pick.v            2/2 100.0%        4/4 100.0%
sxb_seq.v                 62/62 100.0%      14/14 100.0%
sxb_seq_flush.v           54/54 100.0%      20/20 100.0%
total                     2327/2327 100.0%  945/946 99.9%
========================= ================= ===============

Both totals and every file's figures meet the target of 90%. The one
branch not reached is the ``else`` of an APB access in ``sxb_csr.v``
(line 277) that is neither starting, waiting for a statistics read nor
done.

The toggle figures of the four files, counted as described above, are:

========================= =================
RTL file                  Toggle points
========================= =================
sxb_top.v                 19966/21894 91.2%
sxb_bk_prefix.v           2624/2624 100.0%
sxb_secded_enc.v          550/550 100.0%
sxb_secded_dec.v          1582/1582 100.0%
========================= =================

Every file meets the target of 90%. The toggles of ``sxb_top.v`` that no
test reaches are mostly high bits of fields that the tests keep small.
They are the live flags of most of the 256 groups (368 points), the
addresses of the memory error logs (259), the groups and classes of
multicast admissions (184), the upper bits of ``m_axis_tdest`` (80), the
flush adjustments of the rows (74), and the class weights and thresholds
(117). ``top_port_disable_load_r8`` alone reaches 88.1% of the points.

Exclusions
~~~~~~~~~~

dv/coverage/exclusions.txt holds every exclusion with its reason. Each names
a file and optionally a range of lines with the text expected on the first,
so an exclusion cannot move onto other code. There are four, and none of
them is a toggle:

================================== ==========================================
Excluded                           Reason
================================== ==========================================
sxb_secded_fn.vh                   constant functions that size the SECDED
                                   masks at elaboration
sxb_param_check.v                  parameter check at elaboration
sxb_seq_adm.v, lines 107 to 112    constant function that sets a localparam
sxb_voq_mc.v, lines 569 and 570    the one-cell arms of the second slot of a
                                   lane's queue of chains to free, which only
                                   a packet that lost its last output reaches
================================== ==========================================

The last one is the only simulated logic excluded. A flush frees a single
cell of a lane only in the cycle after it applies its counts, as the lane's
first chain of that flush. A chain takes the second slot only while another
waits for the free list, which takes a few cycles, and flushes are a whole
pass apart.

Cover points hit
~~~~~~~~~~~~~~~~

Every cover point was hit:

===================== ====== ==================================================
Cover point           Hits   Tests that hit it, among others
===================== ====== ==================================================
c_drop_runt           8      top_drops_r8, top_rand_init_r8_vl, top_random_r8,
                             top_regs_r8
c_drop_giant          3      top_drops_r8, top_random_r8, voq_radix4
c_drop_keep           20     top_drops_r8, top_rand_init_r8_vl, top_random_r8,
                             voq_radix4
c_drop_dest           80     top_disable_arriving_r8, top_disable_mc_only_r8,
                             top_drops_r8, top_multicast_r8
c_drop_class          15     top_drops_r8, top_rand_init_r8_vl, top_random_r8,
                             voq_radix4
c_drop_thresh         35     top_drops_r8, top_hold_round_r8,
                             top_occupancy_b2b_r8, top_occupancy_edges_r8
c_drop_nobuf          454    top_drops_r8, top_group_rewrite_r8,
                             top_mc_load_r8, top_multicast_r8
c_drop_disabled       136    top_disable_arriving_r8, top_drops_r8,
                             top_port_disable_load_r8, top_port_disable_r8
c_tready_low_odd      104    top_port_disable_r8, voq_radix4
c_hold_reserved       56,299 sched_class0_reserve, sched_hold_round,
                             sched_jumbo_hold, sched_r4_random
c_mc_admission        1,377  sched_mc_class0, sched_mc_turns, seq_smoke_r4,
                             top_disable_mc_member_r8
c_mc_retired          25     seq_smoke_r4, top_disable_mc_only_r8
c_adm_hold            422    seq_smoke_r4, top_disable_mc_only_r8,
                             top_ecc_hdr_double_r8, top_ecc_hdr_single_r8
c_maximal_after_1     25,342 sched_back_to_back, sched_class0_reserve,
                             sched_class_weights, sched_class_weights_311
c_maximal_after_2     4,161  sched_class0_reserve, sched_hold_round,
                             sched_jumbo_hold, sched_pointers
c_maximal_after_3     196    sched_r4_random, sched_r4_random_seed7,
                             top_group_rewrite_r8, top_multicast_r8
c_maximal_after_4     3      sched_r4_random_seed7
===================== ====== ==================================================

The figures come from the run above. Two points are
thin. A matching that needs all four iterations was seen in three cell
times of one test, and TREADY refused after an odd packet was seen at the
top only in ``top_port_disable_r8``.

Not measured
~~~~~~~~~~~~

* Expression and state machine coverage, and toggles outside the four files
  named above.
* Continuous assignments without ``?:`` in every other file, which carry no
  point.
* The builds that the run does not make: RADIX 16 and 64, DATA_W 64 and 256,
  CELL_BEATS 4 and 16, one and eight classes, and one or two iterations.
  Code inside a ``generate`` branch that only those build is in no figure.
* The tests of the run that fail (above), the tests in
  dv/tests/known_fail.txt, and every test not named in dv/coverage/tests.txt.

Lint
----

``make lint`` checks the formatting of every RTL and checker file with
Verible, checks that the file lists hold every RTL file once, and reads the
shipped builds and every module alone with Verilator (``--lint-only -Wall``
with rtl/lint_waivers.vlt) and slang (``-Werror``). That is 66 Verilator and
69 slang checks. Each check writes its own log and an ``.ok`` mark under
``build/lint/``, and a failed check prints the first lines of its log.

The checks run ``LINT_JOBS`` at a time, which is ``JOBS`` (all cores by
default) but at most one job per 4 GB of available memory. In CI they take
their jobs from the jobserver of ``make ci`` instead, and the memory cap
does not apply there. The largest
check held 3.3 GB (slang on the array at RADIX 128). The 19 checks of 10 s
or more took 1,106 s of the 1,182 s of CPU time, so ``LINT_FIRST`` in the
Makefile starts them first, longest first, and the short ones fill the
gaps at the end. In the order of their definitions the longest check, the
array at RADIX 16, started near the end and ran alone for most of its time.
The table gives the longest checks, from the run before the change.

======================================== ========
Check                                    CPU time
======================================== ========
Verilator, ``sxb_xpt`` at RADIX 16       223 s
Verilator, ``sxb_top`` at RADIX 16       157 s
Verilator, ``sxb_top`` with 8 classes    148 s
Verilator, 11 other RADIX 8 builds       38-56 s each
slang, ``sxb_xpt`` at RADIX 128          23 s
======================================== ========

With ``JOBS=2`` on the shared machine (load average 15 to 38 on eight
cores) ``make lint`` took 1,327 s of wall time and 1,191 s of CPU time in
the order of the definitions, and 695 s and 1,057 s with ``LINT_FIRST``. The
checks are the same, and we put the difference in CPU time down to the load
of the machine.

Mutants
-------

``make mutants`` checks that the tests notice small faults in the RTL. Each
row of dv/mutants/table.tsv is a one-line fault (file, line, old text, new
text) and names the test that must catch it. The fault is applied to a copy
of rtl/ under ``build/mutants/``, and the test runs on that copy. Every test
named in the table must first pass on the unchanged RTL, or its rows count
as errors. A fault is killed when its test fails a check or an assertion or
is stopped by the testbench's cycle watchdog. A fault that does not build,
or whose test runs out of wall-clock time, is not killed.

The baseline can come from ``make test``. When that ran earlier in the same
build folder, dv/mutants/baseline.py takes a test's log in ``build/test`` as
its pass if the log is newer than every file under rtl/, dv/ and tools/ and
the Makefile, was written by the same command line, seed and suite line, and
holds ``TEST PASSED`` and no error or failure line. Every other test of the
table runs in one ``make test``, so ``make mutants`` on its own still runs
its whole baseline. The runner writes no exit status into the log, which is
why a log with any error line is refused even when it ends in a pass (the
simulator exits non-zero only after one). A run with a build step
(``SIM=verilator``) always runs its baseline again.

Each row is a goal of a sub-make, which runs ``MUTANT_JOBS`` of them at a
time (``JOBS`` by default) or, in CI, as many as the jobserver of
``make ci`` has free. The longest rows
start first, by the seconds that dv/mutants/times.tsv gives for a past run. A
row that file does not list starts before all others. Each run writes its own
times to ``build/mutants/times.tsv``, which is copied over the committed file
when the table changes. The long rows are faults that make their test report
errors for the rest of its run (m039 and m002 took 80 s to 175 s in our
runs), and m039, the last row of the table, ran alone at the end when the
rows started in table order.

Each copy of the RTL gets the baseline's compile cache as hard links, and the
simulator then reuses the part of the build that the fault leaves unchanged.
It replaces a cache entry by writing a new file, so the baseline's entries
stay as they were. On ``top_random_r4`` with m001 the run took 17 s of CPU
time from an empty cache, 11 s from the baseline's cache and 1 s from its own
finished entry, and printed the same log in all three.

dv/mutants/draw.sh draws the lines with ``shuf`` from a random stream made
from a seed, half from control lines (conditions and the valid, ready,
pending, busy, done, state and enable signals) and half from datapath lines,
outside the reset branches. Each line gets the first of a fixed list of
operators (compare, logic and arithmetic swaps, a flipped constant bit, an
inverted condition, a dropped term) that changes it, starting from a place
drawn from the seed and the line. The table is committed before it is run.

When an edit moves a line, the row follows the same statement, also into
the file that a split moved it to. A row leaves the table only when its old
text stands in no file or the fault no longer builds, and a draw with a new
seed then adds rows in its place. A fault that survives its test gets a
test that catches it, or is listed in dv/mutants/survivors.txt with its
reason. That is an equivalence proved with eqy at RADIX 4 (dv/mutants/equiv/,
run from the repository root after ``make mutants``) or a waiver, and at
most two rows may be waived.

The rows m038 to m040 are the three datapath rows of a draw of six with
seed 3. They replaced three datapath rows of the array, so the table keeps
16 control and 14 datapath rows, as before.

The last run, on the RTL of this release, gave these results.

================================= ===== ========================================
Result                            Rows  Rows named
================================= ===== ========================================
killed by the named test          26    every row not named below
proved equivalent with eqy        3     m023, m031, m036 (a zero extension
                                        wider than its target, truncated)
waived                            1     m030 (the credit count changes only
                                        while ``egr_cred_valid`` is low)
================================= ===== ========================================

The times below are from runs with ``JOBS=2`` and ``MUTANT_JOBS=2`` on the
shared machine (load average 15 to 38 on eight cores), before and after the
baseline's reuse, the longest-first order and the shared compile cache. CPU
time is that of the whole ``make mutants``. Every run gave the results of
the table above.

=============================================== ========= ========
Run                                             Wall time CPU time
=============================================== ========= ========
before, baseline of 14 tests run                603 s     717 s
after, baseline of 14 tests run                 383 s     604 s
after, baseline taken from ``make test``        275 s     515 s
=============================================== ========= ========

The baseline took 119 s to 122 s of CPU time when it ran from an empty
cache. The rows took 583 s of CPU time before and 467 s and 498 s after.
