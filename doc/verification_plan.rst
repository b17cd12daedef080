Sullana-XBAR verification plan
==============================

We check the whole subsystem in one module-based testbench, ``tb_top``,
against a reference model built from doc/interface.rst and
doc/architecture.rst alone. The model has two halves. The packet scoreboard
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
* the statistics counters read over APB equal the scoreboard's counts
  (every port up to RADIX 16, else the first and last four ports);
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

Drops for threshold and buffer space depend on the input buffer's
occupancy, which the model knows only as an upper bound: cells of accepted
packets count until their last copy has left the block, and cells of
dropped packets for a few cell times after their last beat. When the bound
proves there was room at every new cell of a packet, that packet must be
accepted. Otherwise the model takes the outcome from the ingress outcome
wires (``ing_rx_pkt``, ``ing_drop``, ``ing_drop_rsn``) and only checks that
the reason is one the rules allow. A threshold drop is certain when a packet
has more cells than its class threshold. Expected counter values use the
model's reason where it is certain and the observed one otherwise.

A reset forgets every packet and returns the model's configuration to its
reset values.

Attributing an occupancy drop needs care when packets arrive back to back,
because the drop of one packet can be reported while the next has already
begun. The scoreboard gives such a drop to the newest packet that has
started and could have it. Tests in which occupancy drops are expected leave
at least 8 idle cycles between packets, so the attribution is exact there.

Tests
-----

The suite is dv/tests/suite_top.txt. Runs at RADIX 64 are kept short,
because a RADIX 64 build takes minutes to elaborate and simulates slowly.

======================= ========================================================
Test                    What it checks
======================= ========================================================
top_random_r4 .. r64    mixed sizes from 64 bytes to MAX_PKT_BYTES, all classes,
                        random destinations, random TREADY between 30% and
                        100% per sink, 5% malformed packets (runt, giant, TKEEP,
                        destination out of range, class out of range)
top_drops_r8            every ingress drop reason one packet at a time: runt,
                        giant, TKEEP on first, middle and last beats,
                        destination out of range, empty group, class, threshold,
                        disabled input, disabled destination, and no buffer
                        behind a stalled output
top_multicast_r8        one packet to each of six groups on an idle fabric
                        (single member, all ports, halves, empty group), then
                        40% multicast mixed with unicast under backpressure
top_port_disable_r8     disable at idle, FLUSH_DONE, traffic from and to the
                        disabled port dropped, enable again
top_dw64, top_dw256     DATA_W 64 and 256
top_cb4_it1, top_cb4_it2 CELL_BEATS 4 with one and two iterations
top_cb16_it1,           CELL_BEATS 16 with one and eight iterations
top_cb16_it8
top_nc1, top_nc8        one and eight classes
top_layout              the layout build (RADIX 8, ING_CELLS 64, EGR_CELLS 128,
                        MAX_PKT_BYTES 8192)
top_small               RADIX 4 with the smallest buffers (16 and 32 cells)
top_reset_mid_r8        reset in mid-traffic, then a beat and an APB read in
                        the first cycle after reset, then traffic again
top_rand_init_r8        random traffic from a random two-state start of the top
top_latency             zero-load latency of a 64-byte packet at the defaults
top_throughput_r16      uniform Bernoulli traffic at 90% load
top_fairness_r4 .. r64  every input saturating one output
top_jumbo_hold_r8       a 72-cell packet among single cells at a half-rate sink
top_b2b_flow_r8         one flow of back-to-back single-cell packets
top_b2b_64_r8           back-to-back 64-byte packets at one input
top_regs_r8             register map, reset values, shadow and apply, PSLVERR,
                        strobes, group table, interrupt and drop log
top_ecc_single_r8,      one or two flipped bits in every word of one input's
top_ecc_double_r8       data memory while 64 cells wait behind a stalled
                        output: data intact and ECC_CORR counted, or the hit
                        packets dropped at the output with EGR_ERR_DROP equal
                        to the packets lost, plus the log and the interrupt
======================= ========================================================

The identity and configuration words (ID, CONFIG0 to CONFIG2) are read at
the end of every test, so they are checked at every parameter set the suite
runs, the defaults included.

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
                                cells per output over      output, no drops
                                20,000 cell times after
                                2,000 of warm-up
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
counters equal the scoreboard's counts                   every test
APB wait states at most 4                                sxb_apb_master
======================================================== ===================

Cover points
~~~~~~~~~~~~

The following are printed by the tests that reach them and are what we
expect a coverage run on the second simulator to confirm: every drop counter
above zero (top_drops_r8), occupancy drops of both kinds, a hold set and
reserved (top_jumbo_hold_r8), a multicast admission, a retired multicast
packet and a hold set by an admission (top_multicast_r8), maximal matchings
after each iteration count, and TREADY low for an odd beat count.

Register block
--------------

``tb_csr`` drives ``sxb_csr`` on its own. It plays the sequencer, with an
apply strobe in the snapshot phase of every cell time and group table reads
in every other phase but the one after the snapshot, and it drives every
event input directly. A model written from the Registers section of
doc/interface.rst predicts every register, counter, log and interrupt bit.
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
=================== =========================================================

The counters are brought near their wrap by a hierarchical deposit into the
counter flops (``u_stats.g_port[p].g_cnt[k].cnt_q``), because counting to
2^32 by events would take hours. The suite runs at RADIX 4, 8, 16 and 64,
with one and eight classes, and with 4 and 16 beats per cell.

Not covered yet
---------------

Memory errors are injected only into the input data memory. Errors in the
cell link, header and packet link memories, and the reinitialization they
cause, have no top-level test. The injection reaches the data memory by a
hierarchical path that the specification does not give, so it is the macro
``SXB_TB_DATA_RAM`` in tb_top. A port disable in mid-traffic, with its flush and discard counts, is
not checked, because the scoreboard cannot yet predict which packets the
flush removes. Weighted class service at a shared output is checked only
through the matcher.

Running
-------

``make test T='top_*'`` runs this suite on the simulator and
``make test T='top_*' SIM=verilator`` on Verilator. Every testbench builds
on Verilator at RADIX 4 to 16, which is where line and branch coverage will
be measured. The random start of ``top_rand_init_r8`` needs a simulator
option, so its file list (tools/top_rand_init.f) lives with the tool
settings and Verilator cannot read it. ``top_rand_init_r8_vl`` runs the same
test from dv/tb/top.f and takes its random start from
``+verilator+rand+reset+2``. On the simulator it is an ordinary random test.

Verilator in CI
~~~~~~~~~~~~~~~

CI runs every suite on the simulator and a subset on Verilator. The subset
builds each testbench once, at its smallest RADIX, and runs every test that
shares one of those builds:

============== ==============================================================
Testbench      Tests on Verilator in CI
============== ==============================================================
tb_ram_secded  ram_secded, ram_secded_seed7
tb_csr         csr_radix4
tb_egr         egr_r4
tb_voq         voq_radix4
tb_seq_smoke   seq_smoke_r4
tb_xpt_smoke   xpt_smoke_r4
tb_sched       sched_r4_random, sched_r4_random_seed7, sched_pointers,
               sched_back_to_back, sched_jumbo_hold, sched_class_weights,
               sched_class_weights_311, sched_class0_reserve, sched_mc_turns,
               sched_mc_class0
tb_top         top_random_r4, top_fairness_r4
============== ==============================================================

The other Verilator runs stay outside CI because of their builds, not their
run times. A testbench that holds the tile array spends minutes compiling
C++ for every parameter set, and the RADIX 4 to 16 tests of the suites need
39 builds besides the subset's, 30 of them with the array. Tests that share a build cost seconds,
so they are in the subset. The rest are run with ``make test SIM=verilator``
before a release.

Verilator sweep
~~~~~~~~~~~~~~~

The last sweep ran every test at RADIX 4 to 16 (and the RAM tests, which
have no RADIX) on Verilator 5.052, 79 tests in all. Each build was made
before its tests, for the reason given in doc/known_issues.rst. 69 passed,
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
tb_top         top_random_r16, top_fairness_r16, top_throughput_r16, not run
               top_dw256, top_cb4_it1, top_cb4_it2, top_cb16_it1,
               top_cb16_it8
============== ===================================================== ===========

The sweep ran before the register block's checker gained its two
assertions on events that meet a clear. The simulator runs include them.

