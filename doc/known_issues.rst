Known issues
============

These are the features not built yet, the tests that fail, the targets
missed and the weaknesses found so far. Each line gives the reason. Tests
named here are listed in dv/tests/known_fail.txt, run in CI and are reported
as known failures.

Features not built
------------------

* Port disable and input reinitialization. ``sxb_voq`` ignores
  ``seq_reinit`` and ``seq_flush_*``, so queued cells are not flushed, a port
  disable never completes (``FLUSH_DONE`` stays clear) and a double-bit error
  in a link, header or packet-link memory raises ``voq_reinit_req`` with no
  recovery. Tests ``top_port_disable_r8`` and ``top_regs_r8`` fail on it.
* Reservations of admitted multicast packets are not returned when an input
  is reinitialized or an output disabled, because no unit tracks the unsent
  part of a lane's fanout.
* The multicast record arrays in ``sxb_voq_mc`` have no SECDED.

Failing tests and scheduling limits
-----------------------------------

* ``sched_back_to_back_it1``: with ITERATIONS 1, one VOQ of single-cell
  packets is matched in at most 2 of every 3 cell times. The buffer learns
  that a length slot was used from the dequeue command in phase 1, which is
  the snapshot phase when ITERATIONS is 1, so the refill misses the next
  snapshot. Earlier notice of the accept, or a third slot, would fix it.
* With ITERATIONS 1 a hold won in grant step 1 is recorded after the next
  snapshot. The owner's first cell is then judged by room for one round, and
  a second candidate that wins the next round is dropped, which costs the
  output a round without a grant.
* The multicast tests run below the load at which admissions set holds,
  and no test retires a packet whose group has no enabled member. The
  reference matcher follows admission holds through ``seq_adm_hold``, but no
  test has been written for them.

Targets and runs
----------------

* Clock at RADIX 64: the tile array was synthesized at RADIX 16 only, where
  it meets 1739 ps after repair (34 ps to spare, grant step -214 ps before
  repair). The RADIX 64 run of ``make synth`` ran out of memory on a shared
  machine and has not completed, so the default build's clock is not
  measured. A Brent-Kung column gains four levels at RADIX 64, and the grant
  step is expected to need its rank key registered at the snapshot.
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
* Eight tests of tb_top (the three at RADIX 16, ``top_dw256`` and the four
  with 4 or 16 beats per cell) have not been run on Verilator, because their
  builds had not finished when the sweep was stopped.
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
* The scoreboard attributes an occupancy drop (``DROP_THRESH``,
  ``DROP_NOBUF``) to the newest started packet that could have it, which is
  exact only with idle cycles between packets.
* Not tested at the top level: port disable in mid-traffic, a destination
  disabled while a packet to it is arriving (the last-beat recheck), errors
  in the link, header and packet-link memories.
