Known issues
============

These are the tests that fail, the targets missed and the weaknesses found
so far, each with its reason. Tests named here are listed in
dv/tests/known_fail.txt, run in CI and are reported as known failures.

Failing tests
-------------

No test fails at present.

Targets missed
--------------

* Clock at RADIX 64. The default build misses 575 MHz at the slow corner
  by 338 ps (``make synth-sxb_top`` on commit ``050ef7d``). Its worst paths
  run from the sequencer's admission broadcast (``u_adm.bcast_lane_q``)
  into its table read and flight registers (-338 ps, 21 levels) and from
  the tiles' accept registers into the sequencer's room and credit sums
  (-296 ps). In place, the grant step meets with 585 ps to spare and the
  accept step with 418 ps, the grant keys miss by 150 ps and the snapshot
  by 178 ps. ``sxb_csr`` misses by 214 ps from ``paddr``, a port of the
  block with a third of the period outside, and by 98 ps between its own
  registers on the error logs. Best figures per path group from the unit
  runs of ``make synth-NAME`` on the same commit, each against a third of the
  period outside its ports:

  - Grant step: meets with 588 ps to spare in the array at RADIX 64
    (``sxb_xpt``), from the accept registers of other tiles
    (``aarb_acc_mc_q``).
  - Accept step: meets with 418 ps to spare in the array.
  - Grant keys: miss by 209 ps between registers, from a tile's unicast
    count (``tile_uc_one_q``) into ``garb_therm_q``, and by 344 ps from the
    column rooms (``seq_col_roomn``) at the port budget. The snapshot
    misses by 306 ps from the same ports.
  - Sequencer: misses by 39 ps between its own registers, from the hold
    length into the room sum (``room0_q``), and by 217 ps from
    ``xpt_col_hold_set`` at the port budget. The admission read misses by
    87 ps against the budget of ``voq_adm_req``.
  - Units between their own registers: ``sxb_ing`` +17 ps, ``sxb_egr``
    +83 ps, ``sxb_xbar`` +951 ps, the tile +28 ps. ``sxb_voq`` misses by
    18 ps, from the committed queue (``u_queue.commit_voq_q``) into
    ``u_queue.pend_first_mem``, and ``sxb_csr`` by 29 ps, from a drop
    event into a statistics counter.
  - Boundaries between units: in the default build no path into or out of
    the ingress, the egress or the crossbar fails. The failing paths
    between units are the accept registers of the tiles into the
    sequencer's sums (to -296 ps), a tile's first-pending flag into a
    column's hold registers (``tile_uc_first_q``, -29 ps), and the
    sequencer's admission broadcast into the input buffers (-63 ps, from
    ``bcast_retire_q``). The broadcast starts at a
    single register that drives every port, which a copy per group of
    ports would shorten; that was not done in this release.
* The array at RADIX 16, the size that the specification asks, is laid
  out only outside ``make pnr``, which lays out the array at RADIX 8 (64
  tiles, a column prefix tree of 8 tiles against 16). Its one layout with
  the flow settings of this release, on the RTL of commit ``050ef7d``
  (12.5 GB), routed with no DRC violation, met hold and was proved equal to
  its RTL, and missed setup at WC by 135 ps (TNS -23,758 ps): on the
  accept reports of the rows and columns (``xpt_row_acc_cnt``,
  ``xpt_row_acc_class``, ``xpt_col_acc_class``), which count or OR the
  tiles' accept registers across a row against a budget of 600 ps, and by
  up to 22 ps from ``seq_row_en`` across a row into the grant keys
  (Sullana-XBAR synthesis, Array at RADIX 16). A flop of its own for
  ``seq_row_en`` was written and tested apart from this release and is not
  in it.
* Verilator does not lint the default build or the tile array at RADIX 64
  in CI. Run alone under a limit of 10 GB, its lint of the array at RADIX
  64 reached the limit after 2.8 minutes and was stopped. The lint of the
  default build needed about 20 GB and ran for more than half an hour
  without finishing. ``make lint`` reads both with
  slang only, and ``make lint-full`` (not in CI) adds the two Verilator
  runs, which have not completed here. Verilator does not lint ``sxb_xpt``
  at RADIX 128 (slang does), and the array's RADIX 128 test runs on the
  simulator only.
* The unicast pointer proof is unbounded, by k-induction at ``k = 8``, and
  runs with port disable, flushes and reinitialization (verification plan,
  Formal). On the registered grant keys the induction steps of the
  permutation proof and of the multicast pointer proof fail at ``k = 8``, on
  the helper invariant of the class ranks, which is not inductive alone.
  Both now run as bounded model checks of 8 cycles (their base cases), so
  the permutation property and the multicast pointer rule are proved only
  to that depth, and no bounded proof of the scheduler reaches a flush
  strobe. The proof that every accept is of a queued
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
  tied off), and the pointer proofs on three more (the registered grant
  keys, the turn and pointer copies of a grant step, and the class ranks of
  every output). All are proved with the properties. The keys and copies
  are checked in simulation by ``sxb_xpt_garb_chk``, and the other three
  are not among the simulation checkers.
* ``make formal`` runs fourteen proofs, seven of the scheduler (two of
  them cover runs) and seven of the input buffer, at most one per core and
  the longest first. Run alone on commit ``3e4d42e`` they took 2,605 s of
  CPU time in all, the longest (``sched_progress_cover``) 375 s, against a
  ``FORMAL_TIMEOUT`` of 3,600 s (verification plan, Formal).
* The pointer bit fault of the verification plan's table of planted faults
  (the eligible request's pointer bit held at 1) passes the progress proof
  in its present form, because its effect first shows at step 10 and the
  proof is bounded at 10 cycles. It was caught at step 10 by the earlier
  form of 16 cycles with one class. No other proof of this tree has been
  run against it.

Mutants
-------

26 of the 30 faults in dv/mutants/table.tsv are killed by their tests.
dv/mutants/survivors.txt lists the survivors:

* m023, m031 and m036 widen a zero extension that is truncated on
  assignment. eqy proves each equivalent at RADIX 4 (dv/mutants/equiv/).
  The three proofs ran again on this RTL, side by side on the loaded
  shared machine, and took 20 to 25 minutes each for 2,410 to 3,761
  partitions.
* m030 is waived, because it changes the credit count only while its valid
  is low.

The split of the array, the registered input-side boundaries and the
pipelined sequencer moved most lines. Eighteen rows follow their statements
to new lines in their own files: m001, m022 (``sxb_ing``), m002
(``sxb_voq_links``), m023 (``sxb_voq``), m034 (``sxb_voq_queue``), m003
(``sxb_seq``), m006, m012, m021 (``sxb_seq_adm``), m009, m013, m026
(``sxb_csr_grp``), m014, m031, m032, m037 (``sxb_csr``), m036
(``sxb_csr_stats``) and m019 (``sxb_tile``). Where the old text stands more
than once in a file (m003, m019, m022, m034), the row takes the copy that
git history shows to be its statement. The other nine rows still stand on
their lines.

m018, m027 and m035 left the table. Their statements in ``sxb_xpt`` (the
snapshot and accept-step decodes and the admission of a multicast lane)
now stand in ``sxb_xpt_phase`` and ``sxb_xpt_row`` with new signal names,
so their old text is in no file, and we do not rewrite the text of a row.
A draw of six with seed 3 gave the rows that took their place, and its
three datapath rows were added as m038 (the count of cells skipped in a
drain, ``sxb_voq_links``), m039 (the first-cell flag of a multicast lane,
``sxb_voq_mc``) and m040 (the ``CONFIG1`` address decode, ``sxb_csr``).
m038 and m039 survived ``top_random_r4``, the test that the draw named,
which injects no memory error and did not notice the flag. m038 now runs
against ``top_ecc_link_double_r8``, where ``sxb_voq_chk`` and the
statistics check both find a wrong cell count at the reinitialization, and
m039 against ``top_multicast_r8``, where the egress checker sees a first
cell over a partial packet. The carry-save room sums of the sequencer
changed no file that holds a row, and ``make mutants`` passed again after
them with the same counts.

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

* A run of tb_top can restart twice on the simulator a few cycles
  after its start, on an internal fault of the simulator, and compile its
  build a second time. We saw it at RADIX 64 and 128, and at RADIX 16 on a
  heavily loaded machine, where ``top_dr_jumbo_last2_r16`` then ran out of
  its 1,800 s (1,273 s of CPU time against 249 s in a run without the
  restart) and ``top_port_disable_two_r16`` took 470 s against 25 s. Such
  a restart can therefore fail CI on a time-out, and nothing in the
  project controls it. That adds about 50 s of CPU time before the first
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

* CI on two cores took 44 minutes (2,658 s) on commit ``8d8b591``, over
  its aim of half an hour. On eight cores it took 14 minutes (813 s) on
  commit ``3bc33cd``, but the tests of ``make test`` used 2,979 s of CPU
  time there against 2,094 s on two cores. The simulator's helper threads,
  which it sizes by the cores it may use, are the likely cause: in an
  earlier measurement a run of ``top_random_r8`` from
  the compile cache took 16 to 21 s of user time on eight cores and 2.6 to
  3.7 s with ``--build-threads 1``, which tools/tools.mk does not yet pass.
  The test runner also asks the jobserver for a token only once a second,
  while the other steps' sub-makes wait on it, so on many cores the tests
  get fewer jobs and end last (verification plan, Running, CI).

* The coverage builds count toggles only in the toggle units. Verilator's
  control file turns every kind of coverage off at once, so
  dv/coverage/toggle_off.py turns coverage off on the lines that declare
  signals at module level in the other files, found by a text pattern. Such
  a line holds no line, branch or cover point today (the figures came out
  the same as with separate toggle builds), but a later line that declared
  a signal and also held a statement would drop out of the figures with no
  message.
* ``make mutants`` takes a test's baseline from its log of ``make test``
  when the log is newer than every source, holds the command the runner
  would give now and exactly one ``TEST PASSED`` with no error line. The
  log records no exit status, so a test that printed its pass and then
  exited non-zero without an error line would be taken as passing. The
  simulator prints an error line before every non-zero exit we have seen.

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
* The purge bound of an output rests on cells arriving in one fixed phase
  of the cell time (``a_sop_phase``). The engine's worst case, ``7 + 4 *
  N`` cycles (architecture description, Purge), was worked out with a
  small exhaustive model of the purge engine outside the repository, not by
  a proof. The egress tests measure at most 39 cycles for ``N`` of 8 under
  the worst traffic they send, against 60 in the interface specification.
* A pass whose end did not wait for the purges at other outputs loses no
  packet in the top-level tests. On such a copy of the RTL the
  ``top_purge_reenable_*`` tests re-enable the port at ``FLUSH_DONE`` while
  two or more outputs still purge it, but the port's first new cell reaches
  those outputs about 43 cycles after the done, long after their purges of
  3 or 4 packets are over. The copy fails only on the checkers
  (``a_done_after_purges`` and ``a_flush_done_bound``), not on the
  scoreboard.
* ``a_flush_done_bound`` (``sxb_seq_flush_chk``) counts ``N`` as every
  packet that could still be open at the port's own output, because the
  start of its purge cannot be seen from the top, so its ``EGR`` term can
  be looser than the specification's. It runs in tb_top only, and its
  lines at RADIX 64 were not run with it before CI. In the 109 tests run it
  checked 142 dones with a least margin of 5 cycles. It stands in
  dv/checkers/sxb_seq_chk.sv beside the sequencer's checkers, so in the
  sequencer's own testbenches, which hold no ``sxb_top``, the simulator
  warns that its bind has no target.
* The tests of a held enable read the enable rule at the top from
  ``csr_port_en``. The scoreboard and the matcher follow that wire and do
  not model the hold themselves.
* ``top_purge_err_cb4_it2`` cannot send at the top the traffic that starved
  a purge before: a drop under a first cell needs a cell that the
  specification's drain rules never let arrive, and the shortest legal
  packet at ``DATA_W`` 128 lets the sender free one cell per cell time. It
  passed on the RTL before the change too. The egress tests
  (``egr_purge_progress*``) send the full traffic.
* The abort that the ingress sends in the cycle after a reinitialization,
  and the reinitialization count without its cells, are checked by an
  assertion (``a_reinit_count``) in every test, but no test places a drop
  in the reinitialization cycle. No test changes a group's live bit while
  packets to that group arrive, so the one-cycle-old group vector at the
  ingress is not exercised at its edge.
* ``sxb_voq`` keeps the per-VOQ queue state in flops, not behind
  ``sxb_ram_sp``. At RADIX 128 with 8 classes that is about 30,000 flops per
  input.
* The group table write bound (``CELL_BEATS + 1`` cycles, interface
  specification, Multicast group table) is asserted in every top-level test
  (``a_grp_write_bound``). ``top_group_write_bound_r8`` and ``_r16`` write a
  group at every phase of the access on a quiet block, then rewrite groups
  24 times under traffic that is 85% multicast, with sinks ready 60 to 100%
  of cycles. The longest write took 13 cycles from the access to ``BUSY``
  seen clear by the APB master at both sizes (commit ``5398501``). Every
  admission of a rewritten group that the tests timed came after its write
  was due and none in the window before it, so the cycle between the old
  and the new entry is checked only by the assertion.
* ``seq_row_en`` is the AND of the sequencer's enable flop and the two
  mask flops of ``sxb_seq_flush``, not a flop of its own. The admission
  broadcast (``seq_adm_*``) leaves one set of flops for every ``sxb_voq``
  and the array, without copies per group of ports.
* Each output slice of the sequencer forms its credit and rooms from 10
  sums in parallel, fed by 15 carry-save parts, so ``sxb_seq`` grew from
  about 65,000 to 161,000 cells in the default build.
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
  walk from ``seq_walk_valid`` and ``seq_walk_row``. The walk does not name
  its pass, so the matcher takes the pass's start from the cycle of walk
  row 0, which comes ``2 * CELL_BEATS + 14`` cycles after it (the DRAIN time
  of the architecture description plus one cycle), and picks the port by
  the pass rules of the interface specification. It does not predict the
  cycle a pass ends and follows the row release from ``egr_flush_busy``
  and ``seq_flush_done`` instead, so a release at the wrong cycle is seen
  only through the matching that follows.
* ``top_dr_jumbo_last2_r8`` runs at RADIX 8 with four iterations, where a
  jumbo accepted at its output in iteration 4 came too rarely to wait for
  (none in 100 bursts). It checks iteration 3, and ``top_dr_jumbo_last2_r16``
  checks iterations 3 and 4. Even there the case is rare (one second jumbo
  kept back after an iteration 4 accept in 80 bursts at its seed, none at
  another seed), so a change of stimulus can lose it. The case as first posed in the review of the
  grant step (two jumbo first cells accepted at one output in one round)
  cannot happen, so these tests take a jumbo accepted in iteration K-1 or K
  and a second one in the next round.
* The margin of ``sxb_voq`` at WC is 12 ps, and it comes from a placement
  density of 0.70. At the flow's 0.60 the same flow missed by 17 ps on
  ``voq_adm_req`` (Sullana-XBAR synthesis, Place and route, Results), so a
  small change of the unit or of the flow can make ``make pnr`` fail there.
* ``make pnr`` lays out the RADIX 8 build unit by unit, so a path from one
  unit into another is timed as two halves, each against the arrival time
  that the constraints give the signal (Sullana-XBAR synthesis, Port
  budgets), and never in full after layout. The arrivals are read from the
  RTL's structure, not measured in a layout of two neighbours together.
* The top-level RTL testbench reaches into the design by hierarchical
  names and does not build on a netlist. The synthesized RADIX 8 netlist
  runs a testbench of its own (unicast traffic and the start from unknown
  state), without the scoreboard, the reference matcher, multicast, drops,
  register tests or error injection.
* The input buffer's proofs are bounded at 15 to 18 cycles from reset
  (Verification plan, Formal proofs). Inductions on conservation of length
  4, 6 and 8 did not close. They failed on helper invariants (of the flush
  walk, the read pipeline and the harness's counters) or did not finish. A
  cell that comes back through a read is offered again at step 12 and
  allocated again beyond the 20 cycles of the cover run. The ingress model
  presents its decisions in the cycle it makes them, so an abort that comes
  in the cycle after a reinitialization, whose cells the reinitialization
  count leaves out, is checked only in simulation (``a_reinit_count``). The
  proofs replace the SECDED code by error-free
  stand-ins, so the never-used allocation after an uncorrectable error is
  checked only by simulation. The proofs with multicast dequeue cells
  through the lanes, but a flush leaves every fanout alone there, so the
  lanes' flush counts and the chains they give up are checked only by
  simulation.
* A freed cell that waits for the free list in the cycle of an abort's
  return is reached at step 12 of voq_cover, within the depth of
  both conservation proofs. The unicast conservation proof fails on the
  planted fault that drops the cell there (Verification plan, Input
  buffer). The proof with multicast was not run on the fault.
* Every flush pass walks all RADIX rows, a reinitialization pass included,
  so passes start up to ``4 * CELL_BEATS + RADIX + 19 + 7 * M`` cycles
  apart (Passes, in the interface specification).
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
* The line and branch totals of ``make coverage`` count only the files
  that some test of the run builds. A file that no test builds any more
  would leave the totals and be printed only as a miss with no points,
  like ``sxb_bk_node`` and ``sxb_seq_sum``, which hold none.
* Verilator's line coverage places no point on a continuous assignment
  without ``?:``, so much of the datapath is in no line figure. ``make
  coverage`` counts toggles instead for ``sxb_top.v``, ``sxb_bk_prefix.v``
  and the SECDED coders only, on the RADIX 8 build and the coder widths of
  tb_ram_secded. The continuous assignments of the other files are in no
  figure. Two modules of this release hold nothing else (``sxb_bk_node``,
  one node of the prefix trees, and ``sxb_seq_sum``, the sequencer's
  carry-save adder), so the coverage report lists them as misses with no
  points, and they are not among the toggle units.
