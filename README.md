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
  previous containment wait, for at most 65,536 cycles, and while TLPs of the port are still on their way into its
  buffer), also of several ports at once, and blocking of a host that withholds credits.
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
| Stall isolation, one host withholding non-posted credits | at most 5% loss | 1.87% | `make test` (`stall_isolation_np`) |
| Stall isolation, credits returned in a trickle, the stalled host taking a TLP of each class in 1% of the cycles | at most 5% loss | 0.58% | `make test` (`stall_isolation_trickle`) |
| Read throughput, 512-byte reads at 1.5 us completion latency | at least 90% of the completion beat rate | 100.0% | `make test` (`read_throughput`) |
| Read throughput with 64-byte completions | at least 90% | 100.0% | `make test` (`read_throughput_64b`) |
| Read throughput with 64-byte completions toward a requester with `rcb_128` set | at least 90% | 94.2% | `make test` (`read_throughput_64b_rcb`) |
| Joined completion rate, 64-byte completions toward a 128-byte boundary, one unit | one a cycle | 128 completions in 128 cycles | `make test` (`reseg_unit`) |
| Read throughput, 4 KB reads split at a Max Read Request Size of 512, split-read pool of 128 cells | at least 90% of the pool bound (0.1336 beats per cycle) | 0.1587 beats per cycle | `make test` (`read_throughput_split`) |
| Read throughput as above, split-read pool at its largest value (172 cells) | at least 90% of the pool bound (0.1796) | 0.2080 beats per cycle | `make test` (`read_throughput_split_max`) |
| Reset containment under four-port traffic, from the event to the last answer and to purge done (cells and tags free) | within 2,048 cycles | FLR 1,285 and 1,264, hot reset 1,227 and 1,219, link down 1,123 and 1,120 | `make test` (`reset_containment`) |
| Reset containment, each event alone in mid-traffic | within 2,048 cycles | link down 1,213 and 1,191, hot reset 1,296 and 1,281, FLR 1,213 and 1,199 | `make test` (`contain_link_down`, `contain_hot_reset`, `contain_flr`) |
| Reset containment of two ports reset in one cycle, worst of four pairs per event type | within 2,048 cycles for each port | link down 1,165, hot reset 1,220, FLR 1,190 | `make test` (`contain_two_ports`) |
| Reset containment of a port reset during the purge of another, worst of each event type | within 2,048 cycles for each port | link down 1,242, hot reset 1,225, FLR 1,225 | `make test` (`contain_during_purge`) |
| Reset containment under random events on random ports, worst of three seeds per event type | within 2,048 cycles for each event | link down 1,257, hot reset 1,195, FLR 1,241 | `make test` (`contain_random_1` to `contain_random_3`) |
| Reset containment of a blocked port reset just after its block purge, 204 one-cell writes in its buffer | within 2,048 cycles | 573 | `make test` (`purge_walk_full`) |
| Reset containment of a port whose tracker is full, with a completion in most cycles | within 2,048 cycles | 1,321 | `make test` (`tracker_walk_full`) |
| Reset containment of a requester while its completer answers 192 walked reads in 64-byte pieces in walk order | within 2,048 cycles | 1,314 | `make test` (`contain_walk_pieces`) |
| Reset containment of a blocked port reset just after its block purge, with full trackers | within 2,048 cycles | 1,217 | `make test` (`contain_block_fence_trackers`) |
| Transmit stop toward a contained port | no TLP starts later than 8 cycles after the event | none later | `make test` (`contain_link_down`) |
| Line, branch and cover-point coverage over the test list in Verilator | at least 90% of lines and branches, every bin hit | lines 98.4% (4,543 of 4,617), branches 97.6% (7,427 of 7,608), 216 of 217 bins (known issue 5) | `make ci` (`make test COVERAGE=1`, then `make coverage`) |
| Synthesis of the full design, slow corner, 575 MHz | every path meets 1,739 ps, none failing by more than 174 ps before repair | 2,500,532 cells, 515,102 registers, 458,114 um2, worst slack -244.9 ps before repair with at least 200 endpoints beyond -174 ps, layout estimate meets the clock by 23 ps (known issue 1) | `make synth` |
| Synthesized full design from unknown values | every control output known after reset, `smoke` passes | passes, 1,916 cycles checked after reset, 4.5 GB, 41 s | `make gate` |
| Formal proofs | every proof passes within 900 s | 14 of 14 proofs pass, side by side, the longest (the tracker with 2 entries) in 342 s | `make formal` |
| Mutation run, 119 rows | every row killed, proved equivalent or waived, at most two waivers | 111 killed, 6 proved equivalent (`M19`, `M32`, `M37`, `M56`, `M64`, `M114`), 2 waived (`M24`, `M116`) | `make mutants` |
| Ordering models | every model passes, each planted fault found | 21 runs pass, 1,670 s in all on a machine loaded by other runs, none over 232 s | `make model` |

Layout (`make pnr`, unit by unit from `syn/config.mk` and `syn/kntb.sdc`, every unit with the port loads and input
drive of the constraints). The egress was laid out on this build's RTL, the statistics and register units on RTL
that this build does not change, and the ingress, tracker, cell buffer, local unit and containment unit on earlier
RTL, which this build changes. Slack in ps at the slow (WC) and fast (BC) corners, area in um2 of standard cells.

| Unit | Cells | Area | WC setup | WC hold | BC setup | BC hold | Unrouted, router DRC | Routed netlist vs RTL | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `kntb_contain` | 1,166 | 284 | 690.4 | 83.0 | 962.0 | 39.5 | 0, 0 | equivalent | pass, and its unit test passes on the netlist from unknown values |
| `kntb_stats` | 9,162 | 1,997 | 430.1 | 81.0 | 906.0 | 38.6 | 0, 0 | equivalent | pass |
| `kntb_local`, port 0 | 15,637 | 3,039 | 213.0 | 93.0 | 723.0 | 39.2 | 0, 0 | equivalent | pass |
| `kntb_ingress`, port 0 | 26,031 | 7,041 | 188.7 | 55.0 | 469.0 | 28.7 | 0, 0 | equivalent | pass |
| `kntb_tracker`, port 0, 64 entries | 62,148 | 10,331 | 130.6 | 89.0 | 687.4 | 36.5 | 0, 0 | equivalent | pass |
| `kntb_regs` | 127,723 | 25,592 | 205.3 | 62.0 | 743.8 | 34.4 | 0, 0 | equivalent | pass |
| `kntb_cellbuf`, port 0 | 160,764 | 41,123 | 91.9 | 54.8 | 410.1 | 24.2 | 0, 0 | equivalent | pass |
| `kntb_egress`, port 0 | 229,415 | 44,046 | 65.2 | 46.5 | 657.5 | 30.8 | 0, 0 | equivalent | pass |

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
they run in every CI pass without failing it. This build is not a release: timing is not closed, faults found by
review and by reasoning (items 14 and 16) have no fix, one test misses the containment figure (item 17), and the
files in item 11 are not yet split.

1. Timing is not closed. The full design's worst slack before repair is -244.9 ps against the -174 ps limit, with
   at least 200 endpoints beyond it (the report lists 210, all beyond), and the layout estimate meets the clock by
   23 ps (`make synth`). The worst endpoints are the piece registers of the egress, reached from the entries of
   its prefetch queues (to -244.9 ps), the answered bits of the egress completion marks, reached from the data
   credits of the scheduler (to -239.2 ps), and the live counts of the tracker's first-entry unit, reached from
   the lookup header (to -235.9 ps). The writes of those answered bits and the allocations into those live counts
   are now registered, which unit synthesis of the egress and the tracker shows (no path from the data credits to
   the answered bits, none from the lookup header to the live counts), but the full design has not been
   synthesized again. The uncharge count of the first-entry unit, the transmit ports behind the
   transmit stop and the held-cell count of the receive-credit grant, the worst groups of the previous build, are
   no longer among them, because the return queue, the transmit beat and the grant's window sums are now
   registered. Two full syntheses of nearly equal RTL differed by about 80 ps in the worst slack of unchanged
   logic (the ingress lookup), so a single run's figure is rough.
2. The layouts leave gaps. The ingress, tracker, cell buffer, local unit and containment unit were laid out on
   earlier RTL, which this build changes. The egress passes layout on this build's RTL because it now registers the tracker
   allocation, the tracker's offer on entry and the peer epoch of the stale drop, but its synthesis alone
   (`make synth SYNTH_TOP=kntb_egress SYNTH_PARAMS=PORT=0`) still has a worst slack of -278.9 ps before repair,
   at register inputs, with the layout estimate meeting the clock by only 5 ps. Registering the tracker's offer
   costs read throughput toward a requester with `rcb_128` set (94.2% against 95.4% before, with the same 90%
   target). A port load models the capacitance of a 530 um slice-to-slice route but not its resistance, so the
   assembled chip needs repeaters on such routes. None of the units has a gate-level test of its routed netlist
   except the containment unit, whose netlist predates the hold of a release for its enqueue path.
3. A first tracker entry returns when its read's last completion is queued, not when it has left, so two reads can
   share an answered bit of the egress marks (design review row 70). That this gives no wrong answer rests on an
   argument (`doc/architecture.rst`, marked completions) and on four pairs of such reads in `egress_unit`, not on a
   proof.
4. The top-level tests of design review rows 66, 67 and 73 (`contain_late_link_release`,
   `contain_late_answer_fenced`, `contain_tail_partial_free`) pass but do not reach the race they name, which the
   cell buffer and egress unit tests drive. The second part of the fix of row 67 (a later detach of a queue that
   the own fence closed) and the fix of row 84 are driven by one phase of `cellbuf_unit`, which sends four reads
   back to back behind the frees, so that 10 passes in the first simulator and 15 in the second link reads on
   both sides of the detach. The sweeps `contain_late_link_sweep`, `contain_late_answer_sweep` and
   `contain_tail_partial_sweep` repeat each scenario at 64 offsets one cycle apart, which covers only part of the
   purge, and whether a step meets the race cannot be seen at the ports. `fence_flag_release` does not reach the
   race of row 75 either: every flagged completion left about 30 cycles after the link down, long before the
   release. `egress_unit` drives it.
5. One cover-point bin is not hit: a read timing out at the largest `TIMEOUT`, which needs at least 27,600,000
   cycles, about eight hours of the top-level testbench in Verilator (`dv/coverage/known_misses.txt`).
6. The tracker proof is bounded (depth 14 with 4 entries, depth 17 with 2 entries, which covers allocation, a
   split chain, held completions, a timeout, quarantine, release and reuse of an entry), because unbounded
   attempts (abc pdr at 2 entries, and k-induction at depth 6) did not close. The cell buffer ownership proof is
   bounded at depth 11 with 8 cells and 2 descriptors: it reaches pops, purge walks of two descriptors and walk
   frees, but not frees with cells or partial frees, which the same assertions check in simulation only. The
   return queue of the tracker is bounded by an argument and a checker assertion, not a proof.
7. Software rules that the hardware does not check: the class reserves must keep the sums with `SPLIT_POOL` given
   in `doc/registers.rst` (the register file clamps `SPLIT_POOL` itself to at most 172), and `rcb_128` of a host,
   `SPLIT_POOL`, `CELL_RESERVE` and `DESC_RESERVE` of a port may change only while the port is contained or holds
   no read that can leave a tail (rows 60 and 62).
8. The cell buffer keeps parity on the descriptor links, so a link error is detected and fatal rather than
   corrected.
9. Two mutant survivors are waived with the reason argued but not proved (`M24` and `M116`).
10. A blocked host's reads get no answer, as the architecture chooses. Reads it sends while blocked, reads still
    queued in the bridge when it becomes unavailable and the later sub-requests of its split reads are dropped,
    and completions for its reads that arrive afterwards are dropped, also after the release. A read of which some
    completions reached the host before the block gets nothing more and ends by the host's own completion
    timeout. Sub-requests of a read that has already ended can still leave toward the completer when they were
    granted before the cancel reached the egress. Their completions are discarded.
11. Two files are still past about 600 lines of logic: `kntb_tracker.sv` (787 lines that are neither blank nor a
    comment) and `kntb_egress.sv` (800). The two job blocks of the tracker engine are still written twice.
12. `.ci/run` is above the half-hour aim. In a clean-clone run of this build's tests with an empty home on this
    machine, the whole run took 54 minutes, most of it in the 324 test runs, whose top-level runs in both
    simulators share the eight processors. A round of a containment sweep that hangs ends at a step watchdog of
    20,000 cycles.
13. The stimulus of the fenced read phase of `cellbuf_unit` is timed from internal signals (no expected value
    comes from them). The first simulator seeds the two random processes of the egress unit testbench in the
    order in which the module declares its processes, so a block declared ahead of them changes the stimulus of
    `egress_unit`. With such a block the burst of 128 one-DW completions of one source took 135 cycles (0.948
    TLPs a cycle) against the 0.95 that the test requires, and the test fails. A block declared after them
    leaves it passing.
14. A read sent to a host before its block, whose sub-requests were all issued, ends with the host's answer or at
    its completion timeout. It gets no CA within 2,048 cycles when the host stays silent, because the block ends
    only the read still being issued. `block_silent_reads` shows it: seven reads of host 0 toward a silent host
    2 end by their completion timeout, the last 22,819 cycles after the block. A tracker walk that answers every
    open read at a block would close this.
15. A CA that the bridge builds for a read toward a contained or blocked port follows only the posted writes of that
    port and leaves ahead of earlier built completions that still wait for theirs. It does not pass an interrupt
    write toward the requester queued before it, because a completion never passes a posted write of its source,
    and that write follows the posted writes of every peer toward the requester. Those leave only as fast as the
    requester returns posted credits and the token buckets of their sources allow, so with a low `SCHED_RATE`, a
    full cap of such writes and an interrupt write ahead of it, the CA can come later than 2,048 cycles after the
    event, against the requirements' figure. No test shows it, and the tests measure the figure with the reset values
    of the token buckets.
16. Design review rows without a fix. Rows 79 to 81 and 86 to 95 were found in reviews of the changed sections and
    have no test unless one is named. The faults of
    high severity without a test are: the tracker's own fence walk waits until the ingress has passed on every header it held at
    the fence, which the containment figure does not allow for (row 86, and the sum of row 91);
    the interface does not say what the controller does with the credits of TLPs it had accepted and flushed at
    a link down or hot reset, while the bridge keeps its transmit credits across them (row 87). Row 89 is fixed by
    holding a fence release while TLPs of the port are on their way into its buffer, and only the unit tests drive
    it. Rows 88, 90, 93 and 94 are sound in the RTL as
    read, and the architecture now states what the RTL does. The medium rows are the containment figure of the fence purge of
    a tracker's own port (row 91: by the architecture's budget 2,289 cycles at its worst load and 2,127 at the load
    the split-read pool allows, against 2,048), and a late completion that may meet the engine's copy
    load (row 92, not examined).
17. The containment figure is missed in `contain_ca_order`: port 0 reports its purge done 2,059 cycles after a
    function-level reset with 256 reads of host 2 outstanding toward it, against 2,048 (the CAs themselves come
    within 1,842 cycles). The cause is not traced. The load is that of row 91, which `tracker_fence_worst` (1,367
    cycles) and `tracker_fence_backlog` (884 cycles) do not reach, because the ports cannot make the ingress hold
    the backlog of the budget.
18. The egress statistics count a piece when the data side takes it, so a TLP that the transmit stop then removes
    is counted although it was never sent. The specification does not say which is meant, and no test checks it.
