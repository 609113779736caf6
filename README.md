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
  held descriptors for split reads and a split-read pool (`cellbuf_unit`).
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
  of eight tails per source (`completion_rcb`, `random_config`, `completion_4k`, `poisoned_join`, `join_error`,
  `reseg_unit`, `xmit_unit`).
- 256-entry non-posted tracker per port with 10-bit tags of generation 01, 10, 11, 32 entries reserved per
  source, split chains, completions held until the earlier bytes of their read are queued, one error completion
  per read, timeouts with one CA per read and the header logged, and quarantine (`split_read_error`,
  `split_read_errors`, `timeout_middle`, `late_completion`, `late_completion_churn`, `completion_log`,
  `tracker_unit`, bounded proof `tracker`).
- Containment of one port on link down, hot reset or function-level reset: fence, transmit stop, unavailable
  marking, purge of buffers, egress, tracker, local unit and MSI-X queue, CA answers for the bytes still due,
  completions and interrupt writes stamped behind purged writes marked, function-level reset done pulse,
  management release (`reset_containment`, `contain_link_down`, `contain_hot_reset`, `contain_flr`,
  `containment_stale_completion`, `contain_stale_msix`, `contain_stale_register`, `contain_write_in_flight`,
  `contain_late_completion`, `containment_split_read`, `irq_contained`, `contain_unit`).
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
| Stall isolation, one host withholding non-posted credits | at most 5% loss | 2.05% | `make test` (`stall_isolation_np`) |
| Stall isolation, credits returned in a trickle | at most 5% loss | 1.39% | `make test` (`stall_isolation_trickle`) |
| Read throughput, 512-byte reads at 1.5 us completion latency | at least 90% of the completion beat rate | 100.0% | `make test` (`read_throughput`) |
| Read throughput with 64-byte completions | at least 90% | 100.0% | `make test` (`read_throughput_64b`) |
| Read throughput, 4 KB reads split at a Max Read Request Size of 512, split-read pool of 128 cells | at least 90% | 15.87%, not met (known issue 1) | `make test` (`read_throughput_split`) |
| Reset containment under four-port traffic, from the event to the last answer and to purge done (cells and tags free) | within 2,048 cycles | FLR 1,255 and 1,236, hot reset 1,184 and 1,169, link down 1,056 and 1,055 | `make test` (`reset_containment`) |
| Reset containment, each event alone in mid-traffic | within 2,048 cycles | link down 1,228 and 1,216, hot reset 1,304 and 1,294, FLR 1,170 and 1,155 | `make test` (`contain_link_down`, `contain_hot_reset`, `contain_flr`) |
| Transmit stop toward a contained port | no TLP starts later than 8 cycles after the event | none later | `make test` (`contain_link_down`) |
| Synthesis of the full design, slow corner, 575 MHz | every path meets 1,739 ps, none failing by more than 174 ps before repair | 1,940,028 cells, 408,378 registers, 320 macros, 364,005 um2, worst slack -256.1 ps before repair, layout estimate met with 62 ps to spare (known issue 2) | `make synth` |
| Unit synthesis of the tracker | as above | worst slack -107.3 ps before repair | `make synth SYNTH_TOP=kntb_tracker SYNTH_PARAMS=PORT=0` |
| Mutation run, 58 rows | every row killed, proved equivalent or waived, at most two waivers | 52 killed, 4 proved equivalent, 2 waived | `make mutants` |

Layout (`make pnr`, unit by unit from `syn/config.mk` and `syn/kntb.sdc`, measured on the RTL
as it stood before this build's split-read, tail-join and containment changes). Slack in ps at the slow (WC) and fast (BC) corners, area in um2 of standard cells.

| Unit | Cells | Area | WC setup | WC hold | BC setup | BC hold | Unrouted, router DRC | Routed netlist vs RTL | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `kntb_contain` | 563 | 115 | 931.3 | 38.0 | 1,099.3 | 17.7 | 0, 0 | equivalent | pass, and its unit test passes on the netlist from unknown values |
| `kntb_stats` | 9,162 | 1,996 | 406.0 | 77.8 | 931.6 | 34.5 | 0, 0 | equivalent | pass |
| `kntb_local`, port 0 | 16,162 | 2,956 | 312.9 | 72.3 | 760.7 | 22.4 | 0, 0 | equivalent | pass |
| `kntb_tracker`, port 0, 64 entries | 46,962 | 8,287 | 200.8 | 76.0 | 726.8 | 33.5 | 0, 0 | equivalent | pass |
| `kntb_ingress`, port 0 | 26,096 | 6,932 | 211.5 | 52.0 | 482.2 | 18.5 | 0, 0 | equivalent | pass |
| `kntb_egress`, port 0 | 126,567 | 24,123 | 77.3 | 54.4 | 381.5 | 31.0 | 0, 0 | equivalent | pass |
| `kntb_regs` | 125,810 | 25,134 | 269.0 | 24.7 | 777.1 | 23.4 | 0, 0 | equivalent | pass |
| `kntb_cellbuf`, port 0 | 139,819 | | | | | | 257 router violations | not run | fails (known issue 8) |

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
| `make coverage` | Verilator line and branch coverage of the test list |
| `make synth` | synthesis of the full design at 575 MHz on ASAP7 |
| `make pnr` | synthesis, layout at the slow and fast corners and equivalence of the routed netlist, unit by unit from one configuration (`syn/`), with the gate-level start from unknown values on the containment unit (outside CI) |

## Known issues

Each line gives the gap and its reason. Tests named here fail and are listed in `dv/tests/known_failures.txt`, so
they run in every CI pass without failing it.

1. 4 KB reads split at a Max Read Request Size of 512 reach 15.87% of the completion beat rate at 1.5 us
   latency, not 90% (`read_throughput_split`). Every later sub-request reserves pool cells for its whole
   completion latency, as the architecture requires so that parked data never takes credits or cap from the
   earlier completion. At that latency 90% would need about 680 pool cells, more than the 512 cells of a
   buffer, so the target needs a different reservation rule and its own review. Unsplit 512-byte reads meet the
   target. The split-read pool resets to 0 cells, so until management programs it a split read issues one
   sub-request at a time.
2. Timing is not closed. The full design's worst slack before repair is -256.1 ps against the
   174 ps limit (`make synth`). Its worst endpoints are the completion piece registers of the egress, where the
   scheduler's grant reaches the start and tail registers of the tail join (about 130 of the 200 worst), and the
   park list heads of the tracker, reached from the engine's entry register (67). The previous build's full run gave
   -484.4 ps, from the scheduler's grant into the tracker's allocation. Registering the allocation moved the
   worst path to the tracker lookup's read of the entry table (-543.3 ps), which an early read of the looked-up
   entry then removed. The unit runs of the egress vary by about 100 ps between near-identical sources. Layout, the fast
   corner and hold of the full design were not run.
3. A completion piece that is not the last of its read can still end off the requester's read completion
   boundary in two cases, which `doc/interface.rst` names: a ninth tail held toward one requester from one
   completer (the completion then leaves whole, because waiting for a slot would wait behind the completions
   that free one), and a completer that ends two completions of one read inside one boundary block. No test
   fills the tail store.
4. The logged header of a timeout holds the bytes the tracker had not queued, not those of the error completion
   when the egress holds a tail of the read (`join_timeout`).
5. In `contain_overlap`, five CA completions built while two ports are purged pass peer writes that reached the
   bridge 64 to 120 cycles before their requests. The specification leaves the order free against a write still
   in its ingress, and the model allows 64 cycles for that, so it is not yet known whether the design or the
   model's allowance is wrong. The second of two ports contained in one cycle reaches purge done 2,152 cycles
   after the event, which the specification allows (one more purge time).
6. The egress tells marked reads of one peer apart by tag alone, so two marked reads with the same tag from two
   requester IDs of one host are taken as one and the second gets no answer from the egress. Marks end at the
   release of the peer, so a marked completion still queued then leaves as data. A head dropped at a purge after
   some of its pieces were granted is freed without its remaining cells. A marked completion that joins or
   leaves a held tail is sent unchanged. None of these cases is tested.
7. Interrupt writes and register-read completions dropped by a purge are not counted, and a BAR0 write popped
   while its own port is fenced is dropped rather than applied. The specification does not state either.
8. `make pnr` fails, because the router leaves 257 violations (244 on M4) in the cell buffer, so it has no timing,
   layout or equivalence result. The tracker was laid out at 64 of its 256 entries. The full design was not laid
   out, no top-level test ran on a netlist, the gate-level start from unknown values ran on the containment unit
   only, and the layouts were made on the RTL before this build's changes, so they were not repeated on it.
9. `make coverage` is not part of CI and was not run on this build, and the test plan has no cover points
   (covergroups) yet.
10. The tracker check is bounded (depth 14 with 4 entries, depth 17 with 2 entries), because neither abc pdr
    at 2 entries in 15 minutes nor k-induction closed it.
11. The cell buffer keeps parity on the descriptor links, so a link error is detected and fatal rather than
    corrected.
12. Mutant rows drawn on this build's changed lines came out fewer than the units' shares, because few of the
    changed lines of the cell buffer, ingress, register file and top level take an operator. Four surviving rows
    are proved equivalent with eqy, and two are waived with the reason argued but not proved (`M24`, a depth
    compare that the prefetch ring rule makes redundant, and `M37`, a constant bit that no read reaches, in a
    file the proof flow cannot read).
13. A blocked host's own new reads are dropped without an answer, as the architecture chooses (design review row
    24), and sub-requests of a read that has already ended can still leave toward the completer when they were
    granted before the cancel reached the egress. Their completions are discarded.
