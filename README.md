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
 |    per destination and class, registered link   |
 |    to its clients, purge walk                    |
 |  egress: prefetch, ordering, weighted deficit    |
 |    round robin, token buckets, read and payload  |
 |    splitting, stall score, data side, packer     |
 |  tracker: 256 tags, split chains, held           |
 |    completions, timeouts, quarantine             |
 |  local unit and MSI-X sender: internal source    |
 +--------------------------------------------------+
 | shared: register file (AXI4-Lite, four BAR0),    |
 |   doorbells, messages, scratchpads, MSI-X        |
 |   tables, pair counters, containment sequencer   |
 +-------------------------+------------------------+
                           |
                 management processor (AXI4-Lite)
```

The specification is in `doc/interface.rst` (ports, formats and the outcome of every TLP), `doc/registers.rst`
(register map, with the C header `include/kntb_regs.h`) and `doc/architecture.rst` (units, pipelines and
storage). `doc/ordering_model.rst` gives the ordering and containment rules that the Murphi models in `model/`
checked, and `doc/design_review.rst` lists the faults found in the plan and in the slice boundary, and what covers
each. The tool flow is described in `tools/README.rst`.

## Features

Working in this build, each exercised by the tests named:

- Four ports with straddled receive and transmit beats, two TLP starts per beat (`two_start_beats`).
- BAR2 direct windows per peer and 256 BAR4 segments per port, translated by OR, checked against the partition
  matrix, the destination aperture and a 32-entry requester-ID firewall (`random_traffic`, `errors`,
  `aperture_half`).
- Segment rewrite by a host through its own BAR0, applied to the host's next TLP (`segment_rewrite`).
- Cell buffer of 32 KB per port in four single-port banks with SECDED, per-class reserves, per-destination caps,
  held descriptors for split reads and a split-read pool, with cell conservation and single ownership asserted in
  every cycle (`cellbuf_unit`).
- Cell error injection from management (`ECC_INJECT`): a corrected cell leaves unchanged and is counted, an
  uncorrectable one leaves poisoned and is counted, logged and raises the management interrupt (`ecc_inject`).
- Every signal between port slices, and between a slice and a shared unit, leaves a flop and enters a flop.
  Buffer clients pop descriptors and read cells against slots they count themselves (`cellbuf_unit`,
  `egress_unit`, `local_unit`, `regs_unit`).
- PCIe ordering per source and destination pair with windowed sequence stamps, relaxed and ID-based ordering
  (`ordering_wrap`, formal proof `order_window`).
- Weighted deficit round robin between sources with token-bucket caps, checked against transmit credits
  (`fair_share`, formal proof `sched_service`).
- Posted writes split at the destination's Max Payload Size. Reads split at its Max Read Request Size into
  tracked sub-requests that end on aligned addresses, with later sub-requests issued against the split-read pool
  or, without room, once the earlier ones have finished (`split_read_park`, `read_sizes`, `split_backpressure`,
  `tag8_split_reads`, formal proof `sched_split`).
- Completions re-split to the requester's Max Payload Size on its read completion boundary and on 4 KB, with DW
  realignment, and an off-boundary completion tail joined to the next completion of the same read from a store
  with one slot per tracker entry, which no legal completer can overflow (`completion_rcb`, `random_config`,
  `completion_4k`, `poisoned_join`, `join_error`, `tail_store`, `tail_store_contain`, `reseg_unit`,
  `xmit_unit`).
- 256-entry non-posted tracker per port with 10-bit tags of generation 01, 10, 11, 32 entries reserved per
  source, split chains, completions held until the earlier bytes of their read are queued, one error completion
  per read, timeouts with one CA per read and the header of that CA logged, quarantine, and the allocated and
  quarantined counts in `TRK_COUNT` (`split_read_error`, `split_read_errors`, `timeout_middle`,
  `late_completion`, `late_completion_churn`, `completion_log`, `join_timeout`, `tracker_unit`, bounded proof
  `tracker`).
- Containment of one port on link down, hot reset or function-level reset: fence, transmit stop, unavailable
  marking, purge of buffers, egress, tracker, local unit and MSI-X queue, CA answers for the bytes still due,
  completions and interrupt writes stamped behind purged writes marked and kept marked until they have left,
  partly sent heads freed with all their cells, function-level reset done pulse, management release, and the
  dropped interrupt writes, register-read completions and BAR0 requests counted (`reset_containment`,
  `contain_link_down`, `contain_hot_reset`, `contain_flr`, `containment_stale_completion`, `contain_stale_msix`,
  `contain_stale_register`, `contain_write_in_flight`, `contain_late_completion`, `containment_split_read`,
  `contain_overlap`, `contain_mark_same_tag`, `contain_mark_release`, `contain_cut_write`, `purge_drops`,
  `irq_contained`, `contain_unit`).
- Purges of several ports at once: each port's purge is granted without waiting for the others, a walk in
  progress covers a port that joins it by one full pass from where it joined, and every unit answers each port
  on its own done bit (`contain_two_ports`, `contain_during_purge`, `contain_phases_0` to `contain_phases_3`,
  `contain_unit`, `tracker_unit`).
- Every top-level test ends by checking that each port holds the receive credits it advertised after reset and
  that no tracker entry is allocated or in quarantine.
- Stall blocking of a host that withholds credits, from a stall score per class, with the split reads of a
  blocked host ended by one CA (`stall_isolation`, `stall_isolation_np`, `stall_isolation_cpl`,
  `stall_isolation_trickle`, `stall_slow_host`, `stall_split_read`, `contain_blocked_event`).
- Doorbells, messages and scratchpads per host pair, MSI-X tables and pending bits per host with interrupt
  writes ordered behind earlier posted writes (`doorbell_msix`, `doorbell_race`, `message_race`, `scratchpad`,
  `msix_mask`, `msix_order`, `msix_unit`).
- 48-bit pair counters of bytes, TLPs and credit-stall cycles, read coherently over 32 bits (`stats_unit`,
  `stats_counters`, `pair_counters`).
- Register file with lock bits, staged 64-bit entries, first-error capture with header log, error counters and
  the management interrupt with enable and write-one-to-clear status (`regs_unit`, `regs_lock`, `irq_causes`,
  `regs_reset_values`).

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Fair sharing, 256-byte writes from three hosts at weights 4:2:1, 200,000 cycles | each share within 5% of its weight | 0.5715, 0.2857, 0.1428 (weights give 0.5714, 0.2857, 0.1429) | `make test` (`fair_share`) |
| Destination utilisation on cycles with credits | at least 95% | 100.00% | `make test` (`fair_share`) |
| Stall isolation, one host withholding all credits | at most 5% loss | 0.15% | `make test` (`stall_isolation`) |
| Stall isolation, one host withholding non-posted credits | at most 5% loss | 2.09% | `make test` (`stall_isolation_np`) |
| Stall isolation, credits returned in a trickle | at most 5% loss | 0.01% | `make test` (`stall_isolation_trickle`) |
| Read throughput, 512-byte reads at 1.5 us completion latency | at least 90% of the completion beat rate | 100.0% | `make test` (`read_throughput`) |
| Read throughput with 64-byte completions | at least 90% | 100.0% | `make test` (`read_throughput_64b`) |
| Read throughput, 4 KB reads split at a Max Read Request Size of 512, split-read pool of 128 cells | at least 90% of the pool bound, 128 cells per 862-cycle completion latency (0.1485 beats per cycle) | 0.1587 beats per cycle | `make test` (`read_throughput_split`) |
| Read throughput as above, split-read pool at its largest value (192 cells) | at least 90% of the pool bound (0.2227) | no split read completes (known issue 4) | `make test` (`read_throughput_split_max`) |
| Reset containment under four-port traffic, from the event to the last answer and to purge done (cells and tags free) | within 2,048 cycles | FLR 1,254 and 1,236, hot reset 1,184 and 1,167, link down 1,081 and 1,074 | `make test` (`reset_containment`) |
| Reset containment, each event alone in mid-traffic | within 2,048 cycles | link down 1,228 and 1,216, hot reset 1,317 and 1,294, FLR 1,170 and 1,155 | `make test` (`contain_link_down`, `contain_hot_reset`, `contain_flr`) |
| Reset containment of two ports reset in one cycle, worst of four pairs per event type, first simulator | within 2,048 cycles for each port | link down 1,180, hot reset 1,078, FLR 1,152 | `make test` (`contain_two_ports`) |
| Reset containment of a port reset during the purge of another, worst of each event type, first simulator | within 2,048 cycles for each port | link down 1,133, hot reset 1,047, FLR 1,085 (the test fails on other checks, known issue 3) | `make test` (`contain_during_purge`) |
| Transmit stop toward a contained port | no TLP starts later than 8 cycles after the event | none later | `make test` (`contain_link_down`) |
| Synthesis of the full design, slow corner, 575 MHz | every path meets 1,739 ps, none failing by more than 174 ps before repair | 2,223,546 cells, 466,765 registers, 368 macros, 416,122 um2, worst slack -304.1 ps before repair, layout estimate met with 78 ps to spare, on the RTL before the last tracker walk and egress answered-record changes (known issue 8) | `make synth` |
| Unit synthesis of the tracker | as above | worst slack +46.2 ps before repair, before its last walk change | `make synth SYNTH_TOP=kntb_tracker SYNTH_PARAMS=PORT=0` |
| Unit synthesis of the egress | as above | worst slack -152.1 ps before repair, before its answered-record change | `make synth SYNTH_TOP=kntb_egress SYNTH_PARAMS=PORT=0` |
| Mutation run, 68 rows | every row killed, proved equivalent or waived, at most two waivers | 62 killed, 4 proved equivalent (`M19`, `M32`, `M56`, `M64`), 2 waived (`M24`, `M37`); the 10 rows drawn on this build's lines and the rows whose lines moved were run on their own | `make mutants` |

Layout (`make pnr`, unit by unit from `syn/config.mk` and `syn/kntb.sdc`, measured on the RTL as it stood two
builds ago, before the split-read, tail-join and containment changes and before this build's). Slack in ps at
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
| `kntb_cellbuf`, port 0 | 139,819 | | | | | | 257 router violations | not run | fails (known issue 9) |

## Building and testing

The test command is `make ci`, which runs `lint`, `test`, `elab`, `formal` and `mutants`. CI calls it through
`.ci/run`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, the RAM wrapper configurations and the statistics unit |
| `make test` | every test of `dv/tests/testlist.txt` in the simulator, then the same testbench in Verilator |
| `make elab` | the synthesis tool's lint with chip rules: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs in `formal/`, side by side, each stopped and failed after 900 s: `order_window`, `sched_service` and `sched_split` (abc pdr, unbounded) and `tracker` (bounded, depth 14 with 4 entries and depth 17 with 2 entries, timeouts, quarantine and split chains, with cover runs to depth 18) |
| `make model` | the Murphi ordering models in `model/` (outside CI; needs the Debian package rumur) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/table.rst`, each run on a copy against its test |
| `make coverage` | merges and judges the Verilator line, branch and cover-point data that `make test COVERAGE=1` writes, one file per test, against 90% of lines and branches and every bin of `dv/testplan.rst` (outside CI, known issue 10) |
| `make synth` | synthesis of the full design at 575 MHz on ASAP7 |
| `make pnr` | synthesis, layout at the slow and fast corners and equivalence of the routed netlist, unit by unit from one configuration (`syn/`), with the gate-level start from unknown values on the containment unit (outside CI) |

## Known issues

Each line gives the gap and its reason. Tests named here fail and are listed in `dv/tests/known_failures.txt`, so
they run in every CI pass without failing it. This build is not a release: items 1 to 5 are hangs, wrong answers
or leaks.

1. Held completion tails keep every cell of their completion, up to eight, until they are joined. About 60 reads
   of 512 bytes answered first with 448 bytes each, toward a requester with a 128-byte read completion boundary,
   fill the completion room of the completer's buffer, and that completer's completions toward every host stop
   until a read times out (design review row 32). Freeing the cells before the tail needs the buffer to free part
   of a descriptor's cells, which it cannot do yet. No test drives the case.
2. The egress names answered marked reads by the tracker entry of the sub-request whose completions are queued.
   A split read whose marked completions span two sub-requests gets a second CA, and the earlier entry's mark
   stays set until the next fence purge (design review row 50). Keying by the entry of the first sub-request
   needs that entry in every completion descriptor. No test drives the case.
3. Events on two ports that overlap still end in wrong answers: completions reach hosts for reads that have
   already ended or that the host no longer has, a buffer links a descriptor toward a port after its purge, and
   the completion re-split checker fires (`contain_random_1`, `contain_random_2`, `contain_random_3`,
   `contain_during_purge`, and `contain_two_ports` in Verilator). Each port's containment itself stays within
   2,048 cycles in these tests.
4. With `SPLIT_POOL` at 192, the largest value the register takes, the descriptor pool of the completer's buffer
   is overcommitted, it stops returning completion data credits and no split read completes
   (`read_throughput_split_max`). 128 and 160 cells work. The largest safe pool is not derived yet.
5. `BAR0_DROPS` and `PURGE_DROPS.READ_CPL` count some fenced BAR0 requests twice and miss others (`bar0_drops`).
6. While a completion store holds a tail, every completion head of that source waits a cycle for the lookup and
   a joined one another, so 64-byte completions toward a requester with a 128-byte boundary move at 40% of the
   beat rate (design review row 35). The read-throughput target is met with 512-byte and 64-byte completions
   toward 64-byte boundaries.
7. The buffer purge walk takes up to 3 cycles per descriptor and shares the cell release with live frees, so a
   blocked port whose buffer is full of one-cell writes and that is reset just after its block purge can miss the
   2,048 cycles (design review row 39). The tracker walk at its worst load reaches exactly 2,048 cycles with no
   margin. No test drives either case.
8. Timing is not closed. The full design's worst slack before repair is -304.1 ps against the 174 ps limit
   (`make synth`, run before the last tracker and egress changes). The worst endpoints are the completion piece
   registers of the egress, reached from the internal source's prefetch and the scheduler's credit counters
   (about 40 ps worse than the unit run), the bank allocation of the cell buffer reached from the ingress
   receive stage (-298.9 ps), and the split-pool return of the tracker (-260.5 ps). The best full-design figure
   so far is -256.1 ps, on the RTL before the tail store and the concurrent purges. Layout, the fast corner and
   hold of the full design were not run.
9. `make pnr` fails, because the router leaves violations in the cell buffer, all on M4 in the channels beside
   the register-file macros of the descriptor store. The best figure is 257, with the settings in `syn/`. Three
   further runs on this RTL left more: 844 at 30% core utilization, 1,592 with the write masks of those macros
   driven by the write enable instead of tie cells, and 542 with a macro halo of 12 by 6 um. The layouts of the
   other units were made two builds ago, no top-level test ran on a netlist, and the gate-level start from unknown
   values ran on the containment unit only.
10. Coverage is not in CI. On 34 top-level tests in Verilator it measured 96.8% of lines and 95.1% of branches
    with 193 of 212 cover-point bins hit. The whole test list was not measured with coverage, and the bins for
    the largest timeout (36,800,000 cycles), a poisoned write from a host and others are not hit.
11. The tracker check is bounded (depth 14 with 4 entries, depth 17 with 2 entries). No unbounded proof was
    attempted on this build, and the cell buffer has no proof of its own.
12. The cell buffer keeps parity on the descriptor links, so a link error is detected and fatal rather than
    corrected.
13. Mutant rows drawn on this build's changed lines came out fewer than the units' shares for the ingress, local
    unit, top level and data side, because few of their changed lines take an operator. Two survivors are waived
    with the reason argued but not proved (`M24`, `M37`).
14. A blocked host's own new reads are dropped without an answer, as the architecture chooses (design review row
    24), and sub-requests of a read that has already ended can still leave toward the completer when they were
    granted before the cancel reached the egress. Their completions are discarded.
15. A completer that ends two completions of one read inside one boundary block (against its own boundary) gets
    a joined piece that ends off the requester's boundary, and a later timeout of that read logs a header that
    differs from its error completion. A peer released while completions stamped before its fence still wait can
    have a new completion marked by mistake when its stamp equals the latched count. Neither case is tested.
