Known issues
============

These are the tests that fail, the targets missed and the weaknesses found
so far, each with its reason. Tests named here are listed in
dv/tests/known_fail.txt, run in CI and are reported as known failures.

Failing tests
-------------

* ``top_ecc_link_double_r8``, ``top_ecc_hdr_double_r8`` and
  ``top_ecc_mc_next_double_r8``: the only error is the matcher's, which
  finds an admission of input 0 over-committing output 2 (room 1, room 1
  and room 2) a few cycles before input 1 is reinitialized. The sequencer
  returns the reservation of input 1's admitted multicast packet during its
  reservation walk, 7 cycles before ``seq_reinit``, and the admission uses
  it. The matcher returns it only at ``seq_reinit``.
* ``top_port_disable_two_r8_seed571``: the matching differs from the
  matcher's in cell times 438 and 439, and again in 739 and 740. During the
  pass of port 2, the reservation walk gives output 4 back the 5 cells of an
  admitted multicast packet of input 2 at cycle 3489, and output 4 reserves
  the 72-cell hold of input 0 in the next cycle. The matcher returns those
  credits only at the flush strobe (cycle 3496), so its snapshot at cycle
  3495 still sees the hold unreserved and it grants the jumbo's first cell
  two cell times after the design does. The matcher cannot follow the walk,
  because the testbench does not pass ``seq_walk_valid`` and
  ``seq_walk_row`` to it.
* ``top_port_disable_two_r16_seed522``: the same cause. The walk of port 2
  gives output 10 back 22 cells at cycle 3145, and the matcher, 22 cells
  short until the flush strobe, reports the three admissions that follow
  in cycles 3146 to 3148 as over-committing output 10 (room -2, -5 and -8).
  The matchings then differ from cell time 396 on.
* ``top_port_disable_stalled_r16_seed511``: the test gives up at cycle
  42109 because input 2 never holds a cell for port 9 before the disable.
  Every group of the test contains port 9, whose sink is stalled, so
  multicast packets waiting for admission fill the buffer of input 2, and
  all 107 of its later unicast packets to port 9 are dropped as
  ``DROP_NOBUF``. The scoreboard agrees with every one of these drops. The
  test needs another way to reach its starting state, such as a group
  without the port.

Seed sweep
~~~~~~~~~~

The top-level tests run at one fixed seed each, so we ran 14 of them at
RADIX 4 and 8 with seeds 301 to 310, 280 runs in all:
``top_port_disable_load`` with its ``_stalled`` and ``_two`` variants,
``top_disable_jumbo``, ``top_disable_arriving``, ``top_disable_mc_member``,
``top_disable_mc_only``, ``top_ecc_link_double``, ``top_ecc_hdr_double``,
``top_ecc_two``, ``top_random``, ``top_multicast``, ``top_mc_load`` and
``top_reset_mid``.
223 passed and 57 failed. Every seed of ``top_disable_jumbo``,
``top_disable_arriving``, ``top_disable_mc_member``, the three memory tests,
``top_random`` and ``top_reset_mid`` passed. Every failing run is a line of
dv/tests/suite_top_seeds.txt, with eight passing runs of the flush and
reinitialization tests beside them. The failures fall into three groups,
and a second batch added a fourth. We found the groups by rerunning each
failure with prints added to a copy of the matcher and the scoreboard.
Seeds of the other top-level tests, and RADIX 16 and 64, were not swept.

1. **Admission reported as over-committed (matcher).** An admission fits
   only if its length is within ``credit - pend - held_other`` (less
   ``MAX_PKT_CELLS`` for lane 1), where ``pend`` counts a unicast first cell
   that may still be accepted at the output in the current round. The
   matcher sets ``pend`` for every eligible first cell in a tile, including
   one of a class that the tile does not present that round because a
   better-ranked request (for example a class 0 continuation) stands
   there. That first cell cannot be accepted before the next snapshot, and
   ``xpt_col_first_pend`` stays low. At every failing admission the credit
   and holds of the matcher equal the sequencer's, and the admission fits
   once ``pend`` counts only the presented request. For example, in
   ``top_multicast_r8_s303`` at cycle 4089, lane 1 of input 3 admits 3
   cells at output 5, which has 103 credits and no hold. Tile (6, 5)
   presents a class 0 continuation in every round from cycle 3967 and also
   holds an eligible one-cell packet of class 2. The matcher takes ``pend``
   as 72 and finds room -41, and without it the room is 31. We believe the
   matcher is wrong. The architecture's wording ("every output with an
   eligible unicast first cell") supports the matcher and should name the
   presented request.
2. **EGR_DISCARD above the scoreboard's range (scoreboard).** The
   scoreboard takes the reinitialization of a disabled port's input before
   the flush of its output, and a copy that the reinitialization loses with
   some but not all cells across gets no ``EGR_DISCARD`` allowance. When the
   copy's output is the disabled port itself, or a port disabled earlier
   whose pass is still waiting (the second port of ``_two``), the egress
   discards the partial packet at the purge and counts it, as the
   architecture describes for a disabled output. In every failing run the
   excess equals the number of such copies. For example, in
   ``top_port_disable_load_r8_s304`` output 5 is disabled at cycle 4125 and
   flushed in the pass that reinitializes input 5. A 72-cell multicast
   packet from input 5 to outputs 5 and 6 has 71 cells at output 5. The
   flush gives up 11 whole packets and one partial one (range 11 to 12),
   and ``EGR_DISCARD`` reads 13. We believe the design is right, and the
   scoreboard should raise its upper bound for these copies. The interface
   specification should say whether a partial packet purged at a disabled
   output counts in ``EGR_DISCARD``.
3. **top_disable_mc_only at RADIX 4 (testbench).** The test disables port
   ``RADIX - 3`` as the only member of the group of input 1, and at RADIX 4
   that is input 1 itself. The input is then reinitialized rather than its
   packets retired, so at every seed the test stops with "no packet left to
   retire, the case is not reached" at cycle 496. The test needs a port that
   is neither its input nor a member of its second group (port 0).
4. **Credit returned by the reservation walk (matcher).** In a pass the
   sequencer returns the reservations of admitted multicast packets row by
   row during its walk, up to ``RADIX + CELL_BEATS`` cycles before the
   strobes, and the matcher returns them at the strobe (see Weaknesses). A
   hold reservation or an admission decided in between can use credit that
   the matcher does not have yet. In ``top_port_disable_load_r4_s318`` the
   walk for input 3 returns 10 credits to output 1 at cycle 2162, and the
   sequencer reserves there the 8-cell hold of input 2 (class 2) in the next
   cycle. The matcher gets the credits at the strobe in cycle 2168, so for
   the snapshot at 2167 the hold is unreserved, and the matchings differ
   from cell time 272 (output 1 goes to input 2's first cell in the design
   and to input 0's multicast cell in the matcher). The length event that
   the matcher then finds for full slots, and its 268 credits at idle,
   follow from that divergence. The scoreboard finds every packet
   delivered. In ``top_port_disable_two_r8_s314`` the walk for input 2
   returns 4 credits to output 4 at cycle 3529, and an admission at 3533
   uses them. We believe the matcher is wrong, because the architecture
   places these returns in the walk.

We made both corrections in a copy of the model, which is not part of the
repository: ``pend`` taken only from the request each tile presents, and
the upper bound of ``EGR_DISCARD`` raised for every copy that a
reinitialization loses with some cells across at a disabled output. With
them the 47 runs of groups 1 and 2 pass, and the ten RADIX 4 runs of
``top_disable_mc_only`` fail on group 3 alone.

A second batch ran seeds 311 to 320 of the same tests (without
``top_disable_mc_only`` at RADIX 4) on that corrected copy, so that only
other kinds of failure would show. 267 of 270 passed, and the three that
failed are group 4. With the model as it stands they also show group 2, and
they are in the suite as well. The other seeds of the second batch are not
in the suite, because groups 1 and 2 were hidden in them.

The ``Seen`` column gives, for group 1, the first failing admission with
the matcher's room and, in parentheses, the room without the unpresented
first cell, for group 2 the ``EGR_DISCARD`` read at the end against the
scoreboard's range, and for group 4 the first error of the matcher.

==================================== ===== ==========================================================================================================================
Test                                 Group Seen
==================================== ===== ==========================================================================================================================
``top_multicast_r8_s303``            1     cycle 4089: lane 1 of input 3, 3 cells at output 5, room -41 (31)
``top_multicast_r8_s309``            1     cycle 3962: lane 1 of input 3, 1 cell at output 3, room -70 (2)
``top_port_disable_load_r8_s304``    2     output 5 reads 13, range 11 to 12
``top_port_disable_load_r8_s308``    1     cycle 1889: lane 1 of input 0, 1 cell at output 6, room -34 (38)
``top_port_disable_load_r8_s309``    2     output 5 reads 26, range 24 to 25
``top_port_disable_load_r8_s310``    1     cycle 1627: lane 0 of input 4, 37 cells at output 4, room 15 (87)
``top_port_disable_stalled_r8_s301`` 1     cycle 8093: lane 1 of input 1, 1 cell at output 4, room -59 (13)
``top_port_disable_stalled_r8_s302`` 1     cycle 5475: lane 1 of input 3, 1 cell at output 5, room -41 (31)
``top_port_disable_stalled_r8_s304`` 2     output 5 reads 13, range 11 to 12
``top_port_disable_stalled_r8_s308`` 1     cycle 1889: lane 1 of input 0, 1 cell at output 6, room -34 (38)
``top_port_disable_stalled_r8_s309`` 2     output 5 reads 26, range 24 to 25
``top_port_disable_stalled_r8_s310`` 1     cycle 1627: lane 0 of input 4, 37 cells at output 4, room 15 (87)
``top_port_disable_two_r8_s302``     2     output 2 reads 9, range 7 to 8
``top_port_disable_two_r8_s303``     2     output 2 reads 2, range 0 to 1
``top_port_disable_two_r8_s304``     2     output 2 reads 9, range 7 to 8; output 5 reads 13, range 11 to 12
``top_port_disable_two_r8_s307``     2     output 2 reads 7, range 5 to 6
``top_port_disable_two_r8_s308``     1, 2  cycle 1889: lane 1 of input 0, 1 cell at output 6, room -34 (38); output 2 reads 22, range 20
``top_port_disable_two_r8_s309``     2     output 2 reads 3, range 1 to 2; output 5 reads 26, range 24 to 25
``top_port_disable_two_r8_s310``     1     cycle 1627: lane 0 of input 4, 37 cells at output 4, room 15 (87)
``top_disable_mc_only_r4_s301``      2, 3  output 1 reads 1, range 0; case not reached
``top_disable_mc_only_r4_s302``      2, 3  output 1 reads 1, range 0; case not reached
``top_disable_mc_only_r4_s303``      2, 3  output 1 reads 1, range 0; case not reached
``top_disable_mc_only_r4_s304``      2, 3  output 1 reads 1, range 0; case not reached
``top_disable_mc_only_r4_s305``      2, 3  output 1 reads 1, range 0; case not reached
``top_disable_mc_only_r4_s306``      2, 3  output 1 reads 1, range 0; case not reached
``top_disable_mc_only_r4_s307``      2, 3  output 1 reads 1, range 0; case not reached
``top_disable_mc_only_r4_s308``      2, 3  output 1 reads 1, range 0; case not reached
``top_disable_mc_only_r4_s309``      2, 3  output 1 reads 1, range 0; case not reached
``top_disable_mc_only_r4_s310``      2, 3  output 1 reads 1, range 0; case not reached
``top_mc_load_r4_s302``              1     cycle 2505: lane 1 of input 0, 4 cells at output 0, room -27 (45)
``top_mc_load_r4_s304``              1     cycle 1169: lane 1 of input 3, 1 cell at output 3, room -14 (58)
``top_mc_load_r4_s305``              1     cycle 2771: lane 1 of input 1, 1 cell at output 2, room -69 (3)
``top_mc_load_r4_s306``              1     cycle 2586: lane 1 of input 3, 1 cell at output 3, room -71 (1)
``top_multicast_r4_s303``            1     cycle 4073: lane 1 of input 1, 2 cells at output 2, room -70 (2)
``top_port_disable_load_r4_s302``    1     cycle 7121: lane 1 of input 2, 1 cell at output 0, room -71 (1)
``top_port_disable_load_r4_s303``    1, 2  cycle 2130: lane 0 of input 2, 11 cells at output 0, room 5 (77); output 3 reads 16, range 13
``top_port_disable_load_r4_s305``    1, 2  cycle 2609: lane 1 of input 0, 4 cells at output 1, room 2 (74); output 3 reads 8, range 3 to 6
``top_port_disable_load_r4_s306``    1     cycle 1993: lane 1 of input 0, 25 cells at output 3, room -30 (42)
``top_port_disable_load_r4_s307``    2     output 3 reads 5, range 1 to 3
``top_port_disable_load_r4_s308``    2     output 3 reads 7, range 5 to 6
``top_port_disable_load_r4_s310``    1     cycle 1084: lane 1 of input 3, 3 cells at output 2, room -15 (57)
``top_port_disable_stalled_r4_s303`` 1, 2  cycle 2130: lane 0 of input 2, 11 cells at output 0, room 5 (77); output 3 reads 16, range 13
``top_port_disable_stalled_r4_s305`` 1, 2  cycle 2609: lane 1 of input 0, 4 cells at output 1, room 2 (74); output 3 reads 8, range 3 to 6
``top_port_disable_stalled_r4_s306`` 1     cycle 1993: lane 1 of input 0, 25 cells at output 3, room -30 (42)
``top_port_disable_stalled_r4_s307`` 2     output 3 reads 5, range 1 to 3
``top_port_disable_stalled_r4_s308`` 2     output 3 reads 7, range 5 to 6
``top_port_disable_stalled_r4_s310`` 1     cycle 1084: lane 1 of input 3, 3 cells at output 2, room -15 (57)
``top_port_disable_two_r4_s301``     2     output 2 reads 3, range 2
``top_port_disable_two_r4_s302``     2     output 2 reads 6, range 4 to 5
``top_port_disable_two_r4_s303``     1, 2  cycle 2130: lane 0 of input 2, 11 cells at output 0, room 5 (77); output 2 reads 10, range 8; output 3 reads 16, range 13
``top_port_disable_two_r4_s304``     1     cycle 7425: lane 1 of input 1, 1 cell at output 3, room -39 (33)
``top_port_disable_two_r4_s305``     2     output 2 reads 7, range 4 to 6; output 3 reads 8, range 3 to 6
``top_port_disable_two_r4_s306``     1     cycle 1993: lane 1 of input 0, 25 cells at output 3, room -30 (42)
``top_port_disable_two_r4_s307``     1, 2  cycle 8345: lane 1 of input 0, 1 cell at output 0, room -71 (1); output 2 reads 6, range 4; output 3 reads 5, range 1 to 3
``top_port_disable_two_r4_s308``     2     output 2 reads 3, range 0 to 2; output 3 reads 7, range 5 to 6
``top_port_disable_two_r4_s309``     2     output 2 reads 8, range 7
``top_port_disable_two_r4_s310``     1     cycle 1084: lane 1 of input 3, 3 cells at output 2, room -15 (57)
``top_port_disable_two_r8_s314``     2, 4  cycle 3533: lane 1 of input 7, 1 cell at output 4, room -3; output 2 reads 14, range 9 to 11
``top_port_disable_load_r4_s318``    2, 4  cycle 2172: length event for full slots of VOQ (2, 1, 2), 688 errors in all; output 3 reads 4, range 0 to 3
``top_port_disable_stalled_r4_s318`` 2, 4  cycle 2172: length event for full slots of VOQ (2, 1, 2), 639 errors in all; output 3 reads 4, range 0 to 3
==================================== ===== ==========================================================================================================================

Targets missed
--------------

* Clock at RADIX 64. ``make synth`` completes, and the default build misses
  575 MHz at the slow corner (doc/synthesis.rst, Results). The grant and
  accept steps were restructured once (key vectors and a prefix OR instead
  of a key maximum, the keys held in flops beside the snapshot), the second
  attempt at the clock after the first tile design. Best figures per path
  group, all from ``make synth``: the accept step meets with 414 ps to
  spare in the array run (it missed by 192 ps before). The grant step
  misses by 424 ps at best, in the array run of the first design, and by
  595 ps in that of the second, through the column prefix tree from the
  row's matched state (``xpt_row_en_q``). In the default build it misses by
  1041 ps, and the sequencer's credit update by 1091 ps, both fed by
  unbuffered broadcasts. The column rooms reach the tile snapshot up to
  402 ps late, the ingress allocation runs combinationally into the input
  buffer for about one and a half cycles (-832 ps), and ``sxb_voq``,
  ``sxb_seq`` and ``sxb_csr`` miss by 143, 17 and 56 ps between their own
  registers.
* CI takes longer than its ten-minute aim. The full suite took 14.5 minutes
  with six jobs on a loaded machine, and CI adds lint, elaboration, the
  Verilator subset and the mutants beside it.
* Verilator's lint of the default RADIX 64 build needs about 20 GB and ran
  for more than half an hour without finishing, so CI reads that build with
  slang only. ``make lint-full`` adds the Verilator run and has not
  completed here. Verilator does not lint ``sxb_xpt`` at RADIX 128 (slang
  does), and the array's RADIX 128 test runs on the simulator only.
* Line and branch coverage and the formal proofs are not part of this
  release. With port disable and reinitialization built, they are the next
  steps.

Mutants
-------

26 of the 30 faults in dv/mutants/table.tsv are killed by their tests. Six
rows of the first draws left the table because their lines are gone (the
input buffer was split into four modules and the grant arbiter was
rewritten), four rows follow their lines into the files where these now
stand, and six rows were drawn to take the place of those that left.
dv/mutants/survivors.txt lists the survivors:

* m023 and m036 widen a zero extension that is truncated on assignment.
  eqy proves both equivalent at RADIX 4 (dv/mutants/equiv/).
* m031 is of the same kind, and eqy proves it equivalent at RADIX 4 as
  well. The proof was run again on this release and took 12 minutes on the
  shared machine, for 3,423 partitions.
* m030 is waived, because it changes the credit count only while its valid
  is low.

m027 (an admission with an empty fanout taken by the lane) is killed by
``top_disable_mc_only_r8``. The fault keeps a lane busy for a cell time
after each retirement, and the testbench checks that a retirement leaves
its lane free in the next cycle.

Verilator
---------

Every testbench runs on Verilator 5.052 at RADIX 4 to 16, and
doc/verification_plan.rst lists the results of the last sweep. CI runs the
subset named there.

* ``top_rand_init_r8`` does not build on Verilator, because its file list
  (tools/top_rand_init.f) holds the simulator's random-start options.
  ``top_rand_init_r8_vl`` runs the same test with
  ``+verilator+rand+reset+2``.
* ``make test SIM=verilator`` counts a test's build in its time-out (600 s
  unless the suite line sets ``+timeout_s``). On the loaded machine the
  builds of tb_sched and tb_top took 4 to 24 minutes, so the sweep made each
  build first and then ran its tests. The two tb_top tests of the CI subset
  (``top_random_r4``, ``top_fairness_r4``) carry a limit of 1,800 s for the
  same reason. A build step of its own in dv/run_tests.py would remove the
  problem.
* Eight tests of tb_top (the three at RADIX 16, ``top_dw256`` and the four
  with 4 or 16 beats per cell) and the tests added with the flush and
  reinitialization have not been run on Verilator.

Weaknesses
----------

* A continuation cell that reaches an egress after its context was purged
  would corrupt that egress's free list. Purges come only after the drain,
  and a checker asserts it.
* ``sxb_voq`` keeps the per-VOQ queue state in flops, not behind
  ``sxb_ram_sp``. At RADIX 128 with 8 classes that is about 30,000 flops per
  input.
* The specification gives no bound on how long a group table write can be
  deferred while the table's read port is busy. Under multicast load a write
  took up to 1,516 cycles at RADIX 8 (``top_group_rewrite_*``).
* The specification gives no bound within which a unicast VOQ competing
  with a multicast residue is granted beyond the case of one competitor of
  the same class, where the two casts alternate (``top_mc_split_r8``).
* The scoreboard keeps the input buffer's occupancy as a lower and an upper
  bound that differ by the cells read in the last two cell times. A
  ``DROP_THRESH`` or ``DROP_NOBUF`` decided inside that window is taken from
  the ingress report and only checked for being allowed.
* The scoreboard follows the enables and the matching from wires inside the
  top (``csr_port_en``, ``seq_deq_*``, ``seq_xb_*``) and flushes from
  ``seq_flush_*`` and ``seq_reinit``. The matcher returns multicast
  reservations at the flush strobe, where the sequencer returns them during
  its reservation walk, earlier in the pass. A round or an admission in
  between can then differ (``top_port_disable_two_r8_seed571`` and
  ``top_port_disable_two_r16_seed522``).
* Software must wait for ``FLUSH_DONE`` before it enables a disabled port
  again. Nothing in the block enforces it.
* ``make pnr`` lays out the RADIX 8 build unit by unit, each unit against
  port budgets of a third of the period, so a path from one unit into
  another is never timed in full after layout. The synthesis of the
  default build shows such paths failing (Sullana-XBAR synthesis, Failing
  paths).
* The tile array is laid out at RADIX 4 only. Neither the array of the
  RADIX 8 build (119,500 cells) nor the array at RADIX 16 (475,217 cells)
  was laid out, and the grant step's column prefix tree is 4 tiles long in
  the layout against 8 and 16 in those builds.
* The top-level RTL testbench reaches into the design by hierarchical
  names and does not build on a netlist. The synthesized RADIX 8 netlist
  runs a testbench of its own (unicast traffic and the start from unknown
  state), without the scoreboard, the reference matcher, multicast, drops,
  register tests or error injection.
* The input buffer's proofs are bounded at 15 to 18 cycles from reset
  (Verification plan, Formal proofs), and an induction on conservation did
  not close. A cell that comes back through a read is first allocated again
  at step 16, which the unicast proofs reach and the proof of conservation
  with multicast does not. The proofs replace the SECDED code by error-free
  stand-ins and dequeue no multicast cell, so the never-used allocation
  after an uncorrectable error and the multicast lanes are checked only by
  simulation.
* No test or proof makes a freed cell wait for the free list in the same
  cycle as an abort's return. A planted fault that drops the freed cell then
  survived tb_voq and the 17-cycle conservation proof.
* Every flush pass walks all RADIX rows, a reinitialization pass included,
  so a pass takes ``4 * CELL_BEATS + RADIX + 15`` cycles.
* At RADIX 4 ``top_disable_mc_member`` disables its witness output
  (``RADIX - 1`` is port 3, the disabled port), so it passes without showing
  that the other members keep serving the packet. It reaches its case from
  RADIX 8.
