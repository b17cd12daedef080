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

Weaknesses
----------

* ``sxb_ram_sp`` keeps ``rdata`` after a read by relying on the macro output
  holding while it is not selected. The behavioural macro models do that, but
  a netlist simulation with the platform's own macro models would not.
* ``sxb_voq`` keeps the per-VOQ queue state in flops, not behind
  ``sxb_ram_sp``. At RADIX 128 with 8 classes that is about 30,000 flops per
  input.
* ``sxb_voq`` reports one ECC event per cycle, so several errors found in one
  cycle are counted once.
* The ECC log's 10-bit address field is one bit short for the input data
  memory at ING_CELLS 256 with CELL_BEATS 16.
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
* Not tested: counter wrap, an apply or group write landing in the apply
  cycle, port disable in mid-traffic, a destination disabled while a packet
  to it is arriving (the last-beat recheck), errors in the link, header and
  packet-link memories.
