# Kaveh-NTB

Kaveh-NTB is a four-host PCIe non-transparent bridge in synthesizable SystemVerilog. It joins four PCIe 5.0 x8
endpoint controllers at their 512-bit transaction-layer ports on one 575 MHz clock, forwards memory requests and
completions between the hosts through translation windows, and keeps each host's traffic, credits, resets and
errors away from the others.

```
   host 0        host 1        host 2        host 3
     |             |             |             |
  controller    controller    controller    controller
     |             |             |             |
 +---+-------------+-------------+-------------+---+
 | port slice, one per port:                        |
 |  ingress: straddled beats, BAR0/BAR2/BAR4,       |
 |    translation, partition, aperture, firewall,   |
 |    completion lookup, fence                      |
 |  cell buffer: 512 x 64 B cells, SECDED, queues   |
 |    per destination and class, purge walk         |
 |  egress: prefetch, ordering, weighted deficit    |
 |    round robin, token buckets, read and payload  |
 |    splitting, stall score, data side, packer     |
 |  tracker: 256 tags, split chains, held           |
 |    completions, timeouts, quarantine             |
 |  local unit and MSI-X queue: internal source     |
 +--------------------------------------------------+
 | shared: register file (AXI4-Lite, four BAR0),    |
 |   doorbells, messages, scratchpads, MSI-X        |
 |   tables, pair counters, containment sequencer   |
 +-------------------------+------------------------+
                           |
                 management processor (AXI4-Lite)
```

The specification is in `doc/interface.rst` (ports, formats and the outcome of every TLP), `doc/registers.rst`
(register map, with the C header `include/kntb_regs.h`) and `doc/architecture.rst` (units, pipelines, storage and
budgets). `doc/ordering_model.rst` gives the ordering and containment rules and the Murphi models in `model/` that
checked them, `doc/design_review.rst` the faults found in review and what covers each, and `dv/testplan.rst` the
test plan. The tools that run each step, with their versions, are listed in `tools/README.rst`.

## Features

- Four ports with straddled receive and transmit beats, at most two TLP starts per beat.
- BAR2 direct windows per peer and 256 BAR4 segments per port, checked against the partition matrix, the destination
  aperture and a 32-entry requester-ID firewall, with entry rewrites applied to the next TLP.
- Cell buffer of 32 KB per port in four single-port banks with SECDED, per-class reserves, per-destination caps and a
  split-read pool, and injection of cell errors from management.
- PCIe ordering per source and destination pair with windowed sequence stamps, relaxed and ID-based ordering, and
  MSI-X writes ordered behind the posted writes that preceded their doorbell.
- Weighted deficit round robin between sources with token-bucket caps, checked against the destination's credits.
- Posted writes split at the destination's Max Payload Size, reads split at its Max Read Request Size into tracked
  sub-requests, and completions re-split to the requester's Max Payload Size on its read completion boundary and on
  4 KB, with completion tails joined to the next completion of the read and the cells ahead of a held tail freed
  once the pieces before it have been read.
- Non-posted tracker of 256 entries per port with 10-bit tags, 32 entries reserved per source, split chains, held
  completions, one error completion per read, the first entry of a split read held until the read ends,
  timeouts from 50 µs to 64 ms and quarantine of late completions.
- Containment of a port on link down, hot reset or function-level reset (fence, purge of every queue, CA answers,
  marks of completions behind purged writes, tag reclaim, management release held while completions of the
  previous containment wait), also of several ports at once, and blocking of a host that withholds credits.
- Register file with lock bits and staged 64-bit entries, doorbells, messages and scratchpads per host pair, MSI-X
  tables and pending bits per host, 48-bit pair counters, first-error capture with header log, and the management
  interrupt.
- Bound checkers on every unit, formal proofs of the ordering window, scheduler service, read splitting, the cell
  buffer free lists and the tracker, and a reference model that predicts every TLP and the final memory of each host.

## Measured results

Figures of the simulator are from the first simulator on this build.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Fair sharing, 256-byte writes from three hosts at weights 4:2:1, 200,000 cycles | each share within 5% of its weight | 0.5715, 0.2857, 0.1428 (weights give 0.5714, 0.2857, 0.1429) | `make test` (`fair_share`) |
| Destination utilisation on cycles with credits | at least 95% | 100.00% | `make test` (`fair_share`) |
| Stall isolation, one host withholding all credits | at most 5% loss | 0.15% | `make test` (`stall_isolation`) |
| Stall isolation, one host withholding non-posted credits | at most 5% loss | 2.09% | `make test` (`stall_isolation_np`) |
| Stall isolation, credits returned in a trickle | at most 5% loss | 0.01% | `make test` (`stall_isolation_trickle`) |
| Read throughput, 512-byte reads at 1.5 us completion latency | at least 90% of the completion beat rate | 100.0% | `make test` (`read_throughput`) |
| Read throughput with 64-byte completions | at least 90% | 100.0% | `make test` (`read_throughput_64b`) |
| Read throughput with 64-byte completions toward a requester with `rcb_128` set | at least 90% | 36.8% (known issue 4) | `make test` (`read_throughput_64b_rcb`) |
| Joined completion rate, 64-byte completions toward a 128-byte boundary, one unit | one a cycle | 128 completions in 128 cycles | `make test` (`reseg_unit`) |
| Read throughput, 4 KB reads split at a Max Read Request Size of 512, split-read pool of 128 cells | at least 90% of the pool bound (0.1336 beats per cycle) | 0.1587 beats per cycle | `make test` (`read_throughput_split`) |
| Read throughput as above, split-read pool at its largest value (172 cells) | at least 90% of the pool bound (0.1796) | 0.2080 beats per cycle | `make test` (`read_throughput_split_max`) |
| Reset containment under four-port traffic, from the event to the last answer and to purge done (cells and tags free) | within 2,048 cycles | FLR 1,249 and 1,236, hot reset 1,183 and 1,163, link down 1,070 and 1,068 | `make test` (`reset_containment`) |
| Reset containment, each event alone in mid-traffic | within 2,048 cycles | link down 1,213 and 1,206, hot reset 1,306 and 1,294, FLR 1,167 and 1,155 | `make test` (`contain_link_down`, `contain_hot_reset`, `contain_flr`) |
| Reset containment of two ports reset in one cycle, worst of four pairs per event type | within 2,048 cycles for each port | link down 1,180, hot reset 1,110, FLR 1,144 | `make test` (`contain_two_ports`) |
| Reset containment of a port reset during the purge of another, worst of each event type | within 2,048 cycles for each port | link down 1,161, hot reset 1,046, FLR 1,210 (the test fails on another check, known issue 5) | `make test` (`contain_during_purge`) |
| Reset containment under random events on random ports, worst of three seeds per event type | within 2,048 cycles for each event | link down 1,303, hot reset 1,047, FLR 1,158 | `make test` (`contain_random_1` to `contain_random_3`) |
| Reset containment of a blocked port reset just after its block purge, 204 one-cell writes in its buffer | within 2,048 cycles | 1,082 | `make test` (`purge_walk_full`) |
| Reset containment of a port whose tracker is full, with a completion in most cycles | within 2,048 cycles | 1,315 | `make test` (`tracker_walk_full`) |
| Reset containment of a blocked port reset just after its block purge, with full trackers | within 2,048 cycles | 2,140 (known issue 3) | `make test` (`contain_block_fence_trackers`) |
| Transmit stop toward a contained port | no TLP starts later than 8 cycles after the event | none later | `make test` (`contain_link_down`) |
| Line, branch and cover-point coverage over the test list in Verilator | at least 90% of lines and branches, every bin hit | lines 98.3% (4,147 of 4,217), branches 97.6% (6,830 of 7,000), 213 of 214 bins (known issue 8), on the build before the quarantine of a malformed completion's entry | `make ci` (`make test COVERAGE=1`, then `make coverage`) |
| Synthesis of the full design, slow corner, 575 MHz | every path meets 1,739 ps, none failing by more than 174 ps before repair | 2,266,101 cells, 474,111 registers, 368 macros, 421,860 um2, worst slack -213.6 ps before repair with 7 endpoints beyond -174 ps, layout estimate met with 19 ps to spare (known issue 6) | `make synth` |
| Synthesized full design from unknown values | every control output known after reset, `smoke` passes | fails on this build: transmit valids and other control outputs turn unknown 1,629 cycles after reset (known issue 19) | `make gate` |
| Formal proofs | every proof passes within 900 s | all pass, the longest (`sched_split`) in about 8 minutes | `make formal` |
| Mutation run, 80 rows | every row killed, proved equivalent or waived, at most two waivers | 74 killed, 4 proved equivalent (`M19`, `M32`, `M56`, `M64`), 2 waived (`M24`, `M37`); rows `M89` and `M90` and the rows whose lines moved last were run on their own | `make mutants` |

Layout (`make pnr`, unit by unit from `syn/config.mk` and `syn/kntb.sdc`, measured on the RTL as it stood three
builds ago, before the split-read, tail-join and containment changes and the two builds since). Slack in ps at
the slow (WC) and fast (BC) corners, area in um2 of standard cells.

| Unit | Cells | Area | WC setup | WC hold | BC setup | BC hold | Unrouted, router DRC | Routed netlist vs RTL | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `kntb_contain` | 563 | 115 | 931.3 | 38.0 | 1,099.3 | 17.7 | 0, 0 | equivalent | pass, and its unit test passes on the netlist from unknown values |
| `kntb_stats` | 9,162 | 1,996 | 406.0 | 77.8 | 931.6 | 34.5 | 0, 0 | equivalent | pass |
| `kntb_local`, port 0 | 16,162 | 2,956 | 312.9 | 72.3 | 760.7 | 22.4 | 0, 0 | equivalent | pass |
| `kntb_tracker`, port 0, 64 entries | 46,962 | 8,287 | 200.8 | 76.0 | 726.8 | 33.5 | 0, 0 | equivalent | pass |
| `kntb_ingress`, port 0 | 26,096 | 6,932 | 211.5 | 52.0 | 482.2 | 18.5 | 0, 0 | equivalent | pass |
| `kntb_egress`, port 0 | 126,567 | 24,123 | 77.3 | 54.4 | 381.5 | 31.0 | 0, 0 | equivalent | pass |
| `kntb_regs` | 125,810 | 25,134 | 269.0 | 24.7 | 777.1 | 23.4 | 0, 0 | equivalent | pass |
| `kntb_cellbuf`, port 0 | 139,819 | | | | | | 257 router violations | not run | fails (known issue 7) |

## Building and testing

`make ci` runs `lint`, `test`, `elab`, `coverage`, `formal` and `mutants`, and CI calls it through `.ci/run`. The
other targets run outside CI.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, the RAM wrapper configurations, the reset synchronizer and the statistics unit |
| `make test` | every test of `dv/tests/testlist.txt` in the simulator, then the same list in Verilator, built with coverage when `COVERAGE=1` (as `make ci` sets it); tests named in `dv/tests/known_failures.txt` do not fail the run |
| `make elab` | the synthesis tool's lint with chip rules (no latch, combinational loop, undriven or multiply driven net), and the design read as synthesis reads it, failing on a power-up value that reaches a decision |
| `make coverage` | judges the line, branch and cover-point data of the Verilator run against 90% of lines and branches and every bin of `dv/testplan.rst`, less the bins of `dv/coverage/known_misses.txt`; it runs no test |
| `make formal` | the SymbiYosys proofs in `formal/`, side by side, each failed after 900 s |
| `make mutants` | every row of `dv/mutants/table.rst`, applied to its own copy of the RTL and run against its test |
| `make model` | the Murphi ordering models in `model/` (needs the Debian package rumur) |
| `make synth` | synthesis of the full design at 575 MHz at the slow corner of ASAP7, or of one unit with `SYNTH_TOP` and `SYNTH_PARAMS` |
| `make gate` | the top-level test `smoke` on the netlist of `make synth`, started from unknown values, with the control outputs checked after reset |
| `make pnr` | synthesis, layout at the slow and fast corners and equivalence of the routed netlist, unit by unit from `syn/config.mk`, `syn/kntb.sdc` and `syn/units.mk`, with the containment unit's test on its routed netlist |

A single test runs with `python3 tools/run_tests.py --only NAME --build build/tests`, and `--simulator` limits it to
one of the two simulators. Every output goes to `build/`.

## Known issues

Each item gives the gap and its reason. Tests named here fail and are listed in `dv/tests/known_failures.txt`, so
they run in every CI pass without failing it. This build is not a release: items 1, 2 and 5 are wrong answers,
item 3 is a missed containment figure, item 4 a missed read-throughput figure, timing and layout are not closed,
and the gate-level start from unknown values fails (item 19).

1. The answered record of the egress marks is keyed by the tracker entry of a read's first sub-request, and the
   tracker can issue that entry again once the first sub-request has finished. A read that takes it while the
   earlier split read is still in flight can lose its answer or give the other read a second CA after a fence
   (row 57). No test drives the case.
2. A peer released twice while completions it queued before the first release still wait for credits shares one
   epoch bit with its newest completions, so a new completion can be sent as CA or dropped and an old one sent
   as data. No test drives the case.
3. A blocked port that is reset just after its block purge waits for every block answer before its fence purge
   starts, so the tracker walks run one after the other: `contain_block_fence_trackers` measures 2,140 cycles
   from the event to purge done against 2,048 (row 59).
4. Reads of a requester with `rcb_128` set toward a completer with `rcb_128` clear are held to the tail cap (41 at
   the reset values), so 512-byte reads answered in 64-byte completions reach 0.37 of the completion beat rate
   against 0.90 (`read_throughput_64b_rcb`, row 61). Freeing a held completion's cells before its tail would
   allow a cap of about 109 and needs partial frees in the cell buffer.
5. `contain_during_purge` fails: a buffer links a descriptor toward a port after its purge when a port is reset
   during the purge of another (buffer and containment checkers) in the first simulator. The second simulator
   passes on the same seed.
6. Timing is not closed. The full design's worst slack before repair is -213.6 ps against the -174 ps limit, with
   seven endpoints beyond it (`make synth` on this build, the best full-design figure so far). They are the
   retired counts of the ordering engine in the egress, reached from the class register of the internal source's
   prefetch (-213.6 ps), the bank order flags of the cell buffer allocator from its pointer registers (-185.9 ps)
   and a completion piece register from the scheduler's deficit (-179.0 ps). The layout estimate is met by 19 ps.
7. `make pnr` fails, because the router leaves 257 violations in the cell buffer on M4 beside the register-file
   macros of the descriptor store. The layouts of the other units were made several builds ago, and no layout was
   run on this build.
8. One cover-point bin is not hit: a read timing out at the largest `TIMEOUT`, which needs at least 27,600,000
   cycles, about eight hours of the top-level testbench in Verilator (`dv/coverage/known_misses.txt`). A known
   failure that stops on an assertion leaves no coverage data, so it adds nothing to the figures.
   No bin covers a TLP that starts while its port is fenced, because the controller model restarts its credits at
   every port event, and `FENCE_DROPS` is read but not checked.
9. The tracker proof is bounded (depth 14 with 4 entries, depth 17 with 2 entries, which covers allocation, a
    split chain, held completions, a timeout, quarantine, release and reuse of an entry). Unbounded attempts (abc
    pdr at 2 entries, and k-induction at depth 6 with an invariant on the operation credits) did not close; the
    next failing step is a free entry's held count. The cell buffer proofs cover its cell and descriptor free
    lists; its links, pops, keep reads and purge walk are checked in simulation only.
10. Software rules that the hardware does not check: `SPLIT_POOL` (at most 172) and the class reserves must keep
    the sums given in `doc/registers.rst`, and `rcb_128` of a host, `SPLIT_POOL`, `CELL_RESERVE` and
    `DESC_RESERVE` of a port may change only while the port is contained or holds no read that can leave a tail
    (rows 60 and 62).
11. The cell buffer keeps parity on the descriptor links, so a link error is detected and fatal rather than
    corrected.
12. Two mutant survivors are waived with the reason argued but not proved (`M24`, `M37`), and the draw on this
    build's lines came out four rows short for the local unit, register file, top level and data side, because
    few of their changed lines take an operator.
13. A blocked host's own new reads are dropped without an answer, as the architecture chooses, and sub-requests
    of a read that has already ended can still leave toward the completer when they were granted before the
    cancel reached the egress. Their completions are discarded.
14. The egress unit testbench counts 13 cells of sources 1 and 2 as live after its own-port purge phase, in this
    build and the one before. Whether that is a leak of the testbench's bookkeeping or of the egress was not
    found; the top-level leak checks of credits and tracker entries pass.
15. An interrupt write that the egress has taken and then removes at its transmit stop is counted in
    `PURGE_DROPS.MSIX` (`egress_unit`), but no top-level test drives that case.
16. `.ci/run` on a clean clone with an empty home took 51 minutes on this machine, above the half-hour aim, while
    other runs loaded it: about 1 minute of lint, 46 of tests in both simulators (the Verilator builds of the
    unit testbenches take up to 19 minutes each, and the build of the top-level testbench with coverage about
    12), 5 seconds of elaboration, 8 of coverage, 3 minutes of proofs and 6 of mutants. No step was shortened.
17. The tracker unit testbench goes on after a checker assertion fails, so a fault that fires a checker in every
    cycle runs into the mutation run's time limit there. Rows `M89` and `M90` are therefore run against
    `completion_off_boundary`, which kills both.
18. The reference model accepts data or a CA for any read toward a contained port, so it does not predict the
    outcome of a second fence of one peer. `contain_mark_refence` checks that outcome with its own expectations.
19. The synthesized netlist of this build, started from unknown values, leaves reset with every control output
    known, but 1,629 cycles later the transmit valids of the ports and other control outputs turn unknown and
    `smoke` fails (`make gate`). The netlist of the build before the tail cap, the marks per epoch, the purge and
    drop-count changes passed the same check, and the RTL started from unknown values passes `smoke`, so a
    register without reset that one of those changes reads is the likely source. It was not traced.
