# Sullana-XBAR

Sullana-XBAR is an input-queued crossbar switch with `RADIX` AXI4-Stream
ports (64 by default), 128-byte cells on 128-bit ports, virtual output queues
in a shared buffer per input, four traffic classes, and an iSLIP scheduler in
the Cross organization: every grant and accept arbiter is sliced across a
RADIX x RADIX array of crosspoint tiles, and each arbiter is a
programmable-priority Brent-Kung priority encoder. The RTL is Verilog-2005
and the block runs on one clock, aimed at 575 MHz in ASAP7.

This is release 1.0 of the block, and its ID register reads `0x58420100`
(major release 1, minor release 0). The features below are complete. The
clock at RADIX 64 and the layout of the array at RADIX 16 are missed, and doc/known_issues.rst gives
their best figures.

```
 s_axis[p] -> sxb_ing -> sxb_voq ---cells---> sxb_xbar ---> sxb_egr -> m_axis[q]
                           |  ^                  ^            |
                row events |  | dequeue          | select     | credits
                           v  |                  |            v
                         sxb_xpt <-----------> sxb_seq <------+
                     (tiles, garb, aarb)   (phase, credits, holds,
                                            classes, admission)
                APB4 -> sxb_csr (shadow config, group table, statistics, irq)
```

## Features

What works and is tested at the top level:

- Unicast packets of 64 to 9,216 bytes in every class, cut into cells and
  reassembled, with whole-packet reservation at the output.
- iSLIP with 1 to CELL_BEATS/2 iterations per cell time, pointers per class,
  strict priority for class 0 and weighted round-robin among the others,
  credit holds for long packets, and a class-0 reserve at every output. A
  flow of single-cell packets gets a cell every cell time at every legal
  ITERATIONS and CELL_BEATS.
- Ingress drops by reason (runt, giant, malformed TKEEP, destination, class,
  class threshold, no buffer, disabled input), never stalling the line, and
  exact at the threshold and buffer limits.
- Multicast through the group table with admission, holds and fanout
  splitting, in every class and near saturation.
- Port disable under traffic: the port's queued cells are flushed and
  counted at every input, it leaves every multicast fanout, its egress
  finishes only a packet already on the stream, and FLUSH_DONE and its
  interrupt follow within a stated bound, once the port's output has purged
  every source and every other output has purged the port. An enable
  applied before that is held until the flush is over, and the port then
  comes back without losing a packet. Error drops at an output never hold
  back its purges.
- SECDED on every input memory (data, cell links, headers, packet links and
  multicast records). A single-bit error is corrected and counted, an
  uncorrectable data or header word drops its packet whole at the output,
  and an uncorrectable link, header, length or record word reinitializes
  the input without handing a cell out twice. Until then the input follows
  no broken word, and every cell it still sends carries ERR. An output
  discards and counts a cell that fits no packet (a continuation without
  its first cell, a bad length or class) without losing reassembly memory.
- APB4 registers: shadow configuration applied at a round boundary, the
  256-entry group table, per-port statistics, logs and interrupts. The
  software header is `sw/sxb_regs.h`.

doc/known_issues.rst lists the missed clock at RADIX 64 and every other
open point. No test of the suites fails at present.

## Documents

- doc/interface.rst: ports, packets, drops, scheduling rules and registers.
- doc/architecture.rst: units, the cell-time pipeline and the scheduler
  boundary.
- doc/synthesis.rst: the synthesis flow and its figures at 575 MHz.
- doc/design_review.rst, doc/verification_plan.rst, doc/known_issues.rst.

## Build and test

```
make lint      # Verible format check, file lists, Verilator -Wall and slang on the shipped builds and on every module alone
make elab      # synthesis read of the whole design: no latch, loop, undriven or multiply driven net
make test      # every test suite in dv/tests/ on the simulator; T=glob selects, SIM=verilator switches
make coverage  # line, branch, toggle and cover-point coverage of fixed test sets on Verilator
make formal    # every SymbiYosys proof in dv/formal/, the longest first, one per core
make mutants   # the 30 one-line faults of dv/mutants/table.tsv, each against its test
make synth     # synthesis of the units, the tile array at RADIX 64 and the default build (not in CI)
make pnr       # place and route of the RADIX 8 build unit by unit and the array at RADIX 8 (not in CI)
make lint-full # lint plus Verilator on the default build and the array at RADIX 64 (not in CI)
```

`JOBS` sets the number of parallel jobs (all cores by default) and
`MEM_GB` the memory that the tests of `make test` may hold at once.
Verilator lints the top at RADIX 4 to 16 and every module alone at its
default parameters. The default build and the tile array at RADIX 64 are
too large for it in CI, so slang alone reads them there
(doc/known_issues.rst gives the figures). `make lint` runs 135 checks
besides the format and file-list checks, the longest first.

`make test` is the test command. `.ci/run` runs lint, elab, coverage,
formal, mutants and the tests (301) as the goals of one `make -j ci` with a
job per core, and every step takes its jobs from that make's jobserver, so
no more jobs run at once than there are cores (doc/verification_plan.rst,
Running). From a fresh clone with an empty HOME, CI on commit 8d8b591
passed in 44 minutes on two cores (2,658 s, with `nproc` giving 2), over
its aim of half an hour (doc/known_issues.rst). On commit 3bc33cd, which
changes only the coverage report's wording and documents, it passed in
14 minutes on eight cores (813 s). The tools behind each
step, and their versions, are in tools/README.rst.

## Measured results

Figures from the tests and targets named. The targets are the
specification's.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Zero-load latency, 64-byte packet, defaults | at most 56 cycles | 41 cycles worst over 6 phases | `top_latency` |
| Throughput, RADIX 16, 90% Bernoulli single-cell unicast, 20,000 cell times | every output at least 89.5/90 of its offered cells, no drops | worst output 0.9991 of offered (raw 0.893 to 0.913 cells per cell time), no drops | `top_throughput_r16` |
| Maximal matchings after 4 iterations, same traffic, measured cell times only | at least 97% | 99.99% (1 to 3 iterations: 0.64%, 53.77%, 97.14%) | `top_throughput_r16` |
| Fairness window, one output saturated by every input | one cell per input in every window of RADIX | no bad window at RADIX 4, 8, 16 and 64 | `top_fairness_r*` |
| Matching equal to the reference matcher | every cell time | no mismatch in any passing test, RADIX 4 to 128 | `sched_*`, `top_*` |
| Clock at RADIX 64, slow corner, per path group | 575 MHz (1739 ps) | missed. Default build: worst -338 ps, from the sequencer's admission broadcast (`bcast_lane_q`) into its table read, then the room and credit sums from the tiles' accept registers (-296 ps). Grant step +585 ps and accept step +418 ps in place, grant keys -150 ps, snapshot -178 ps, sxb_csr -214 ps from `paddr` (a block port) and -98 ps on its logs. Array alone: grant +588 ps, accept +418 ps. Units between their own registers: sxb_ing +17, sxb_voq -18, sxb_egr +83, sxb_xbar +951, sxb_seq -39, sxb_csr -29 ps | `make synth-NAME` on commit 050ef7d |
| Mutants killed | 30 drawn, at most two waived | 26 killed, 3 proved equivalent, 1 waived | `make mutants` |
| Scheduler proofs at RADIX 4 | permutation, pointer rule and progress bound proved, depth stated | All seven pass. The unicast pointer proof is unbounded by k-induction (k = 8). The permutation and multicast pointer proofs fail their induction step on the registered grant keys and run as bounded model checks of 8 cycles. Model check bounded at 12 cycles with 16-cell packets, progress at 10 cycles with two classes and multicast, and two cover runs show holds, the class 0 reserve and multicast residues within those depths | `make formal` in the CI rehearsal of commit 8d8b591 |
| Input buffer proofs at RADIX 4, ING_CELLS 16 | free-list conservation proved, depth stated | All seven pass, bounded at 15 to 18 cycles, none unbounded: conservation with multicast dequeue (15 cycles), unicast conservation (18 cycles, fails at step 13 on a planted free-list fault), ownership, order within a VOQ, multicast order, the read invariants and a cover run | `make formal` in the CI rehearsal of commit 8d8b591 |
| Line and branch coverage of the RTL, toggles of the top, the Brent-Kung prefix and the SECDED coders | 90% each | 100.0% of lines (2,649), 99.9% of branches (1,099 of 1,100), toggles 91.2% in `sxb_top` and 100% in the prefix and the SECDED coders, all 17 cover points hit, 4 exclusions with reasons. `sxb_bk_node` and `sxb_seq_sum` hold only continuous assignments and are in no figure | `make coverage` in the CI rehearsal of commit 8d8b591 |
| Layout, RADIX 8 build unit by unit and the array at RADIX 8, WC and BC | routed, no DRC, no negative setup or hold slack | met. Every net of the six units and the array routed with no DRC violation, and every block meets setup and hold at WC and BC (worst setup +12 ps at WC, `sxb_voq`, worst hold +16 ps at BC, `sxb_voq`). Every routed block was proved equal to its RTL, and the netlist test passed | `make pnr` on commit 050ef7d with this release's layout settings |
| Layout, array at RADIX 16, WC and BC | routed, no DRC, no negative setup or hold slack | missed. Routed with no DRC violation, hold met. Setup at WC -135 ps on the accept reports of the rows and columns, and -22 ps from `seq_row_en` into the grant keys | `make pnr-xpt16.sxb_xpt PNR_PARAMS_xpt16=RADIX=16 PNR_MAX_GB=16 BUILD=build_r16` on commit 050ef7d with this release's layout settings |

doc/synthesis.rst gives the synthesis and layout figures of every unit,
the failing paths of the default build, and the RTL they were measured on.
doc/verification_plan.rst describes the proofs, their depths and the
coverage run.
