Known issues
============

These are the tests that fail, the targets missed and the weaknesses found
so far, each with its reason. Tests named here are listed in
dv/tests/known_fail.txt, run in CI and are reported as known failures.

Failing tests
-------------

* ``top_port_disable_load_r16``: the reference matcher reports at cycle 665
  (seed 9), long before the disable at cycle 2741, that an admission of
  input 1 on lane 1, one cell long, over-commits output 10 (room -9). The
  scoreboard scores the flush itself without an error. The cause, in the
  sequencer's admission or in the matcher, has not been found.
* ``top_ecc_pkt_double_r8``: after packet-link errors reinitialize input 1,
  output 2 rests at 254 credits at idle (cycle 9488 at seed 65). The
  matcher, which adds every credit return it sees, also ends at 254, so
  2 cells of a reservation of input 1 were returned by no unit.
* ``top_ecc_mc_double_r8`` and ``top_ecc_mc_single_r8``: the testbench has
  no path into the multicast-record memory. The record SECDED and the
  reinitialization after an uncorrectable record are tested only in
  ``tb_voq``.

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
* ``make pnr`` and line and branch coverage are not part of this release.
  With port disable and reinitialization built, they are the next steps.
* The formal proofs of the scheduler are bounded at 13 to 16 cycles, two or
  three rounds after reset (verification plan, Formal). No output runs
  short of credit within that depth, so holds and the class 0 reserve are
  not reached, and the progress bound of 22 rounds at RADIX 4 is checked
  only through the round rules it rests on. No proof is unbounded: an abc
  pdr run was far from closing, and k-induction was not tried. The proofs
  leave out port disable, flushes and reinitialization, and all but the
  unicast pointer proof run with one class.
* ``make formal`` took 18 minutes on the loaded shared machine, more than
  the ten minutes aimed at, because each proof got about a sixth of a core.
  Its proofs used 74 to 234 s of CPU time each, so the four side by side
  should take about four minutes on a quiet machine, but that has not been
  measured.

Mutants
-------

25 of the 30 faults in dv/mutants/table.tsv are killed by their tests. Six
rows of the first draws left the table because their lines are gone (the
input buffer was split into four modules and the grant arbiter was
rewritten), four rows follow their lines into the files where these now
stand, and six rows were drawn to take the place of those that left.
dv/mutants/survivors.txt lists the survivors:

* m023 and m036 widen a zero extension that is truncated on assignment.
  eqy proves both equivalent at RADIX 4 (dv/mutants/equiv/).
* m031 is of the same kind. Its proof was made before this release and has
  not been run again, because it did not finish within five minutes on the
  shared machine.
* m030 is waived, because it changes the credit count only while its valid
  is low.
* m027 (an admission with an empty fanout taken by the lane) survives
  ``top_disable_mc_only_r8``. The tiles now end a lane packet that has no
  output left at once, so the fault may leave no trace, but no equivalence
  proof has been run.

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
* The top-level testbench cannot reach packet-link or multicast-record
  errors after the injection in the tests as written, because a stalled
  output's egress takes every queued cell first. ``tb_voq`` covers them.
* The scoreboard keeps the input buffer's occupancy as a lower and an upper
  bound that differ by the cells read in the last two cell times. A
  ``DROP_THRESH`` or ``DROP_NOBUF`` decided inside that window is taken from
  the ingress report and only checked for being allowed.
* The scoreboard follows the enables and the matching from wires inside the
  top (``csr_port_en``, ``seq_deq_*``, ``seq_xb_*``) and flushes from
  ``seq_flush_*`` and ``seq_reinit``. The matcher returns multicast
  reservations at the flush strobe, where the sequencer returns them during
  its reservation walk, earlier in the pass.
* Software must wait for ``FLUSH_DONE`` before it enables a disabled port
  again. Nothing in the block enforces it.
* Every flush pass walks all RADIX rows, a reinitialization pass included,
  so a pass takes ``4 * CELL_BEATS + RADIX + 15`` cycles.
