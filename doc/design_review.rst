Design review
=============

The architecture plan was reviewed before design work by reviewers who had
no part in it and saw only the requirements and the plan. They worked
concrete cases through it and reported faults they could show. A second
reading of the plan and the requirements found DR-14 to DR-18. Later
changes of the architecture were reviewed the same way, each by a reviewer
who saw only the interface specification, the architecture description and
the change: the grant keys registered in the tile (DR-19 to DR-29), the
sequencer pipeline and the group table write slot (DR-30 to DR-36), the
registered boundaries of the input side (DR-40 to DR-46), the flush pass
that waits for the purges (DR-50 to DR-53), and the purge's first claim on
the free list with the held enable (DR-54 to DR-63). Every finding changed
the plan or its documents, and the fix column says where a finding led to no change
of the RTL. DR-36 was found by a top-level test after the sequencer
change. The last column names the test or run that covers the case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Six inputs hold 72-cell multicast packets to group {0,1}. Each output
       grants three different inputs and reserves 3 x 72 cells, leaving 40.
       Every packet then needs 72 more at its other output, no second cell
       moves and no credit returns.
     - high
     - A multicast packet is admitted by the sequencer, one per cycle,
       reserving its length at every member at once or not at all. Its cells
       need no credit test afterwards.
     - ``sched_mc_pend``, ``sched_r8_random_mc``, ``top_multicast_r8``
   * - DR-2
     - Output 0 drains at half rate. One-cell packets from 15 inputs use
       every returned credit, so the credit never reaches 72 and input 0's
       72-cell first cell waits forever.
     - high
     - One hold per output. A non-fitting first cell that wins the first
       grant step becomes the hold, other first cells must fit the credit
       less the held length, and the hold turns into a reservation once the
       credit covers it.
     - ``sched_jumbo_hold``, ``top_jumbo_hold_r8``
   * - DR-3
     - Output 5 reserves 72 cells for input 3, 10 arrive, then port 3 is
       disabled. The purge returns only 10, so the output rests at 194
       credits and loses room with every such event.
     - high
     - Each egress context keeps its reserved length and a purge returns all
       of it, including cells not yet arrived. An idle check compares every
       credit with EGR_CELLS.
     - ``top_disable_jumbo_r8``, the purge cases of ``tb_egr`` (``egr_*``),
       and the idle credit check at the end of every top-level test
   * - DR-4
     - A link-memory error reinitializes an input while its ingress holds
       cells of a jumbo. The never-used counter restarts and the cells are
       handed out twice, so a packet leaves with another packet's data.
     - high
     - Reinitialization is sequenced like a port disable: mask, drain, drop
       the packet in progress to its last beat without returning its chain,
       then reset the buffer and purge every egress.
     - ``top_ecc_link_double_r8``, ``top_ecc_hdr_double_r8``,
       ``top_ecc_pkt_double_r8``, ``top_ecc_mc_double_r8``,
       ``top_ecc_mc_next_double_r8``, the reinitialization steps of ``tb_voq``
       (``voq_*``), and the checker's conservation and ownership assertions
   * - DR-5
     - Port 4 is disabled in the middle of a multicast packet to group {4}.
       The next cell becomes active with an empty residue and a reference
       count of 0, and all multicast at that input stops.
     - high
     - A packet whose masked fanout is empty at admission, or becomes empty
       through a flush, is retired by the buffer, freed and counted.
     - ``top_disable_mc_only_r8``, ``top_disable_mc_member_r8``
   * - DR-6
     - A packet for port P is arriving when P is disabled. It commits after
       the flush and sits in the buffer while P stays disabled.
     - medium
     - The destination is checked again at the last beat and the packet is
       dropped as DROP_DEST.
     - ``top_disable_arriving_r8``
   * - DR-7
     - Output 5 accepts a 72-cell first cell in the last accept step and the
       next round starts one cycle later, before the credit can follow, so
       the next round over-commits the output.
     - high
     - Eligibility is registered once per round in the last accept cycle.
       Credits follow the accepts one cycle later. An output that granted a
       first cell in the last iteration is taken to hold MAX_PKT_CELLS more
       for that snapshot.
     - ``sched_overcommit``, ``sched_overcommit_k2``, the matcher's credit
       check
   * - DR-8
     - Inputs 1 to 3 hold admitted class-1 multicast jumbos when class-0
       multicast arrives. Switching the active class at cell completion
       stops the class-1 continuations, and the output hangs.
     - high
     - A multicast lane changes class only between packets.
     - ``top_mc_load_r8``, ``top_mc_load_r16`` (multicast of every class
       under load) and ``top_mc_preempt_r8``
   * - DR-9
     - Single-cell packets back to back in one queue are matched only every
       second round because the next length or head reaches the tiles one
       round late.
     - medium
     - Two length slots per class in each tile, and the next multicast
       packet admitted in advance into a second fanout bit.
     - ``sched_back_to_back*`` and ``top_b2b_flow_*`` at ITERATIONS 1, 2 and
       CELL_BEATS/2 with CELL_BEATS 4, 8 and 16
   * - DR-10
     - Back-to-back 64-byte packets arrive while the input is matched every
       cell time. On one single-port link memory that is 9 accesses in 8
       slots.
     - high
     - The per-input state is split by access side so every access has its
       own port at every parameter end.
     - ``top_b2b_64_r8``, the buffer's slot checker
   * - DR-11
     - Each output's offered load in a 20,000 cell-time window varies by
       about 0.65%, so some outputs are offered less than 89.5% in most
       seeds.
     - high
     - The throughput target is checked per output against 89.5/90 of the
       cells offered to it, with no drops, and the raw rate is printed.
     - ``top_throughput_r16``
   * - DR-12
     - With 5-cell packets at RADIX 64 reservations fill the memory after 51
       first cells, so the window property cannot hold.
     - medium
     - The window property is checked with single-cell packets on the cells
       crossing the crossbar.
     - ``top_fairness_r4``, ``_r8``, ``_r16``, ``_r64``
   * - DR-13
     - The group table's read ports are all used by admissions, while the
       ingress needs a lookup for every multicast packet.
     - medium
     - The register block keeps a 256-bit vector of groups with an enabled
       member for the ingress check.
     - ``top_multicast_r8``
   * - DR-14
     - An admission in the middle of a round takes credit already promised
       to a unicast first cell registered as eligible, so the output's
       memory is over-committed by up to 64 cells.
     - high
     - Admissions and hold reservations are not made in the snapshot phase
       or the phase after it, and an admission subtracts MAX_PKT_CELLS at an
       output where a registered unicast first cell may still be accepted.
     - ``sched_mc_pend``
   * - DR-15
     - One grant pointer shared by all classes: with weight 1 for classes 1
       to 3, inputs 0 and 1 in class 1, 2 in class 2 and 3 in class 3, the
       pointer always wraps to input 0 and input 1 is never served.
     - high
     - Unicast and multicast grant pointers per class at each output, and
       separate accept pointers for class 0 and the other classes.
     - ``sched_class_weights``, ``sched_class_weights_311``
   * - DR-16
     - Multicast always ranks above unicast. A steady multicast stream at an
       input keeps a unicast packet of another class from ever being
       accepted.
     - high
     - A cast turn per class at each output and per tier at each input,
       moved on a first-iteration accept.
     - ``sched_mc_turns``
   * - DR-17
     - A class-0 multicast packet waits behind a lower-class multicast packet
       that is stuck, because one active packet serves every class.
     - high
     - Two multicast lanes per input, lane 0 for class 0, each with its own
       admission, fanout and residue.
     - ``sched_mc_class0``
   * - DR-18
     - Three class-3 jumbos are stopped at output 0 with 40 credits left and
       a class-1 hold of 72 set. A one-cell class-0 packet must fit 40 - 72
       and waits indefinitely at an idle output.
     - high
     - Class-0 first cells and admissions ignore unreserved holds of other
       classes, and MAX_PKT_CELLS of every output is kept for class 0.
     - ``sched_class0_reserve``
   * - DR-19
     - Grant keys registered in the tile (later change). With one iteration,
       input 0 saturates output 0. Its accept in phase 1 is also the
       snapshot. If the load after that accept step gates the keys with the
       row's take, grant step 1 of the next round sees no request and the
       output is matched only every other cell time.
     - medium
     - In the snapshot cycle only the snapshot loads the keys. The take
       gating applies in the other cycles, where the row's matched and lock
       state start from their reset values after the snapshot.
     - ``sched_back_to_back`` at 1, 2, 4 and 8 iterations, bound assertion
       ``a_keys_registered``
   * - DR-20
     - With two iterations, input 0 accepts lane 1 of a multicast cell at
       output 0 in iteration 1 and still has output 1 in the residue. A
       one-bit "row accepted" gate clears its lane 1 key, and a lock taken
       before the edge leaves its unicast key in, so output 1 stays idle or
       output 2 grants an input that must refuse.
     - medium
     - The row sends the take of each cast (unicast, lane 0, lane 1). The
       tile keeps a lane open unless the row took unicast or the other lane,
       gates the lane with its residue after the accept, and keeps the
       unicast key only while nothing was taken.
     - ``sched_r8_random_mc_it2``, ``sched_r8_random_mc``,
       ``a_keys_registered``
   * - DR-21
     - With one iteration, lane 1 promotes a packet of another class in the
       snapshot cycle, and the iteration 1 accept is reported after the
       snapshot. Keys that keep the old class position, turn or pointer grant
       the lane ahead of a unicast request of the same class.
     - high
     - The snapshot load takes the lane 1 class after the promotion. The turn
       and pointer copies follow the report in phase 2, and with one iteration
       every cycle between the snapshot and grant step 1 loads the keys again
       from the copies.
     - ``sched_r8_random_mc_it1``, ``sched_mc_turns_it1``,
       ``sched_many_to_one_it1``, ``top_dr_iter1_fair_r8``
   * - DR-22
     - The column's matched state gates only the end of the grant cycle. If
       the flag of a first cell granted in the last iteration is taken from
       the tree before that gate, a matched column lowers its rooms by
       MAX_PKT_CELLS at the next snapshot.
     - medium
     - The gate stays in the tile's own test, in front of the grant
       registers, so the row, the reports and the room cut all see the gated
       grant.
     - ``sched_overcommit_k2``, ``sched_jumbo_hold``, ``a_grant_rule``
   * - DR-23
     - A register between the credit and the snapshot hides an admission
       decided in the cycle before the snapshot. A class 0 jumbo first cell
       at the same output is then eligible with room for only one of the
       two, and the credit goes negative.
     - high
     - No register is added in that path. The rooms still come from the
       sequencer's own registers and the column's grant registers, and the
       cut of MAX_PKT_CELLS is a second compare in the tile.
     - ``top_dr_jumbo_last2_r8``, ``sched_overcommit``
   * - DR-24
     - The planned test of two jumbo first cells accepted at one output in
       the last two iterations cannot be built, because an output accepts at
       most once per round.
     - low
     - The test of DR-23 takes its place.
     - ``top_dr_jumbo_last2_r8``
   * - DR-25
     - With one iteration, classes 1 and 2 saturate output 0 with weights
       3:1. The snapshot never sees the class update of a last-iteration
       accept, so the favored class lags a round and the output serves 1,1,1,1,2.
     - medium
     - No RTL change. The interface specification states the lag and gives
       the sequences at one iteration and at two or more.
     - ``top_dr_wrr_31_it1_r8`` to ``top_dr_wrr_21_it4_r8``
   * - DR-26
     - The thermometer encode of the grant step 1 keys lands behind the class
       choice of the snapshot, which already has the worst slack.
     - medium
     - The key and thermometer of every class are formed from the ranks,
       turns and pointers alone, and the class one-hots of the snapshot only
       select among them.
     - ``make synth-sxb_xpt`` (architecture description, Timing)
   * - DR-27
     - The top key has no bit above it, and a tile with no request must send
       nothing. An undefined bit would keep the best key from ever winning.
     - low
     - The better-key vector is the column's last element shifted down by one
       with a zero on top. A tile with no candidate sends zeros, and the
       element above tile 0 is zero.
     - ``sched_nc1_mc``, ``sched_nc8_mc``, ``xpt_smoke_nc1``,
       ``xpt_smoke_nc8``
   * - DR-28
     - Registering the row's accept tree does not help the accept step,
       because the key gating sits after the accept decision.
     - low
     - Not done. The accept step keeps its tree as it was.
     - ``make synth-sxb_xpt`` (accept step)
   * - DR-29
     - Three thermometers per tile cost about 393,000 flops at RADIX 64 and
       eight classes.
     - low
     - Each candidate keeps a key number of ``log2(4 * NUM_CLASSES)`` bits
       and a valid bit, and the tile keeps one thermometer. The suggested
       two-bit field of the best candidate is not used, because it needs a
       compare of three keys in the snapshot cycle.
     - ``make synth-sxb_tile`` (register count)
   * - DR-30
     - An admission's owner test made one cycle before its decision. Lane
       (1,1) released its hold at output 2 and leaves the fields behind.
       Lane (0,1) sets a hold at 2 in the cycle before (1,1) is decided, so
       a compare of the stale fields makes (1,1) take (0,1)'s hold as its
       own. A unicast hold of input 1, class 1 matches lane (1,1) in the
       same way when the cast is not compared.
     - high
     - The early compare includes the hold's valid and multicast flops, and
       the decision ANDs it with the valid flop of its own cycle. The
       engine's owner of holds is compared with its valid flop likewise.
     - ``a_owner_early`` in every scheduler and top test,
       ``sched_r8_random_mc``, ``top_multicast_r8``
   * - DR-31
     - A hold reservation decided from early terms meets an admission that
       reserves at the same output. If the hold's reserved flop or the room's
       held term uses the ungated value, the hold is reserved without credit
       or ``roomn`` is 26 cells too large.
     - high
     - One gated ``rsv_take`` feeds the credit, the hold flops and the rooms.
     - ``a_events_exclusive``, ``a_rsv_only_open``, ``a_room0_exact``,
       ``a_roomn_exact``, ``sched_overcommit``, ``top_jumbo_hold_r8``
   * - DR-32
     - After an apply that changes enables, the live-group rebuild could take
       the apply cycle that the admission engine left free, and a group write
       would wait up to 256 cell times.
     - medium
     - A pending write has the port in the apply cycle ahead of the rebuild
       and software reads. The interface states it.
     - ``a_grp_write_bound``, ``top_group_rewrite_r8``,
       ``top_group_rewrite_r16``
   * - DR-33
     - The write-pending gate folded into a pick flop loaded a cycle early
       gives a bound of ``CELL_BEATS + 2``, and timing the write from the
       access's completion instead of its first access cycle predicts the
       wrong boundary.
     - medium
     - The gate is the pending flag of cycle ``S-1`` itself, and the bound
       counts from the first access cycle.
     - ``a_grp_slot_free``, ``a_grp_write_bound``
   * - DR-34
     - A registered lane block lags every change of the flush mask, so one
       pick of a masked row is possible after a reinitialization request.
     - low
     - The lane block takes the flush mask flops as they are and only the
       enables a cycle late. A pick in ``S+1`` can take a lane of an input
       disabled in that apply, as a pick in ``S`` already could.
     - ``top_port_disable_r8``, ``sched_r8_random_mc``
   * - DR-35
     - New flops must hold the decode of phase 0 and the reset state in the
       first cycle, and the phase copies must match the units that still run
       on ``seq_phase``.
     - low
     - Reset values are the decodes of phase 0, the rooms of a full credit
       and the rank of ``fav`` 1. Only ``sxb_egr`` takes a phase copy.
     - ``a_room0_exact``, ``a_roomn_exact``, ``seq_smoke``
   * - DR-36
     - RADIX 8, ``EGR_CELLS`` 64, 24-cell packets, ``credit[0]`` 35.
       Input 1's class 0 jumbo (24 cells) sets ``pend[0]`` at the snapshot
       and is accepted in iteration 1. Input 2's lane 0 packet of 22 cells
       does not fit (35 - 24 < 22) and holds output 0. In the cycle that
       charges the jumbo the hold is reserved as well, because 35 >= 22.
       The credit falls to -11 and the egress commits 75 cells against 64.
     - high
     - A hold reservation keeps the margin of a pending first cell, as an
       admission does: ``credit[o] - pend[o] >= L`` for a class 0 hold,
       with ``MAX_PKT_CELLS`` more for any other. In the case above the
       hold waits until 22 cells are free.
     - ``top_dr_adm_jumbo_r8``, ``top_dr_adm_jumbo_it2_r8``, with the
       reference matcher on the new rule, and ``a_credit_range`` and
       ``a_rsv_covered`` of ``sxb_seq_chk``
   * - DR-40
     - Registered ingress boundary. A reinitialization comes in the cycle a
       last beat opens a cell, and the next packet's first beat follows. If
       the ingress kept its allocation of that cycle as in flight, it would
       choose offer 1 while the buffer, emptied, takes offer 0, and the
       packet's words would go to a cell its chain does not hold.
     - high
     - The allocation and commit decided in the reinitialization cycle are
       cleared in the decision register, and the same cleared flag picks the
       offer and adds to the class count. The checker asserts that the
       buffer gives the cell the ingress chose.
     - ``a_alloc_cell`` in every test, the reinitialization steps of the
       voq suite, ``top_ecc_*_r8``, ``top_port_disable_load_r8``
   * - DR-41
     - Registered ingress boundary. A packet with 3 cells held is dropped
       at its 4th cell in the reinitialization cycle. Its abort would come
       after the buffer was emptied, so FLUSH_CELLS would count 3 cells that
       are not counted when the abort comes first.
     - medium
     - The abort of that cycle still goes out, marked late, with the cells
       the buffer held, and the buffer sends the reinitialization count one
       cycle later without them.
     - ``a_reinit_count`` in every test. No directed test places a drop in
       the reinitialization cycle.
   * - DR-42
     - Group vector copies. A table write gives group 5 its first enabled
       member, and a multicast first beat to group 5 is checked in the next
       cycle against a copy that is one cycle old, so it is dropped as
       DROP_DEST.
     - medium
     - The rule is stated in the interface specification: a beat is checked
       against the vector as it was when the beat was taken, as for the
       enables. The table's live bits are set inside the group table block,
       which gives no next value to load the copies from.
     - ``top_group_rewrite_r8``. No test changes a group's live bit with
       traffic to the group.
   * - DR-43
     - FLUSH_CELLS at 250 takes a report of 10 cells. A read in that cycle
       must return 250, and if the read added the carry of the next cycle it
       would return 506.
     - medium
     - The first read stage samples the carry with the counter, and the
       second adds that sample.
     - ``csr`` suite (every counter through its wrap)
   * - DR-44
     - Ingress reports now leave a register, so an acceptance or drop counts
       one cycle later after its beat than the interface specification
       implied.
     - medium
     - The Statistics section states that an ingress packet's event happens
       two cycles after the beat that decides it is taken.
     - ``top_drops_r8``, ``csr`` suite
   * - DR-45
     - A giant takes every cell of the buffer and is dropped at its last
       beat. The next packet's first beat is checked in the next cycle,
       while the abort is still in flight, and is dropped as DROP_THRESH or
       DROP_NOBUF although the cells are on their way back.
     - low
     - The ingress takes its abort in flight out of the class count, and the
       buffer puts the aborted chain's first cell straight into offer 0 when
       no cell is offered. Flushed and retired chains come back within the
       reference model's bounds.
     - ``voq_layout``, ``voq_small``, ``top_occupancy_b2b_r8``,
       ``top_drops_r8``
   * - DR-46
     - The zero-load budget quoted the measured latency, not the bound, and
       the one-beat packet argument left out that its beat is still checked
       for DROP_THRESH and DROP_NOBUF.
     - low
     - The budget gives 42 cycles at most. A one-beat packet is checked with
       the rule for decisions in flight and never allocates.
     - ``top_latency``
   * - DR-50
     - A port is disabled and a header double-bit error is read from its
       input during the drain of its pass. The request kept the port
       waiting after the pass had reinitialized the input, so a second pass
       emptied the input again after the port had been enabled at
       ``FLUSH_DONE``, and the packets it had taken were lost.
     - high
     - A reinitialization request of the served port up to its pass's action
       cycle is served by that pass. Only a later request starts another.
     - ``seq_smoke`` (second request during and after a pass). The
       top-level case with the error injected in the drain has no test.
   * - DR-51
     - A reinitialized input with two partial packets at output 5 is masked
       until output 5 has purged them, one or two rounds longer than at the
       strobes. The reference matcher had no rule for that release.
     - medium
     - The release is specified from signals at the scheduler boundary: the
       row comes back in the cycle after the first cycle from ACT+1 on in
       which every output without an open flush of its own shows
       ``egr_flush_busy`` low.
     - The reference matcher follows the release, so every top-level test
       with a reinitialization or a disable checks it (``top_ecc_*``,
       ``top_port_disable_*``, ``top_purge_reenable_*``).
   * - DR-52
     - The pass bound had no term for packets dropped for ``ERR`` during a
       purge, and at ``CELL_BEATS`` 4 such drops in every cell time starve
       the purge. The bound also used the largest ``N`` of a pass, which
       software does not know, and two examples left out the partial
       packets.
     - medium
     - Splices may also take odd slots in which the sender frees no cell,
       so an error drop in every cell time no longer starves a purge. The
       bound gives ``CELL_BEATS`` per such drop and ``N`` at most
       ``2 * NUM_CLASSES``, and the examples state their partial packets.
       The case left at ``CELL_BEATS`` 4 was listed as a known issue, and
       DR-55 closed it by letting the purge go first.
     - ``egr_cb4`` (purge under an error drop in nearly every cell time,
       which took 570 cycles against a limit of 68 with even slots only),
       ``a_purge_bound`` of ``sxb_egr_chk`` in the egress suite and the
       top-level tests.
   * - DR-53
     - A pass whose purge wait ends in a snapshot cycle could have been read
       as letting the next pass start in that same cycle.
     - low
     - The next pass starts at the first snapshot after the cycle the wait
       ends, never in it. The unit is idle only from the next cycle.
     - No test aims at this cycle.

   * - DR-54
     - A packet with ``ERR`` completes in the cycle in which the waiting
       error chain is spliced. Linked behind the chain, its cells would lie
       beyond the free-list tail and be lost, or the chain would be freed
       twice.
     - high
     - A packet that completes in the splice cycle starts a new chain, with
       no link write. Only a packet completing while the chain waits is
       linked behind it.
     - ``a_err_join_when`` and the chain checks of ``sxb_egr_chk``;
       ``egr_purge_progress*`` meet the case 4 times. A copy of the RTL
       with the link written in that cycle fails.
   * - DR-55
     - The proposed ``4 + 7 * N`` purge bound was not derived. At
       ``CELL_BEATS`` 4, with an arrival in every cell time and the sender
       freeing cells in odd slots, the purge has one context read and one
       splice slot per cell time, and the count of cycles per context
       depends on whether the scan reads in the cycle it finds a context.
     - medium
     - The scan reads in the cycle it finds a context when the port is
       free, so a context takes at most 4 cycles and a source ``7 + 4 * N``,
       within ``4 + 7 * N`` at every ``CELL_BEATS`` while cells arrive in
       one phase. The engine's bound and the phase are asserted.
     - ``a_purge_walk``, ``a_purge_bound``, ``a_sop_phase``;
       ``egr_purge_progress_cb4`` (39 cycles for ``N`` of 8, bound 60)
   * - DR-56
     - The interface said a dropped packet waits until the purge has no
       partial packet left, while the proposal let it take any slot the
       purge leaves. The two give different credit return cycles.
     - low
     - The interface now says the dropped packet gives its cells back only
       in a cycle in which the purge has none to give back.
     - ``a_err_splice_order``, ``a_err_free_slot``
   * - DR-57
     - The cycle in which an ``ERR`` drop counts was left open, and a drop
       under a first cell and an ``ERR`` completion could have met in one
       cycle of the one-per-cycle count.
     - medium
     - A packet counts when its last cell is stored. Completions fall in
       even slots and the other error drops in odd ones, so they never
       meet, and the checker asserts it.
     - ``a_err_count_alone``, ``a_err_counted``; ``egr_purge_progress*``
   * - DR-58
     - A merged error chain returns up to ``EGR_CELLS`` credits at once,
       where one return used to carry at most ``MAX_PKT_CELLS + 1``.
     - low
     - The interface states the new largest return. ``egr_cred_cnt`` is
       ``$clog2(EGR_CELLS + 1)`` bits wide and no consumer caps a return.
     - The credit check of ``sxb_egr_chk`` (a 9-credit return in
       ``egr_purge_progress_cb4``)
   * - DR-59
     - The interface example sent stored single-beat packets, which are
       runts and never stored.
     - low
     - The example sends stored short packets. The test sends one-cell
       packets of 64 bytes.
     - ``egr_purge_progress_cb4``
   * - DR-60
     - The release of a held enable was tied to the ``FLUSH_DONE`` bit,
       which software controls. A bit left at 1 from an earlier flush would
       release an enable inside the next flush, and a clear in the setting
       cycle could hold it for ever.
     - high
     - The flush is over when the block sets the bit for that flush,
       whatever software did with it, and ``sxb_csr`` follows the done
       event.
     - ``csr_hold_done_clear``, ``a_release``; a copy of the RTL that took
       the release from the bit fails the ``csr_hold_*`` tests
   * - DR-61
     - A disabling apply at the boundary that would release a held enable
       was left open.
     - medium
     - The apply's value wins and the port stays disabled.
     - ``csr_hold_cancel``, ``a_flush_keeps_disabled``; a copy of the RTL
       in which the release wins fails the ``csr_hold_*`` tests
   * - DR-62
     - The worked example put apply cycles off the round boundaries, and
       one sentence still allowed an enable in the cycle ``FLUSH_DONE`` is
       set.
     - low
     - The example uses boundaries 8 cycles apart (release at 292), and
       the sentence speaks of the first boundary after the flush is over.
     - ``csr_hold_boundary``, ``csr_hold_boundary_beats4``
   * - DR-63
     - The ingress copies of the enables loaded only at an apply, and a
       release now comes inside the rebuild of the live-group vector that
       the disable started.
     - medium
     - Every copy loads at every strobe with the active enables. The
       rebuild restarts from entry 0 at any change of the enables, a
       release included, and ends right for the final enables.
     - ``a_enable_copies``, ``a_rebuild_start``,
       ``a_live_outside_rebuild``; ``csr_hold_rebuild``,
       ``csr_hold_rebuild_radix8``

Not a fault: at CELL_BEATS 16 and DATA_W 64 the zero-load latency is about
62 cycles. The 56-cycle target applies at the default parameters.
