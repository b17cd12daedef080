Known issues
============

These are the tests that fail, the targets missed and the weaknesses found
so far, each with its reason. Tests named here are listed in
dv/tests/known_fail.txt, run in CI and are reported as known failures.

Failing tests
-------------

* ``top_ecc_link_double_r4_s310``: the case is not reached. At RADIX 4 the
  memory test blocks output 2 with jumbos from inputs 0 to 3, the input
  under test among them, so a packet of input 1 leaves before the flip
  (cycle 878) and the jumbo meant to be arriving at the reinitialization has
  already arrived. The memory tests need RADIX 8 (Error injection in the
  verification plan). The seed sweep listed this run as passing, and it
  fails in the same way on the integration branch without the changes of
  this release.
* ``top_disable_mc_only_r4_s301`` to ``_s310``: the case is not reached (group
  3 of the seed sweep below). The test takes inputs 1 to 4 as sources and
  port ``RADIX - 3`` as the only member of its group. At RADIX 4 that port is
  input 1, and input 4 does not exist, so at every seed the packets are not
  admitted and part way across at cycle 100724 and the retirement counts
  differ from the sources' at cycle 101056.

Seed sweep
~~~~~~~~~~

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
3. **top_disable_mc_only at RADIX 4 (testbench).** The case is not reached,
   as described under Failing tests. The test needs a port that is neither
   one of its sources nor a member of its second group, and four sources
   that exist.
4. **Credit returned by the reservation walk (matcher).** The sequencer
   returns the reservations of admitted multicast packets row by row during
   its walk, and the matcher returned them at the strobe, so a hold
   reservation or an admission in between could use credit that the matcher
   did not have yet. For example, in ``top_port_disable_load_r4_s318`` the
   walk for input 3 returns 10 credits to output 1 at cycle 2162, and the
   sequencer reserves there the 8-cell hold of input 2 in the next cycle.
   The matcher now follows the walk (Reservation walk in the architecture
   description).

In the last run of every line of dv/tests/suite_top_seeds.txt, all runs of
groups 1, 2 and 4 passed. These failures remain:

===================================== ===== ====================================================
Test                                  Group Seen
===================================== ===== ====================================================
``top_disable_mc_only_r4_s301`` to    3     packets not admitted and part way across at cycle
``top_disable_mc_only_r4_s310``             100724, retirement counts of inputs 1 to 4 wrong
``top_ecc_link_double_r4_s310``       none  a packet of the input leaves before the flip
===================================== ===== ====================================================

Targets missed
--------------

* Clock at RADIX 64. ``make synth`` completes, and the default build misses
  575 MHz at the slow corner (Sullana-XBAR synthesis, Results). The grant and
  accept steps were restructured once (key vectors and a prefix OR instead
  of a key maximum, the keys held in flops beside the snapshot), the second
  attempt at the clock after the first tile design. Best figures per path
  group, all from ``make synth``: the accept step meets with 414 ps to
  spare in the array run on commit ``8a1b1d1`` and with 378 ps on the RTL
  as it stands (it missed by 192 ps in the first design). The grant step
  misses by 424 ps at best, in the array run of the first design. On the
  RTL as it stands it misses by 549 ps in the array run, through the column
  prefix tree from the row's matched state (``xpt_row_en_q``), and by
  904 ps in the default build. The worst path of the default build is the
  sequencer's admission read (``u_adm.read_class_q``, -946 ps), fed by the
  unbuffered ``phase_q`` broadcast, and the credit update misses by 715 ps.
  The column rooms reach the tile snapshot up to 361 ps late, the ingress
  allocation and abort run combinationally into the input buffer for about
  one and a half cycles (-831 ps), the input buffer's write data misses
  its memory by 403 ps through the SECDED encoder against the port budget,
  and ``sxb_voq``, ``sxb_seq`` and ``sxb_csr`` miss by 136, 17 and 56 ps
  between their own registers.
* Layout of ``sxb_voq``. ``make pnr`` fails on the RTL as it stands,
  because the routed ``sxb_voq`` misses setup at WC by 2.2 ps on three
  admission outputs (``voq_adm_len``, ``voq_adm_group``), against a third
  of the period outside the port. The path runs from the multicast lane's
  candidate class (``u_mc.cand1_class_q``) through 21 cells to the port,
  and the router's timing repair ended 24 ps short before routing. The
  best figure is +18 ps, on commit ``25c5ff0`` before the latest changes
  to the input buffer. Every other block meets setup and hold at both
  corners, routes without DRC violations and is proved equal to its RTL,
  and the netlist test passes.
* Branch coverage of one file. ``make coverage`` measures 99.4% of the
  lines and 98.6% of the branches in total, against the 90% asked, but
  85.7% of the branches of ``sxb_voq_ecc.v`` (Sullana-XBAR verification
  plan, Coverage). Its missed arms are a free-list link error logged first
  and an ECC count saturated by eight errors in one cycle. ``sxb_voq_mc.v``
  has 90.4% of its branches; its missed arms include a second chain waiting
  to be freed in a multicast lane and the log address of a bad record in
  the second admission candidate.
* Verilator's lint of the default RADIX 64 build needs about 20 GB and ran
  for more than half an hour without finishing, so CI reads that build with
  slang only. ``make lint-full`` adds the Verilator run and has not
  completed here. Verilator does not lint ``sxb_xpt`` at RADIX 128 (slang
  does), and the array's RADIX 128 test runs on the simulator only.
* The formal proofs of the scheduler are bounded at 13 to 16 cycles, two or
  three rounds after reset (verification plan, Formal). No output runs
  short of credit within that depth, so holds and the class 0 reserve are
  not reached, and the progress bound of 22 rounds at RADIX 4 is checked
  only through the round rules it rests on. No proof is unbounded: an abc
  pdr run was far from closing, and k-induction was not tried. The proofs
  leave out port disable, flushes and reinitialization, and all but the
  unicast pointer proof run with one class.
* ``make formal`` took 9.3 minutes in the CI rehearsal, where its eleven
  proofs ran side by side with coverage and lint on eight cores, using 50 to
  237 s of CPU time each. Its own aim was about ten minutes.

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
tests of the coverage run on Verilator.

* ``top_rand_init_r8`` does not build on Verilator, because its file list
  (tools/top_rand_init.f) holds the simulator's random-start options.
  ``top_rand_init_r8_vl`` runs the same test with
  ``+verilator+rand+reset+2``.
* ``top_port_disable_load_r8`` and ``top_port_disable_stalled_r8`` failed
  on Verilator before the reference model learned the pending first-cell
  rule and the discard counts of a disabled output (the same groups 1 and 2
  as the seed sweep). Both pass in the coverage run of the CI rehearsal.
* A Verilator build of tb_top for ``make test`` spends most of its time in
  the C++ compiler at ``-Os`` on one coroutine of about 150,000 lines, the
  testbench's test sequence. The build of ``top_random_r8`` took 1,458 s on
  the shared machine. The coverage builds compile at ``-O0``, and the same
  testbench built in 352 s there.
* ``top_random_r4`` and ``top_fairness_r4`` still carry a limit of 1,800 s,
  set when a test's time-out included its Verilator build. The runner now
  builds in a step of its own, so the limit could go back to 600 s, but it
  has not been changed.
* Eight tests of tb_top (the three at RADIX 16, ``top_dw256`` and the four
  with 4 or 16 beats per cell) have not been run on Verilator. Of the tests
  added with the flush and reinitialization, those at RADIX 8 ran in the
  coverage run.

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
  ``seq_flush_*`` and ``seq_reinit``. The matcher follows the reservation
  walk from ``seq_walk_valid`` and ``seq_walk_row``, but the walk does not
  name its pass, so the matcher predicts the port from the disables and
  reinitialization requests it has seen, taken in round-robin order. The
  specification does not say in which cycle a pass picks its port. When two
  ports start waiting within a cycle or two of each other on an idle block,
  the prediction can differ from the design's choice, and the matcher then
  reports the pass as a failure.
* Software must wait for ``FLUSH_DONE`` before it enables a disabled port
  again. Nothing in the block enforces it.
* ``make pnr`` gives the port delays of a block on one virtual clock,
  whose source latency spans both corners, so the setup check of an output
  can take an earlier latency at WC than the tree gives there. The worst
  path of ``sxb_voq`` is launched 228 ps down the tree and captured at the
  port at 118 ps (Sullana-XBAR synthesis, Results under Place and route).
  A mode per corner would give each corner its own latency, and has not
  been tried.
* ``make pnr`` lays out the RADIX 8 build unit by unit, each unit against
  port budgets of a third of the period, so a path from one unit into
  another is never timed in full after layout. The synthesis of the
  default build shows such paths failing (Sullana-XBAR synthesis, Failing
  paths).
* ``make pnr`` lays the tile array out at RADIX 4, where the grant step's
  column prefix tree is 4 tiles long against 16 in the array at RADIX 16
  (475,217 cells), which was never laid out. The array of the RADIX 8
  build (124,628 cells) was laid out once outside the target and met at
  both corners (Sullana-XBAR synthesis, Array at RADIX 8).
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
* No tb_top test retires a multicast packet at its admission
  (``seq_adm_retire``). The cover point ``c_mc_retired`` is hit once, by
  ``seq_smoke_r4``, where the testbench plays the buffers.
* Verilator's line coverage places no point on a continuous assignment
  without ``?:``, so much of the datapath, the whole of ``sxb_top.v`` and
  the SECDED coders are in no coverage figure.
