Known issues
============

These are the tests that fail, the targets missed and the weaknesses found
so far, each with its reason. Tests named here are listed in
dv/tests/known_fail.txt, run in CI and are reported as known failures.

Failing tests
-------------

No test of the suites fails at present.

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
  RTL of commit ``37b3071`` it misses by 549 ps in the array run, through the column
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
* Verilator's lint of the default RADIX 64 build needs about 20 GB and ran
  for more than half an hour without finishing, so CI reads that build with
  slang only. ``make lint-full`` adds the Verilator run and has not
  completed here. Verilator does not lint ``sxb_xpt`` at RADIX 128 (slang
  does), and the array's RADIX 128 test runs on the simulator only.
* The scheduler's permutation proof and both pointer proofs are unbounded,
  by k-induction, and run with port disable, flushes and reinitialization
  (verification plan, Formal). The proof that every accept is of a queued
  cell, with the check of the tiles against the buffer model, is bounded at
  12 cycles with one class, and the progress proof at 10 cycles with two
  classes, multicast requests, fixed enables and no reinitialization. They
  run with packets of up to 16 and 12 cells and reach holds and the class 0
  reserve (their cover runs show it), but the matching proof reaches no
  multicast residue left after an accept. Both were cut from deeper runs
  whose frame times grew too fast. A flush strobe comes at least 31 cycles
  after its request, so neither bounded proof reaches one, and only the
  induction proofs see flushes. The progress bound (22 rounds at RADIX 4, 66 with
  multicast) lies beyond the depth and is checked through the round rules
  it rests on. Those are checked only at outputs that grant no multicast and
  inputs that hold no multicast grant in iteration 1, so the steps of the
  bound that rest on the cast turns are proved by no proof. In simulation
  ``a_progress_bound`` checks the whole bound.
* The induction proofs rest on two helper invariants of the harness (flush
  strobes only after a snapshot, and multicast idle where its requests are
  tied off). They are proved with the properties but are not among the
  simulation checkers.
* ``make formal`` runs fourteen proofs side by side, seven of the
  scheduler (two of them cover runs) and seven of the input buffer. In the
  last rehearsal of CI, with the twelve proofs of that time, it passed in
  621 s beside coverage and lint on eight cores. At a load average of 30 to
  40 its bounded proofs ran past the former limit of 1,200 s and were cut,
  so the limit (``FORMAL_TIMEOUT``) is now 3,600 s and a loaded machine cuts
  only a proof that hangs. The whole target has not been run since the
  matching, progress and buffer proofs changed. The proofs were run one to
  three at a time at load averages of 17 to 50 (Verification plan, Formal).
  The longest took 1,550 s of wall-clock time (voq_conserve_uc), and the
  one with most CPU time took 424 s (sched_progress). These runs were made
  on the RTL of commit ``f76b8d1``.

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
its lane free in the next cycle. Run through dv/mutants/run.sh with a
one-row table naming ``top_mc_retire_adm_r8``, the fault is killed by that
test as well.

Verilator
---------

Every testbench runs on Verilator 5.052 at RADIX 4 to 16, and the
verification plan (Verilator sweep) lists the results of the last sweep. CI runs the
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
  the shared machine, and on the same machine under heavy load the build of
  ``top_dw256`` took 3,293 s and the RADIX 16 build ran out of its 3,600 s.
  ``VERILATOR_CXX_OPT=-O0`` builds without optimization, as the coverage
  builds do: 773 s at RADIX 16 and 796 to 1,021 s for the builds with 4 or
  16 beats per cell, under the same load.
* The eight tests of tb_top that had not run on Verilator (the three at
  RADIX 16, ``top_dw256`` and the four with 4 or 16 beats per cell) have now
  run, ``top_dw256`` from an ``-Os`` build and the others from ``-O0``
  builds. All pass. ``top_throughput_r16`` ran out of its 900 s in
  ``make test`` on the ``-O0`` build and passed when run from that build
  without the limit, in 1,230 s of CPU time. Of the tests added with the flush and
  reinitialization, those at RADIX 8 ran in the coverage run and those at
  RADIX 16 have not run on Verilator, nor have the ``top_flush_reenable_*``
  tests and the sequencer smoke tests with the egress flag.

Test time
---------

* A RADIX 64 run of tb_top can restart twice on the simulator a few cycles
  after its start, on an internal fault of the simulator, and compile its
  build a second time. That adds about 50 s of CPU time before the first
  real cycle. Four of our six runs of it restarted, and the same command
  line restarted in one run and not in another. After a restart the
  compile cache keeps no reusable entry.
* The bound checkers take about half of the CPU time of tb_top: the
  fairness test at RADIX 32 took 84 s with them and 40 s without, and 66 s
  without the tile and grant arbiter checkers alone. A cycle at RADIX 64
  costs about 20 times one at RADIX 32, for four times the tiles.
* ``sched_r128_random_long`` (842 s in the last CI rehearsal) spends most
  of its time compiling the array of 16,384 tiles: we stopped its compile
  after 653 s of CPU time, before the first cycle, at 11.3 GB. It was not
  changed. The runner's memory budget now holds back other large runs
  while it is running, which lengthens CI on a machine of 24 GB.

Weaknesses
----------

* An egress takes the LEN of a first cell as the length the scheduler
  reserved. A LEN from 1 to ``MAX_PKT_CELLS`` that is larger than the
  reservation would let the output store more cells than its credit
  allows, and a packet dropped under the next first cell (Egress stream,
  Cells that fit no packet, in the interface specification) returns that
  LEN. The input takes LEN from its own reservation state, so only a fault
  outside the egress can cause it, and no test sends it.
* ``FLUSH_DONE`` waits for the disabled output's purge of every source,
  which takes two cycles per source and four per partial packet, so it comes
  later than the pass alone at every RADIX (Port disable and enable in the
  interface specification). At RADIX 64 with no partial packet it takes up
  to 193 cycles from the apply, against 114 before the hold. A walk that
  skipped the sources with no open packet would bring it back near the pass
  time, and has not been built.
* At a pass, every enabled output purges the port as a source too, and
  ``FLUSH_DONE`` waits only for the port's own output. A packet that the
  port's input sends after it is enabled again, or that a reinitialized input
  sends after its pass, could meet that purge at another output if the purge
  were still running. The purge of one source takes two cycles plus four per
  partial packet of that source, or more while cells arrive at that output,
  and the first cell of a new packet needs at least a round and the
  dequeue. We have not bounded the two against each other, and no test
  aims at it.
* ``sxb_voq`` keeps the per-VOQ queue state in flops, not behind
  ``sxb_ram_sp``. At RADIX 128 with 8 classes that is about 30,000 flops per
  input.
* The specification gives no bound on how long a group table write can be
  deferred while the table's read port is busy. Under multicast load a write
  took up to 1,516 cycles at RADIX 8 (``top_group_rewrite_*``).
* The progress bound (interface specification, Progress bound) covers
  multicast residues, holds and every class that strict priority allows,
  but not a VOQ of class 1 or up whose output also has requests of another
  class of 1 or up. The favored class follows the class last matched, so
  declined grants can keep moving it. It also does not cover an output
  short of room, where hold candidates win grant step 1 and an unreserved
  hold waits for credits that only the egress returns.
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
* ``make synth`` and ``make pnr`` ran on the RTL of commit ``37b3071``,
  before the egress checks on arriving cells, the first-cell flag of
  ``sxb_voq`` in one register and the wait of ``FLUSH_DONE`` for the
  output's purge. ``sxb_voq`` alone was laid out again after its
  admission path was shortened (``make pnr-r8.sxb_voq``, commit
  ``cc40935``), and met at both corners. ``sxb_egr`` and ``sxb_seq`` were
  not laid out again, and the netlist test and the equivalence of the
  other blocks were not repeated on the new RTL. Only ``sxb_egr`` was
  synthesized again alone (``make
  synth-sxb_egr``, one run each on the RTL before and after its checks on
  arriving cells). Its worst register-to-register slack fell from +137 to
  +32 ps, on the context read into the last-cell flags, and its worst slack
  from the crossbar inputs, with a third of the period left outside every
  port, from -83 to -137 ps, through the open flags into the free-list
  head. The layout estimate went from +0 to +3 ps.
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
  (Verification plan, Formal proofs). Inductions on conservation of length
  4, 6 and 8 did not close. They failed on helper invariants (of the flush
  walk, the read pipeline and the harness's counters) or did not finish. A
  cell that comes back through a read is first allocated again at step 16,
  which the unicast proofs reach and the proof of conservation with
  multicast does not. The proofs replace the SECDED code by error-free
  stand-ins, so the never-used allocation after an uncorrectable error is
  checked only by simulation. The proofs with multicast dequeue cells
  through the lanes, but a flush leaves every fanout alone there, so the
  lanes' flush counts and the chains they give up are checked only by
  simulation.
* A freed cell that waits for the free list in the cycle of an abort's
  return is reached at step 16 of voq_cover. The unicast conservation proof
  now runs to depth 18 and fails on the planted fault that drops the cell
  there (Verification plan, Input buffer). The conservation proof with
  multicast stops at depth 15 and does not reach the case.
* Every flush pass walks all RADIX rows, a reinitialization pass included,
  so a pass takes ``4 * CELL_BEATS + RADIX + 15`` cycles.
* Between ``voq_reinit_req`` and the reinitialization, a whole copy that got
  a cell presented up to ``CELL_BEATS + 5`` cycles before the request may
  be delivered or dropped for ``ERR``, because the specification does not
  say in which beat a cell already leaving takes the error. The scoreboard
  allows both, and the order and data of the cells sent in that window are
  not checked (verification plan, Flush and reinitialization). In the
  memory tests such a copy comes up after a packet-link or length error
  and has always been delivered. A copy that gets a cell in the drain
  itself is whole at the reinitialization only in
  ``top_ecc_link_drain_whole_r4`` and ``_r8``, where it is dropped at its
  output as required. In the other memory tests those copies are partial.
* Verilator's line coverage places no point on a continuous assignment
  without ``?:``, so much of the datapath, the whole of ``sxb_top.v`` and
  the SECDED coders are in no coverage figure.
