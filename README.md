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

Figures of the simulator are from the first simulator on this build, in the run of `.ci/run`.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Fair sharing, 256-byte writes from three hosts at weights 4:2:1, 200,000 cycles | each share within 5% of its weight | 0.5715, 0.2857, 0.1428 (weights give 0.5714, 0.2857, 0.1429) | `make test` (`fair_share`) |
| Destination utilisation on cycles with credits | at least 95% | 100.00% | `make test` (`fair_share`) |
| Stall isolation, one host withholding all credits | at most 5% loss | 0.15% | `make test` (`stall_isolation`) |
| Stall isolation, one host withholding non-posted credits | at most 5% loss | 2.04% | `make test` (`stall_isolation_np`) |
| Stall isolation, credits returned in a trickle | at most 5% loss | 0.01% | `make test` (`stall_isolation_trickle`) |
| Read throughput, 512-byte reads at 1.5 us completion latency | at least 90% of the completion beat rate | 100.0% | `make test` (`read_throughput`) |
| Read throughput with 64-byte completions | at least 90% | 100.0% | `make test` (`read_throughput_64b`) |
| Read throughput with 64-byte completions toward a requester with `rcb_128` set | at least 90% | 93.8% | `make test` (`read_throughput_64b_rcb`) |
| Joined completion rate, 64-byte completions toward a 128-byte boundary, one unit | one a cycle | 128 completions in 128 cycles | `make test` (`reseg_unit`) |
| Read throughput, 4 KB reads split at a Max Read Request Size of 512, split-read pool of 128 cells | at least 90% of the pool bound (0.1336 beats per cycle) | 0.1587 beats per cycle | `make test` (`read_throughput_split`) |
| Read throughput as above, split-read pool at its largest value (172 cells) | at least 90% of the pool bound (0.1796) | 0.2080 beats per cycle | `make test` (`read_throughput_split_max`) |
| Reset containment under four-port traffic, from the event to the last answer and to purge done (cells and tags free) | within 2,048 cycles | FLR 1,252 and 1,235, hot reset 1,153 and 1,141, link down 1,045 and 1,048 | `make test` (`reset_containment`) |
| Reset containment, each event alone in mid-traffic | within 2,048 cycles | link down 1,314 and 1,296, hot reset 1,296 and 1,290, FLR 1,223 and 1,211 | `make test` (`contain_link_down`, `contain_hot_reset`, `contain_flr`) |
| Reset containment of two ports reset in one cycle, worst of four pairs per event type | within 2,048 cycles for each port | link down 1,192, hot reset 1,098, FLR 1,147 | `make test` (`contain_two_ports`) |
| Reset containment of a port reset during the purge of another, worst of each event type | within 2,048 cycles for each port | link down 1,143, hot reset 1,049, FLR 1,171 | `make test` (`contain_during_purge`) |
| Reset containment under random events on random ports, worst of three seeds per event type | within 2,048 cycles for each event | link down 1,107, hot reset 1,118, FLR 1,101 | `make test` (`contain_random_1` to `contain_random_3`) |
| Reset containment of a blocked port reset just after its block purge, 204 one-cell writes in its buffer | within 2,048 cycles | 572 | `make test` (`purge_walk_full`) |
| Reset containment of a port whose tracker is full, with a completion in most cycles | within 2,048 cycles | 1,304 | `make test` (`tracker_walk_full`) |
| Reset containment of a blocked port reset just after its block purge, with full trackers | within 2,048 cycles | 1,210 | `make test` (`contain_block_fence_trackers`) |
| Transmit stop toward a contained port | no TLP starts later than 8 cycles after the event | none later | `make test` (`contain_link_down`) |
| Line, branch and cover-point coverage over the test list in Verilator | at least 90% of lines and branches, every bin hit | lines 98.1% (4,330 of 4,413), branches 97.4% (7,143 of 7,330), 214 of 215 bins (known issue 10) | `make ci` (`make test COVERAGE=1`, then `make coverage`) |
| Synthesis of the full design, slow corner, 575 MHz | every path meets 1,739 ps, none failing by more than 174 ps before repair | 2,441,256 cells, 506,708 registers, 368 macros, 449,154 um2, worst slack -577.8 ps before repair, layout estimate misses the clock by 61 ps (known issue 1) | `make synth` |
| Synthesized full design from unknown values | every control output known after reset, `smoke` passes | passes, 1,916 cycles checked after reset, 5.1 GB, 3 minutes | `make gate` |
| Formal proofs | every proof passes within 900 s | all pass, the longest (the tracker with 2 entries) in 8.5 minutes | `make formal` |
| Mutation run, 92 rows | every row killed, proved equivalent or waived, at most two waivers | 86 killed, 4 proved equivalent (`M19`, `M32`, `M56`, `M64`), 2 waived (`M24`, `M37`) | `make mutants` |

Layout (`make pnr`, unit by unit from `syn/config.mk` and `syn/kntb.sdc`, measured on the RTL as it stood four
builds ago, before the split-read, tail-join and containment changes and the three builds since). Slack in ps at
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
| `kntb_cellbuf`, port 0 | 139,819 | | | | | | 257 router violations | not run | fails (known issue 2) |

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
they run in every CI pass without failing it. This build is not a release: items 3 to 5 are wrong answers or a
starvation found by review that no test drives yet, items 6 to 8 may be, timing is not closed and the layouts
were not made on this build.

1. Timing is not closed. The full design's worst slack before repair is -577.8 ps against the -174 ps limit, and
   the layout estimate misses the clock by 61 ps (`make synth`). The failing endpoints are the tracker's free
   FIFO, reached from the engine's sweep index through the return of a held first entry, which was not yet
   registered. The best full-design figure, -173.0 ps with no endpoint beyond the limit, was measured on the
   build before the partial free and the held first entry.
2. `make pnr` fails, because the router leaves 257 violations in the cell buffer on M4 beside the register-file
   macros of the descriptor store (three placement and halo attempts did no better). The layouts of the other
   units were made several builds ago, and no layout was run on this build.
3. A TLP toward port x whose enqueue waits in a buffer behind another port's purge walk can link after x has
   reported contained and been released, and then reaches x (design review row 66). No test drives it.
4. A read of a fenced host that links late into a queue closed by another port's purge is answered with a CA
   that its own buffer no longer frees, so the host can receive it after its release (row 67). No test drives it.
5. A held first entry of a split read is charged to no source, so one host's split reads can take every tracker
   entry of a peer while another host's reserved entries are intact in the counts (row 68). No test drives it.
6. A first entry returns when the read's last completion is queued, not when it has left, so two reads can share
   an answered bit of the egress marks while that completion waits (row 70), and three entry returns can meet in
   one cycle of a free FIFO that takes two (row 71). Neither has a test.
7. A held release waits without bound while its requester withholds completion credits with `STALL_THRESHOLD` at
   0xFFFF, as the specification states (row 69), and the tail frees held behind a partial free are released by a
   count that falls before the buffer has taken it (row 72).
8. A completion that an ingress received whole before its completer's fence, but that still waits in that ingress
   behind another port's purge, can end in the read's CA where the specification forwards it. The reference
   model accepts either outcome, so no test fails on it (seen in `contain_random_2`).
9. The start of a fence purge after a block is stated as 16, 32 and 20 cycles in three places (row 73), and the
   containment checker measures the settle time from the first event of a blocked port (row 74). The checker
   also fails an enqueue toward a port once its purge has been issued, which a TLP held more than about 16
   cycles at the enqueue port across the purge start would trip without a fault of the design.
10. One cover-point bin is not hit: a read timing out at the largest `TIMEOUT`, which needs at least 27,600,000
    cycles, about eight hours of the top-level testbench in Verilator (`dv/coverage/known_misses.txt`).
11. The tracker proof is bounded (depth 14 with 4 entries, depth 17 with 2 entries, which covers allocation, a
    split chain, held completions, a timeout, quarantine, release and reuse of an entry), because unbounded
    attempts (abc pdr at 2 entries, and k-induction at depth 6) did not close. The cell buffer proofs cover its
    free lists only, and its links, pops, keep reads, partial frees and purge walk are checked in simulation.
12. Software rules that the hardware does not check: `SPLIT_POOL` (at most 172) and the class reserves must keep
    the sums given in `doc/registers.rst`, and `rcb_128` of a host, `SPLIT_POOL`, `CELL_RESERVE` and
    `DESC_RESERVE` of a port may change only while the port is contained or holds no read that can leave a tail
    (rows 60 and 62).
13. The cell buffer keeps parity on the descriptor links, so a link error is detected and fatal rather than
    corrected.
14. Two mutant survivors are waived with the reason argued but not proved (`M24`, `M37`).
15. A blocked host's own new reads are dropped without an answer, as the architecture chooses, and sub-requests
    of a read that has already ended can still leave toward the completer when they were granted before the
    cancel reached the egress. Their completions are discarded.
16. `.ci/run` on a clean clone with an empty home took 52 minutes on this machine, above the half-hour aim:
    about 1 minute of packages and lint, 40.5 of tests in both simulators, 5 seconds of elaboration, 15 of
    coverage, 8.5 minutes of proofs and 1.5 of mutants. The tests ended on the Verilator build of the cell
    buffer unit testbench, which started late. Builds now start at once with the largest sources first and share
    the processors with the runs, which was not measured in a whole run.
17. `make model` fails, because the variant `shared_internal_queue`, which plants the fault of one internal queue
    shared by every source, no longer finds its liveness violation (1,798,057 states, no error). The models
    `ordering_ids` and `egress_pipeline` took 820 s and 1,159 s on a loaded machine, past the five-minute aim.
18. `contain_mark_first_held` and `contain_mark_entry_reuse` drive nearly the same case, `contain_mark_two_releases`
    allows 400 cycles for a held release to take effect where the specification gives 16, and the cell buffer
    unit test lands a late link inside a draining purge in only 2 to 6 of its 40 tries, depending on the seed.
