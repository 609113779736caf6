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
- Posted writes split at the destination's Max Payload Size, reads split at its Max Read Request Size into
  tracked sub-requests that end on aligned addresses, and completions re-split to the requester's Max Payload
  Size on its read completion boundary with DW realignment in the data side (`reseg_unit`, `egress_unit`,
  `xmit_unit`, `completion_4k`, `egress_shifted`, formal proof `sched_split`).
- 256-entry non-posted tracker per port with 10-bit tags of generation 01, 10, 11, 32 entries reserved per
  source, split chains, completions held until the earlier bytes of their read are queued, timeouts with one
  CA per read, and quarantine (`tracker_unit`, `late_completion`, `irq_timeout`, bounded proof `tracker`).
- Containment of one port on link down, hot reset or function-level reset: fence, unavailable marking, purge of
  buffers, egress, tracker and local unit, CA answers, management release (`contain_unit`, `ingress_unit`,
  `containment_split_read`, `irq_contained`).
- Stall blocking of a host that withholds credits, from a stall score per class (`stall_isolation`,
  `stall_isolation_np`, `stall_isolation_cpl`).
- Doorbells, messages and scratchpads per host pair, MSI-X tables and pending bits per host with interrupt
  writes ordered behind earlier posted writes (`doorbell_msix`, `doorbell_race`, `message_race`, `scratchpad`,
  `msix_mask`, `msix_order`, `msix_unit`).
- 48-bit pair counters of bytes, TLPs and credit-stall cycles, read coherently over 32 bits (`stats_unit`,
  `stats_counters`).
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
| Read throughput, 512-byte reads at 1.5 us completion latency | at least 90% of the completion beat rate | 100.0% | `make test` (`read_throughput`) |
| Read throughput with 64-byte completions | at least 90% | 100.0% | `make test` (`read_throughput_64b`) |
| Read throughput, 4 KB reads split at a Max Read Request Size of 512 | at least 90% | not met, the run stalls (known issue 4) | `make test` (`read_throughput_split`) |
| Reset containment | every request answered and every cell and tag free within 2,048 cycles | not met (known issue 3) | `make test` (`reset_containment`, `contain_*`) |
| Synthesis of the full design, slow corner, 575 MHz | every path meets 1,739 ps, none failing by more than 174 ps before repair | 1,755,098 cells, 373,999 registers, 320 macros, 337,837 um2, worst slack -443.7 ps before repair, layout estimate met with 33 ps to spare | `make synth` |
| Unit synthesis of the tracker after its engine register | as above | worst slack -149.6 ps before repair | `make synth SYNTH_TOP=kntb_tracker SYNTH_PARAMS=PORT=0` |
| Mutation run, 49 rows | every row killed, proved equivalent or waived, at most two waivers | 44 killed, 3 proved equivalent, 2 waived | `make mutants` |

The full-design synthesis figures were measured before the tracker's engine register was added. Its 200 worst
endpoints all started in the tracker engine, which the unit run above now places inside the 174 ps limit. The
full design was not synthesized again after that change.

## Building and testing

The test command is `make ci`, which runs `lint`, `test`, `elab`, `formal` and `mutants`. CI calls it through
`.ci/run`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, the RAM wrapper configurations and the statistics unit |
| `make test` | every test of `dv/tests/testlist.txt` in the simulator, then the same testbench in Verilator |
| `make elab` | the synthesis tool's lint with chip rules: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs in `formal/`, side by side: `order_window`, `sched_service` and `sched_split` (abc pdr, unbounded) and `tracker` (bounded, depth 14, 4 entries) |
| `make model` | the Murphi ordering models in `model/` (outside CI; needs the Debian package rumur) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/table.rst`, each run on a copy against its test |
| `make coverage` | Verilator line and branch coverage of the test list |
| `make synth` | synthesis of the full design at 575 MHz on ASAP7 |
| `make pnr` | layout, not built yet |

## Known issues

Each line gives the gap and its reason. Tests named here fail and are listed in `dv/tests/known_failures.txt`, so
they run in every CI pass without failing it.

1. The completion tail join is not built. A completion that ends off the requester's read completion boundary
   (a completer with a 64-byte boundary answering a requester with a 128-byte one) is forwarded as it is, so a
   piece that is not the last can end off the boundary (`completion_rcb`, `random_config`).
2. Split reads are not completed at the top level in several cases, although the tracker, the egress and the
   buffer each pass their unit tests for them (`split_read_park`, `split_read_error`, `timeout_middle`,
   `read_sizes`).
3. Containment is built in every unit and `containment_split_read` and `irq_contained` pass, but the
   reset-containment target is not met. The CA completions of reads answered at containment carry a byte count
   and lower address that are not those of the bytes still due (`contain_hot_reset`, `contain_flr`), no
   function-level reset done pulse is seen in `reset_containment`, TLPs start toward a port 33 and more cycles
   after its link-down event (`contain_link_down`), and completions stamped behind purged posted writes are not
   marked (`containment_stale_completion`). Descriptors that the egress drops at a purge are freed without their
   cells, because the egress does not yet use the buffer's free-with-cells request.
4. 4 KB reads split at a Max Read Request Size of 512 stall before the end of `read_throughput_split`, so that
   target is not measured. Reserving pool cells for every later sub-request also limits how many can be in flight
   with the default pool size.
5. A split read toward a blocked host is never completed, because the tracker's block purge answers only reads
   with no sub-request in flight (`stall_split_read`). A blocked host's own new reads are dropped without an
   answer, as the architecture chooses (design review row 24).
6. The credit-stall pair counter counts no cycles toward a host that withholds posted credits (`pair_counters`).
7. Timing is not closed. The full design's worst slack before repair is -443.7 ps in the tracker engine, above
   the 174 ps limit, and was not measured again after the tracker's engine register, whose unit run gives
   -149.6 ps. Unit runs of the cell buffer (-79.6 ps) and the egress (-94.3 ps) stay inside the limit. Layout,
   the fast corner and hold were not run.
8. `make pnr` (layout, equivalence checking of the routed netlist, and the gate-level test from unknown values)
   is not built, so `make pnr` fails.
9. `make coverage` is not part of CI, and the test plan has no cover points (covergroups) yet. Coverage was last
   measured before this build's new units.
10. The tracker check is bounded (depth 14, 4 entries), because the unbounded proof did not finish in 20 minutes
    with split chains and quarantine.
11. The cell buffer keeps parity on the descriptor links, so a link error is detected and fatal rather than
    corrected.
12. The new mutant rows came one short of the RAM wrappers' share, because too few of their changed lines take
    an operator. Rows whose lines were rewritten in this build left the table, as its rules allow. Three
    surviving rows are proved equivalent with eqy and two are waived with the reason argued but not proved
    (`M24`, a depth compare that the prefetch ring rule makes redundant, and `M37`, a constant bit that no read
    reaches, in a file the proof flow cannot read).
