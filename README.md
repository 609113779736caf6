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
  buffer), also of several ports at once, transmit flow control started again at a link down or hot reset, and
  blocking of a host that withholds credits, with one CA for every read toward it and its own earlier reads,
  built completions and stale interrupt writes dropped. The places for built CAs in each buffer are counted per
  requester, so a requester that withholds completion credits never stops the CAs and completions of the others,
  and a CA that stands in for an unavailable host passes the interrupt writes toward its requester.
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
| Stall isolation, one host withholding non-posted credits | at most 5% loss | 1.73% | `make test` (`stall_isolation_np`) |
| Stall isolation, credits returned in a trickle, the stalled host taking a TLP of each class in 1% of the cycles | at most 5% loss | 0.58% | `make test` (`stall_isolation_trickle`) |
| Read throughput, 512-byte reads at 1.5 us completion latency | at least 90% of the completion beat rate | 100.0% | `make test` (`read_throughput`) |
| Read throughput with 64-byte completions | at least 90% | 100.0% | `make test` (`read_throughput_64b`) |
| Read throughput with 64-byte completions toward a requester with `rcb_128` set | at least 90% | 94.2% | `make test` (`read_throughput_64b_rcb`) |
| Joined completion rate, 64-byte completions toward a 128-byte boundary, one unit | one a cycle | 128 completions in 128 cycles | `make test` (`reseg_unit`) |
| Read throughput, 4 KB reads split at a Max Read Request Size of 512, split-read pool of 128 cells | at least 90% of the pool bound (0.1336 beats per cycle) | 0.1587 beats per cycle | `make test` (`read_throughput_split`) |
| Read throughput as above, split-read pool at its largest value (172 cells) | at least 90% of the pool bound (0.1796) | 0.2080 beats per cycle | `make test` (`read_throughput_split_max`) |
| Reset containment under four-port traffic, from the event to the last answer and to purge done (cells and tags free) | within 2,048 cycles | FLR 1,288 and 1,264, hot reset 1,226 and 1,215, link down 1,169 and 1,163 | `make test` (`reset_containment`) |
| Reset containment, each event alone in mid-traffic | within 2,048 cycles | link down 1,205 and 1,191, hot reset 1,293 and 1,281, FLR 1,215 and 1,199 | `make test` (`contain_link_down`, `contain_hot_reset`, `contain_flr`) |
| Reset containment of two ports reset in one cycle, worst of four pairs per event type | within 2,048 cycles for each port | link down 1,161, hot reset 1,226, FLR 1,146 | `make test` (`contain_two_ports`) |
| Reset containment of a port reset during the purge of another, worst of each event type | within 2,048 cycles for each port | link down 1,222, hot reset 1,204, FLR 1,199 | `make test` (`contain_during_purge`) |
| Reset containment under random events on random ports, worst of three seeds per event type | within 2,048 cycles for each event | link down 1,162, hot reset 1,279, FLR 1,101 | `make test` (`contain_random_1` to `contain_random_3`) |
| Reset containment of a blocked port reset just after its block purge, 204 one-cell writes in its buffer | within 2,048 cycles | 558 | `make test` (`purge_walk_full`) |
| Reset containment of a port whose tracker is full, with a completion in most cycles | within 2,048 cycles | 1,321 | `make test` (`tracker_walk_full`) |
| Reset containment of a requester while its completer answers 192 walked reads in 64-byte pieces in walk order | within 2,048 cycles | 1,314 | `make test` (`contain_walk_pieces`) |
| Reset containment of a blocked port reset just after its block purge, with full trackers | within 2,048 cycles | 1,233 | `make test` (`contain_block_fence_trackers`) |
| Reset containment with 256 reads of one host toward the reset port, under writes toward that host | within 2,048 cycles | last CA 1,842, purge done 1,798 | `make test` (`contain_ca_order`) |
| Reset containment of a host that keeps sending on its receive grant through its function-level reset, worst of three loads | within 2,048 cycles | 1,324 | `make test` (`contain_flr_sending`) |
| Reads toward a host blocked under writes toward the requester, worst of three stall thresholds | one CA within 2,048 cycles of the block | 1,463 | `make test` (`block_ca_order`) |
| Reset containment while one requester withholds its completion credits, last CA of the other requester | within 2,048 cycles | 538 | `make test` (`contain_withheld_cas`) |
| Reset containment while one requester returns one completion credit every 1,000 cycles, last CA of the other requester | within 2,048 cycles | 392 | `make test` (`contain_trickle_cas`) |
| Reset containment with reads held in the requester's buffer behind an interrupt write paced by a token bucket | within 2,048 cycles | 58 for the held reads, 199 for all | `make test` (`contain_standin_msix`) |
| Reset containment of a port whose block walk is open at a link down | within 2,048 cycles | 1,475 | `make test` (`contain_block_then_fence`) |
| Reads toward a silent host blocked after all their sub-requests left | one CA each within 2,048 cycles of the block | last read ended 120 cycles after the block | `make test` (`block_silent_reads`) |
| Transmit stop toward a contained port | no TLP starts later than 8 cycles after the event | none later | `make test` (`contain_link_down`) |
| Line, branch and cover-point coverage over the test list in Verilator | at least 90% of lines and branches, every bin hit | lines 98.1% (4,728 of 4,820), branches 97.6% (7,719 of 7,908), 216 of 217 bins (known issue 5) | `make ci` (`make test COVERAGE=1`, then `make coverage`) |
| Synthesis of the full design, slow corner, 575 MHz | every path meets 1,739 ps, none failing by more than 174 ps before repair | 2,563,821 cells, 531,128 registers, 469,065 um2, worst slack -280.1 ps before repair with 42 of the 210 listed endpoints beyond -174 ps, layout estimate meets the clock by 46 ps (known issue 1) | `make synth` |
| Synthesized full design from unknown values | every control output known after reset, `smoke` passes | passes, 1,914 cycles checked after reset, 5.4 GB, 50 s | `make gate` |
| Formal proofs | every proof passes within 900 s | 14 of 14 proofs pass, side by side, the longest (the tracker with 2 entries) in 282 s | `make formal` |
| Mutation run, 145 rows | every row killed, proved equivalent or waived, at most two waivers | 135 killed, 8 proved equivalent (`M19`, `M32`, `M37`, `M56`, `M64`, `M114`, `M153`, `M158`), 2 waived (`M24`, `M116`) | `make mutants` |
| Ordering models | every model passes, each planted fault found | 21 runs pass, 1,670 s in all on a machine loaded by other runs, none over 232 s | `make model` |

Layout (`make pnr`, unit by unit from `syn/config.mk` and `syn/kntb.sdc`, every unit with the port loads and input
drive of the constraints). The local unit, ingress, tracker, egress, cell buffer and register unit were laid out
on this build's RTL, the containment and statistics units on RTL that this build does not change. Slack in ps at the slow (WC) and
fast (BC) corners, area in um2 of standard cells.

| Unit | Cells | Area | WC setup | WC hold | BC setup | BC hold | Unrouted, router DRC | Routed netlist vs RTL | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `kntb_contain` | 1,238 | 301 | 820.5 | 93.6 | 1,027.4 | 39.3 | 0, 0 | equivalent | pass, and its unit test passes on the netlist from unknown values |
| `kntb_stats` | 9,162 | 1,997 | 430.1 | 81.0 | 906.0 | 38.6 | 0, 0 | equivalent | pass |
| `kntb_local`, port 0 | 19,552 | 3,619 | 171.1 | 85.1 | 476.9 | 38.1 | 0, 0 | equivalent | pass |
| `kntb_ingress`, port 0 | 26,792 | 7,143 | 181.8 | 65.8 | 464.4 | 31.5 | 0, 0 | equivalent | pass |
| `kntb_tracker`, port 0, 64 entries | 67,929 | 11,168 | 121.2 | 76.9 | 682.7 | 28.1 | 0, 0 | equivalent | pass |
| `kntb_regs` | 126,832 | 25,523 | 191.0 | 53.3 | 657.4 | 27.1 | 0, 0 | equivalent | pass |
| `kntb_cellbuf`, port 0 | 161,566 | 41,226 | 136.3 | 39.3 | 433.4 | 20.2 | 0, 0 | equivalent | pass |
| `kntb_egress`, port 0 | 233,952 | 43,939 | 162.2 | 40.2 | 694.4 | 24.2 | 0, 0 | equivalent | pass |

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
they run in every CI pass without failing it. This build is not a release: timing is not closed (item 1), and faults found by
review and by reasoning (items 14, 15 and 16) have no fix, among them two that can take the containment figure past
2,048 cycles.

1. Timing is not closed. `make synth` on this build's RTL gives a worst slack of -280.1 ps before repair against
   the -174 ps limit, with 42 of the 210 listed endpoints beyond it, and a layout estimate that meets the clock by
   46 ps. The worst endpoints are the open-read heads of the tracker's allocation in one port, reached from the
   status copy of its entry table (to -280.1 ps), and the piece registers and cost of the egress heads, reached
   from the entries of the prefetch queues (to -195.5 ps). Earlier syntheses of nearly equal RTL put the worst
   group in other unchanged logic (the transmit stop's open-halves count, the stand-in offer flag of the local
   unit) and differed by over 100 ps, so a single run's figure is rough. Every unit that was laid out meets timing
   in its own layout (item 2).
2. The layouts leave gaps. The
   tracker is laid out at a quarter of its entries, and the units are not laid out
   together. A port load models the capacitance of a 530 um slice-to-slice route
   but not its resistance, so the assembled chip needs repeaters on such routes. None of the units but the
   containment unit has a gate-level test of its routed netlist.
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
10. A blocked host's reads get no answer, as the architecture chooses (design review row 79). Reads it sends while
    blocked, reads still queued in the bridge when it becomes unavailable and the later sub-requests of its split
    reads are dropped, and completions for its reads that arrive afterwards or that its own port built are
    dropped, also after the release. A BAR0 read or rejected request of the host still in its port's local queue
    at the release is answered after it. A read of which some
    completions reached the host before the block gets nothing more and ends by the host's own completion
    timeout. Sub-requests of a read that has already ended can still leave toward the completer when they were
    granted before the cancel reached the egress. Their completions are discarded.
11. The tracker's room checks for one to four more allocations are written as near copies, one for each count,
    because one indexed form would rewrite lines that carry mutation rows (M02, M62, M74, M128, M131) on a
    timing-sensitive path.
12. `.ci/run` is above the half-hour aim. In a clean-clone run of this build's tests with an empty home on this
    machine, the whole run took 85 minutes, most of it in the 362 test runs, whose top-level runs in both
    simulators share the eight processors. Synthesis and layout runs shared the machine during that run. The run
    of the previous build on an otherwise idle machine took 48 minutes. A round of a containment sweep that hangs ends at a step watchdog of
    20,000 cycles.
13. The stimulus of the fenced read phase of `cellbuf_unit` is timed from internal signals (no expected value
    comes from them). The first simulator seeds the two random processes of the egress unit testbench in the
    order in which the module declares its processes, so a block declared ahead of them changes the stimulus of
    `egress_unit`. With such a block the burst of 128 one-DW completions of one source took 135 cycles (0.948
    TLPs a cycle) against the 0.95 that the test requires, and the test fails. A block declared after them
    leaves it passing.
14. The walk that answers every read toward a blocked host has no margin at its worst load. By the costs the
    architecture gives, a full tracker of split reads takes about 2,242 cycles from the block and one of 256
    single-entry reads about 2,070, against the 2,048 cycles within which the interface answers every read
    (design review row 101). The largest block walk run is 15 reads in 21 entries, answered within 598 cycles.
    While a block walk is open the tracker takes a completion lookup at most every other cycle.
15. A block walk of the tracker and the timeout sweep wait for a requester without a free place for built
    completions for up to 1,024 cycles before they leave that requester's reads for a later pass, so a requester
    that withholds its completion credits delays the CAs of the other requesters behind its reads by up to 1,024
    cycles in each pass of a block, and one that takes one CA just before each wait ends can keep a block walk
    waiting read after read, which can take the other requesters' CAs past 2,048 cycles after the block. No test
    drives that case. A fence does not wait, because it lists such reads per requester: in `contain_withheld_cas`
    the last CA of the requester that returns its credits comes 538 cycles after the event, and in
    `contain_trickle_cas`, where the other requester returns one completion credit every 1,000 cycles, 392 cycles
    after it. A requester that has had no place for 65,536 cycles is given up, and its reads end without a CA
    (`TRK_UNANSWERED`), which no top-level test makes count.
16. Design review rows without a fix. The high one is row 101, the block walk of item 14. After the fix of row 98 an
    `ENQ_FREE` still waits for a buffer walk of descriptors without cells, two cycles per descriptor: up to 136
    cycles for the fence walk of the own tracker at the budget's load, and up to 2 x 256 + 32 for a tracker walk of
    another port's purge, which also waits up to four cycles per freed cell while the ingress drops at full rate.
    None of these waits is in the architecture's sums, and no test shows them.
    The medium rows are 79 and 80 (item 10, and the cells of a contained port held by a requester that withholds
    credits, which the specification's condition that requesters return credits covers), 81 (a host that takes one
    write every 28 cycles is never blocked, so a host writing alternately to it and to another loses 71% of its rate
    to the other one, while the three other hosts together lose 0.4%, shown by `block_slow_alternating`, which
    fails), 92 (not examined), 102 (a successor promoted on the entry under the block walk), 103 (a one-cycle hot
    reset leaving one refund of transmit credits), 104 (an interrupt write toward a blocked host whose write was
    purged before the doorbell) and 105 (a completion cut by the fence in the count of the ingress flag). Rows 106
    and 107 are wording. Rows 88, 90, 93 and 94 are sound in the RTL as read, and the architecture states what the
    RTL does.
17. The testbench's controller model still delivers to its host the TLPs that, by the interface, it discards at a
    link down or hot reset, and gives no credit back for them. Row 89 (a TLP of a fenced port on its way into its
    buffer across two releases) and the release hold that fixes it are driven by the unit tests only.
18. The testbench measures a second port's containment by polling its `PURGE_DONE` only once the first port's
    measurement has ended, about 2,060 cycles after the first event, and a wait for purges started before the
    second port's event skips that port. A test that measures two ports one after the other can therefore report
    the second port's figure late, or not check it. `contain_walk_release_other` polls both ports together. The
    other tests of several ports were not checked for it.
19. Weaknesses read in the RTL and not tested: an error completion queued as an end job before the own fence leaves
    its chain in quarantine after the fence walk instead of releasing it, and a read given up for lack of room is
    counted in `TRK_UNANSWERED` also when it needed no CA.
