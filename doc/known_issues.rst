Known issues
============

These are the features not built yet, the tests that fail, the targets
missed and the weaknesses found so far. Each line gives the reason. Tests
named here are listed in dv/tests/known_fail.txt, run in CI and are reported
as known failures.

Features not built
------------------

* Reservations of admitted multicast packets are not returned when an input
  is reinitialized or an output disabled, because no unit tracks the unsent
  part of a lane's fanout.

Failing tests and scheduling limits
-----------------------------------

* ``top_port_disable_load_r16``: the matcher finds at cycle 665 (seed 9)
  that an admission of input 1 on lane 1, one cell long, over-commits
  output 10 by 9 cells. This comes long before the disable at cycle 2741,
  and the flush itself is scored without error.
* ``top_ecc_pkt_double_r8``: after the packet-link errors reinitialize
  input 1 twice, output 2 rests at 254 credits at idle (cycle 9488 at seed
  65). The matcher, which adds every credit return it sees, also ends at
  254, so 2 cells of a reservation of input 1 were returned by no unit.
* ``top_ecc_mc_double_r8`` and ``top_ecc_mc_single_r8``: no path into the
  multicast-record memory is given for injection yet.

Targets and runs
----------------

* Clock at RADIX 64: the default build misses 575 MHz in synthesis at the
  slow corner (doc/synthesis.rst, Results). The grant step fails by 335 ps
  and the accept step by 135 ps, the sequencer's hold state reaches the tile
  snapshot 360 ps late, the ingress allocation runs combinationally into
  the input buffer for about one and a half cycles, and ``sxb_csr`` fails by
  80 ps inside one statistics counter. The tile array alone misses by up
  to 533 ps against port budgets of a third of the period.
* Verilator's lint of the default RADIX 64 build needs about 20 GB and ran
  for more than half an hour without finishing, so CI reads that build with
  slang only and runs Verilator on every other shipped build, including the
  RADIX 16 build with the other parameters at their defaults. ``make
  lint-full`` adds the Verilator run of the default build and has not
  completed here.
* CI took 10.4 minutes on 8 cores from a fresh clone, just over its
  ten-minute aim. On a 2-core machine it will take several times as long.
  The Verilator subset has since gained the eleven tests that share its
  builds, which run in seconds each there, and CI has not been timed again.
* Verilator does not lint ``sxb_xpt`` at RADIX 128 (slang does), because it
  would take hours. The array's RADIX 128 test runs on the simulator only.
* ``make pnr``, coverage and formal proofs are not part of this release.
* Mutants: 25 of the 30 drawn faults are killed. Three survivors (m023, m024,
  m031) widen a zero extension that is truncated on assignment, and eqy
  proves them equivalent at RADIX 4 (dv/mutants/equiv/). m030 is waived
  because it changes the credit count only while its valid is low. m027
  survives because no test retires a multicast packet whose group has no
  enabled member. dv/mutants/survivors.txt lists them.
* One row of the first draw (an admission hold condition in ``sxb_seq_adm``)
  left the table because its line was changed, and one row from a second
  draw took its place.

Verilator
---------

Every testbench is meant to run on Verilator 5.052 at RADIX 4 to 16, and
doc/verification_plan.rst lists the results of the last sweep. CI does not
run the tests named here on Verilator.

* ``top_rand_init_r8`` does not build. Its file list, tools/top_rand_init.f,
  carries the simulator's random-start options, and Verilator stops with
  ``%Error: Invalid option: --two-state=random:7``. ``top_rand_init_r8_vl``
  runs the same traffic on Verilator with ``+verilator+rand+reset+2``.
* ``make test SIM=verilator`` counts a test's build in its time-out (600 s
  unless the suite line sets ``+timeout_s``), and every test of that build
  then fails with it. On the shared machine, with a load average of 30 to 85
  on 8 cores, the builds of tb_sched and tb_top took 4 to 11 minutes at
  RADIX 4 and 4 to 24 minutes at RADIX 8, nearly all of it in C++
  compilation, so several of those tests were reported as ``build timed
  out``. For the sweep we made each build first without a time-out and then
  ran its tests. A build step of its own in dv/run_tests.py would remove the
  problem.
* 21 tests at RADIX 4 to 16, nine of tb_sched and twelve of tb_top with
  parameters other than the defaults or at RADIX 16, have not been run on
  Verilator, because their builds had not finished when the sweep was
  stopped.
* ``sched_back_to_back_it1`` fails on Verilator as it does on the simulator
  (40 single-cell packets take 59 cell times, see above).

Weaknesses
----------

* ``sxb_ram_sp`` keeps ``rdata`` after a read by relying on the macro output
  holding while it is not selected. The behavioural macro models do that, but
  a netlist simulation with the platform's own macro models would not.
* ``sxb_voq`` keeps the per-VOQ queue state in flops, not behind
  ``sxb_ram_sp``. At RADIX 128 with 8 classes that is about 30,000 flops per
  input.
* ``sxb_voq`` reports one ECC event per cycle, so several errors it finds in
  one cycle are counted once. The register block adds a count per input and
  kind, and ``sxb_top`` passes each buffer event on as a count of one until
  the buffer reports counts.
* ``sxb_voq.v`` holds about 840 lines of logic, past the 600-line guide.
* A port disable lets one more packet through than the specification allows
  when the sink is stalled, because the egress counts a packet as started
  when its sender takes it, not at its first accepted beat.
* A continuation cell that reaches an egress after its context was purged
  would corrupt that egress's free list. Purges come only after the drain,
  and a checker asserts it.
* The scoreboard keeps the expected copies of a packet that is dropped for
  occupancy after its last beat until a later packet of the same flow passes
  them, so its count of outstanding packets stays above 0 when no such
  packet follows. ``drain`` then times out. The cases in tb_top_cases.svh
  take such copies out while they drain.
* The specification gives no bound on how long a group table write can be
  deferred while the table's read port is busy. Under multicast load a write
  took up to 500 cycles at RADIX 16 and 1,516 at RADIX 8
  (``top_group_rewrite_*``), longer than the 64 polls of ``BUSY`` that
  ``write_group`` in tb_top.sv waits.
* The scoreboard attributes an occupancy drop (``DROP_THRESH``,
  ``DROP_NOBUF``) to the newest started packet that could have it, which is
  exact only with idle cycles between packets.
* Not tested at the top level: port disable in mid-traffic, a destination
  disabled while a packet to it is arriving (the last-beat recheck), errors
  in the link, header and packet-link memories.
* The scoreboard keeps the input buffer's occupancy as a lower and an
  upper bound that differ by the cells read in the last two cell times. A
  ``DROP_THRESH`` or ``DROP_NOBUF`` decided inside that window is taken from
  the ingress report and only checked for being allowed.
* The scoreboard follows the enables and the matching from wires inside the
  top (``csr_port_en``, ``seq_deq_*``, ``seq_xb_*``) and flushes from
  ``seq_flush_*`` and ``seq_reinit``. The matcher checks the matching every
  cell time and ties enable changes to the apply, but not when a flush
  comes.
