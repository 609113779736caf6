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
  completions, one error completion per read, the first entry of a split read held until the read ends and
  charged to its source, returns of ended reads through a registered queue,
  timeouts from 50 µs to 64 ms and quarantine of late completions.
- Containment of a port on link down, hot reset or function-level reset (fence, purge of every queue, CA answers,
  marks of completions behind purged writes, tag reclaim, management release held while completions of the
  previous containment wait, for at most 65,536 cycles), also of several ports at once, and blocking of a host that withholds credits.
- Register file with lock bits and staged 64-bit entries, doorbells, messages and scratchpads per host pair, MSI-X
  tables and pending bits per host, 48-bit pair counters, first-error capture with header log, and the management
  interrupt.
- Bound checkers on every unit, formal proofs of the ordering window, scheduler service, read splitting, the cell
  buffer free lists and the ownership of its cells and descriptors, and the tracker, and a reference model that predicts every TLP and the final memory of each host.

## Measured results

Figures of the simulator are from the first simulator on this build, in the run of `.ci/run`.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Fair sharing, 256-byte writes from three hosts at weights 4:2:1, 200,000 cycles | each share within 5% of its weight | 0.5715, 0.2857, 0.1428 (weights give 0.5714, 0.2857, 0.1429) | `make test` (`fair_share`) |
| Destination utilisation on cycles with credits | at least 95% | 100.00% | `make test` (`fair_share`) |
| Stall isolation, one host withholding all credits | at most 5% loss | 0.15% | `make test` (`stall_isolation`) |
| Stall isolation, one host withholding non-posted credits | at most 5% loss | 2.12% | `make test` (`stall_isolation_np`) |
| Stall isolation, credits returned in a trickle, the stalled host taking a TLP of each class in 1% of the cycles | at most 5% loss | 0.01% | `make test` (`stall_isolation_trickle`) |
| Read throughput, 512-byte reads at 1.5 us completion latency | at least 90% of the completion beat rate | 100.0% | `make test` (`read_throughput`) |
| Read throughput with 64-byte completions | at least 90% | 100.0% | `make test` (`read_throughput_64b`) |
| Read throughput with 64-byte completions toward a requester with `rcb_128` set | at least 90% | 95.4% | `make test` (`read_throughput_64b_rcb`) |
| Joined completion rate, 64-byte completions toward a 128-byte boundary, one unit | one a cycle | 128 completions in 128 cycles | `make test` (`reseg_unit`) |
| Read throughput, 4 KB reads split at a Max Read Request Size of 512, split-read pool of 128 cells | at least 90% of the pool bound (0.1336 beats per cycle) | 0.1587 beats per cycle | `make test` (`read_throughput_split`) |
| Read throughput as above, split-read pool at its largest value (172 cells) | at least 90% of the pool bound (0.1796) | 0.2080 beats per cycle | `make test` (`read_throughput_split_max`) |
| Reset containment under four-port traffic, from the event to the last answer and to purge done (cells and tags free) | within 2,048 cycles | FLR 1,265 and 1,239, hot reset 1,193 and 1,183, link down 1,094 and 1,098 | `make test` (`reset_containment`) |
| Reset containment, each event alone in mid-traffic | within 2,048 cycles | link down 1,258 and 1,241, hot reset 1,300 and 1,287, FLR 1,229 and 1,211 | `make test` (`contain_link_down`, `contain_hot_reset`, `contain_flr`) |
| Reset containment of two ports reset in one cycle, worst of four pairs per event type | within 2,048 cycles for each port | link down 1,189, hot reset 1,078, FLR 1,140 | `make test` (`contain_two_ports`) |
| Reset containment of a port reset during the purge of another, worst of each event type | within 2,048 cycles for each port | link down 1,126, hot reset 1,225, FLR 1,142 | `make test` (`contain_during_purge`) |
| Reset containment under random events on random ports, worst of three seeds per event type | within 2,048 cycles for each event | link down 1,158, hot reset 1,151, FLR 1,149 (`contain_random_2` from the second simulator, because it fails in the first, known issue 4) | `make test` (`contain_random_1` to `contain_random_3`) |
| Reset containment of a blocked port reset just after its block purge, 204 one-cell writes in its buffer | within 2,048 cycles | 572 | `make test` (`purge_walk_full`) |
| Reset containment of a port whose tracker is full, with a completion in most cycles | within 2,048 cycles | 1,323 | `make test` (`tracker_walk_full`) |
| Reset containment of a blocked port reset just after its block purge, with full trackers | within 2,048 cycles | 1,218 | `make test` (`contain_block_fence_trackers`) |
| Transmit stop toward a contained port | no TLP starts later than 8 cycles after the event | none later | `make test` (`contain_link_down`) |
| Line, branch and cover-point coverage over the test list in Verilator | at least 90% of lines and branches, every bin hit | lines 98.1% (4,107 of 4,188), branches 97.3% (6,889 of 7,080), 216 of 217 bins (known issue 8), without the data of `cellbuf_unit` (known issue 23) | `make ci` (`make test COVERAGE=1`, then `make coverage`) |
| Synthesis of the full design, slow corner, 575 MHz | every path meets 1,739 ps, none failing by more than 174 ps before repair | 2,461,675 cells, 508,222 registers, 452,136 um2, worst slack -300.2 ps before repair with at least 200 endpoints beyond -174 ps, layout estimate meets the clock by 48 ps (known issue 1) | `make synth` |
| Synthesized full design from unknown values | every control output known after reset, `smoke` passes | passes, 1,916 cycles checked after reset, 5.2 GB, 68 s | `make gate` |
| Formal proofs | every proof passes within 900 s | 14 of 14 proofs pass, side by side, the longest (the tracker with 2 entries) in 607 s | `make formal` |
| Mutation run, 107 rows | every row killed, proved equivalent or waived, at most two waivers | 99 killed, 6 proved equivalent (`M19`, `M32`, `M37`, `M56`, `M64`, `M114`), 2 waived (`M24`, `M116`) | `make mutants` |
| Ordering models | every model passes, each planted fault found | 21 runs pass, 1,670 s in all on a machine loaded by other runs, none over 232 s | `make model` |

Layout (`make pnr`, unit by unit from `syn/config.mk` and `syn/kntb.sdc`). The containment unit was laid out on
this build's RTL with the port loads and input drive of the constraints, the cell buffer on the previous build's RTL
and the other units on the RTL before the previous build's tracker, cell buffer and containment changes, both
without port loads. Slack in ps at the slow (WC) and fast (BC) corners, area in um2 of standard cells.

| Unit | Cells | Area | WC setup | WC hold | BC setup | BC hold | Unrouted, router DRC | Routed netlist vs RTL | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `kntb_contain` | 1,166 | 284 | 690.4 | 83.0 | 962.0 | 39.5 | 0, 0 | equivalent | pass, and its unit test passes on the netlist from unknown values |
| `kntb_stats` | 9,162 | 1,982 | 423.4 | 82.3 | 927.2 | 39.2 | 0, 0 | equivalent | pass |
| `kntb_local`, port 0 | 15,624 | 3,033 | 291.0 | 89.5 | 751.1 | 38.9 | 0, 0 | equivalent | pass |
| `kntb_tracker`, port 0, 64 entries | 60,614 | 9,978 | 119.5 | 80.6 | 672.8 | 34.6 | 0, 0 | equivalent | pass |
| `kntb_ingress`, port 0 | 25,934 | 6,873 | 200.1 | 72.2 | 480.5 | 31.8 | 0, 0 | equivalent | pass |
| `kntb_regs` | 127,610 | 24,974 | 203.9 | 59.4 | 700.1 | 32.2 | 0, 0 | equivalent | pass |
| `kntb_cellbuf`, port 0 | 160,238 | 40,891 | 219.3 | 20.3 | 474.5 | 20.3 | 0, 0 | equivalent | pass |
| `kntb_egress`, port 0 | 226,441 | 37,505 | | | | | | | synthesized only, not laid out (known issue 2) |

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
they run in every CI pass without failing it. This build is not a release: timing is not closed, not every unit
is laid out on this build, wrong answers found by review, by the reference model and by reasoning (items 3 to 5 and 22)
have no fix, and the files in item 14 are not yet split.

1. Timing is not closed. The full design's worst slack before repair is -300.2 ps against the -174 ps limit,
   with at least 200 endpoints beyond it, and the layout estimate meets the clock by 48 ps (`make synth`). The
   200 worst endpoints that synthesis reports are all in the tracker's first-entry unit: the per-entry counts of live sub-requests reached from
   the engine's entry register and the lookup (to -283.2 ps), the uncharge register of ended reads (-300.2 ps) and
   the return queue (to -223.5 ps). The best full-design figure, -173.0 ps with no endpoint beyond the limit, was
   measured on a build before the held first entry, and two attempts at the first-entry unit did not reach it.
   These figures are from the previous build. This build, with its ingress, egress purge, cell buffer purge and
   tracker changes and with the port loads of the constraints, was not synthesized as a whole, because the run
   was stopped when the machine ran out of memory. Two changed units were synthesized alone with the new
   constraints (`make synth SYNTH_TOP=...`). The tracker at 64 entries has 62,148 cells and a worst slack of
   -103.4 ps before repair (the read of its flop static table from the lookup's ready flag), and the layout
   estimate meets the clock by 20 ps. The ingress has 26,031 cells and a worst slack of -951.6 ps before repair,
   all of it on the lookup header that leaves the unit as a port and also feeds its own second lookup stage, so
   the 102 fF port load sits on one small driver in the report. The layout estimate, which buffers the ports,
   meets the clock by 6 ps.
2. `make pnr` has not passed for every unit on this build. The cell buffer routes clean on this build's RTL,
   with M5 kept off the signal-pin column of every register file (the router had dropped M5-to-M4 vias onto the
   pins, whose M4 ends broke spacing to the macro's own supply pins) and its rows kept 15 um from its macros.
   The egress was synthesized (226,441 cells, worst setup -329.8 ps before layout, layout estimate missing the
   clock by 37 ps) but not laid out. Only the containment unit was laid out with the port loads and input drive
   that the constraints now give every port. The other units were laid out on older RTL, without the port loads,
   and not yet with the M5 keep-out. A port load models the capacitance of a 530 um slice-to-slice route but not
   its resistance, so the assembled chip needs repeaters on such routes.
3. A first tracker entry returns when its read's last completion is queued, not when it has left, so two reads can
   share an answered bit of the egress marks while that completion waits toward a requester that withholds
   credits (design review row 70). `contain_mark_shared_first` and `contain_mark_entry_alias` take the shared
   entry and pass, because the one queue toward the requester sends the first read's completions first, so no
   test shows a wrong answer.
4. A split read's held completions of later sub-requests wait for a splice that the tracker serves after another
   port's purge walk. When the completer is fenced meanwhile, its fence walk sends a CA for bytes that the
   completer sent before the fence, where the specification forwards them (`contain_random_2` fails in the first
   simulator and passes in the second). Found by reasoning, with no test: a completion still in the ingress
   header queue when the tracker starts its own fence purge is dropped the same way.
5. Found by reasoning, with no test: a fence of a tracker's own port that reaches a head whose error completion
   is held, on a read with later sub-requests, links that error completion and also builds a CA for the
   remaining bytes, so the requester would get two error completions.
6. The uncharge of a returned first entry waits for a cycle without another uncharge, so a constant stream of
   uncharges delays it (availability comes late, never early).
7. The top-level tests of design review rows 66, 67 and 73 (`contain_late_link_release`,
   `contain_late_answer_fenced`, `contain_tail_partial_free`) pass but do not reach the race they name, which the
   cell buffer and egress unit tests drive. The second part of the fix of row 67 (a later detach of a queue that
   the own fence closed) is driven only by one phase of `cellbuf_unit`, which meets the detach cycle at one offset
   of its sweep on the test list's seed. The sweeps `contain_late_link_sweep`,
   `contain_late_answer_sweep` and `contain_tail_partial_sweep` repeat each scenario at 64 offsets one cycle
   apart, which covers only part of the purge, and whether a step meets the race cannot be seen at the ports.
   `contain_late_answer_sweep` passes in both simulators, and the other two fail with the hangs of item 18.
8. One cover-point bin is not hit: a read timing out at the largest `TIMEOUT`, which needs at least 27,600,000
   cycles, about eight hours of the top-level testbench in Verilator (`dv/coverage/known_misses.txt`).
9. The tracker proof is bounded (depth 14 with 4 entries, depth 17 with 2 entries, which covers allocation, a
   split chain, held completions, a timeout, quarantine, release and reuse of an entry), because unbounded
   attempts (abc pdr at 2 entries, and k-induction at depth 6) did not close. The cell buffer ownership proof is
   bounded at depth 11 with 8 cells and 2 descriptors: it reaches pops, purge walks of two descriptors and walk
   frees, but not frees with cells or partial frees, which the same assertions check in simulation only. The
   return queue of the tracker is bounded by an argument and a checker assertion, not a proof.
10. Software rules that the hardware does not check: `SPLIT_POOL` (at most 172) and the class reserves must keep
    the sums given in `doc/registers.rst`, and `rcb_128` of a host, `SPLIT_POOL`, `CELL_RESERVE` and
    `DESC_RESERVE` of a port may change only while the port is contained or holds no read that can leave a tail
    (rows 60 and 62).
11. The cell buffer keeps parity on the descriptor links, so a link error is detected and fatal rather than
    corrected.
12. Two mutant survivors are waived with the reason argued but not proved (`M24` and `M116`).
13. A blocked host's reads get no answer, as the architecture chooses. Reads it sends while blocked, reads still
    queued in the bridge when it becomes unavailable and the later sub-requests of its split reads are dropped,
    and completions for its reads that arrive afterwards are dropped, also after the release. A read of which some
    completions reached the host before the block gets nothing more and ends by the host's own completion
    timeout. Sub-requests of a read that has already ended can still leave toward the completer when they were
    granted before the cancel reached the egress. Their completions are discarded.
14. Files past about 600 lines of logic are not yet split: `kntb_cellbuf_queues.sv`, `kntb_tracker.sv`,
    `kntb_tracker_engine.sv`, `kntb_egress.sv` and `kntb_top.sv`, and the two job blocks of the tracker engine are
    still written twice.
15. `.ci/run` is above the half-hour aim. In a clean-clone run of this build with an empty home on this machine,
    the test step took about 78 minutes for its 284 runs. Its length is set by the first simulator's top-level runs and
    by the two sweeps of item 18, which hang and run until the runner's one-hour limit in Verilator. The Verilator
    builds of the cell buffer and register unit testbenches, which ended the previous build's test step, now build
    without gate deduplication and without C++ optimization (front ends of 118 s and 54 s of processor time,
    where each had run more than 11 minutes unfinished), and the proofs run side by side.
16. The stimulus of the fenced read phase of `cellbuf_unit` is timed from internal signals (no expected value
    comes from them). The first simulator seeds the two random processes of the egress unit testbench in the
    order in which the module declares its processes, so a block declared ahead of them changes the stimulus of
    `egress_unit`. With such a block the burst of 128 one-DW completions of one source took 135 cycles (0.948
    TLPs a cycle) against the 0.95 that the test requires, and the test fails. A block declared after them
    leaves it passing. A block declared ahead of the main block of the cell buffer unit testbench made its
    fenced read phase fail the same way (a read linked after the detach was not answered).
17. Completions of the one entry that a block holds while it ends a read being issued are dropped unmatched,
    because the read's CA covers them, so that entry can stay in quarantine until the sweep. Completions for
    entries in the scope of another port's purge now count toward the bytes the entry expects.
18. Two hangs shown by new sweeps and not yet examined. In `contain_late_link_sweep`, from offset 9 of the
    late-link scenario on, traffic toward port 3 never drains after its release (port 3 sends no beat after
    cycle 20,719). In `contain_tail_partial_sweep`, after the link down of port 0 at offset 363 of the
    partial-free scenario, reads of host 0 toward port 1 get no completion. Both are in
    `dv/tests/known_failures.txt`.
19. A read sent to a host before its block, whose sub-requests were all issued, ends with the host's answer or at
    its completion timeout. It gets no CA within 2,048 cycles when the host stays silent, because the block ends
    only the read still being issued. A tracker walk that answers every open read at a block would close this.
20. Found by reasoning, with no test: a TLP with data that a fence cuts short is charged at arrival for all its
    cells but writes only some of them, and the cells owed are not corrected, so every such cut lowers the port's
    receive-credit headroom by up to seven cells until a global reset.
21. A CA that the bridge builds for a read toward a contained port waits behind the posted writes already queued
    toward the requester, which leave only as fast as the requester returns posted credits and the token buckets
    of their sources allow. With a low `SCHED_RATE` and a full cap of such writes the CA comes later than 2,048
    cycles after the event, against the requirements' figure. The tests measure the figure with the reset
    values of the token buckets.
22. Design review rows 75 to 83, found in the review of this build's changes, have no fix and no test yet. The
    two of high severity are a completion flagged behind a write that the fence dropped, held without end when it
    reaches the egress after its marks were disarmed (row 75), and a tracker walk slowed past the containment
    figure by a completer answering the walked reads in small pieces (row 76). The others are answers and an
    interrupt write that reach a blocked host after its release (rows 77 and 78), the reads a block ends without
    a completion (row 79), cells of a contained port held by a requester that withholds credits (row 80), a slow
    host that limits a source's traffic to other hosts (row 81), a second CA for a read (row 82) and an entry left
    in quarantine by a block (row 83).
23. `cellbuf_unit` fails in the second simulator and passes in the first. Its fenced read phase, which sweeps the
    cycle of a read's link across the detach of its queue, finds a read linked after the detach that is not
    answered. The block purge of the own port earlier in the test now frees the host's reads, so the phase starts
    from a different state than on the previous build, where the test passed in both simulators. Whether the
    miss is the race of items 7 and 16 in the RTL or the phase's timing from internal signals was not examined.
    The test is in `dv/tests/known_failures.txt`.
