# Kaveh-NTB

Kaveh-NTB is a four-host PCIe non-transparent bridge in synthesizable SystemVerilog. It joins four PCIe 5.0 x8
endpoint controllers at their 512-bit transaction-layer ports on one 575 MHz clock, forwards memory requests and
completions between the hosts through translation windows, and keeps each host's traffic, credits and errors away
from the others.

```
   host 0        host 1        host 2        host 3
     |             |             |             |
  controller    controller    controller    controller
     |             |             |             |
 +---+-------------+-------------+-------------+---+
 |  ingress: straddled beats, BAR0/BAR2/BAR4,       |
 |  translation, partition, aperture, firewall      |
 |  cell buffer per port: 512 x 64 B cells, SECDED, |
 |  descriptors, queues per destination and class   |
 |  egress per port: ordering, weighted deficit     |
 |  round robin, token buckets, posted split,       |
 |  staging, transmit packer                        |
 |  tracker per port: 256 tags, completion mapping  |
 |  local unit per port: BAR0 queue, own completions|
 |  register file: AXI4-Lite and four BAR0 targets  |
 +-------------------------+------------------------+
                           |
                 management processor (AXI4-Lite)
```

The specification is in `doc/interface.rst` (ports, formats and the outcome of every TLP), `doc/registers.rst`
(register map, with the C header `include/kntb_regs.h`) and `doc/architecture.rst` (units, pipelines and
storage). `doc/ordering_model.rst` gives the ordering and containment rules that the Murphi models in `model/`
checked, and `doc/design_review.rst` lists the faults found in the plan and what covers each. The tool flow is
described in `tools/README.rst`.

## Features

Working in this build, each exercised by the tests named:

- Four ports with straddled receive and transmit beats, two TLP starts per beat (`two_start_beats`).
- BAR2 direct windows per peer and 256 BAR4 segments per port, translated by OR, checked against the partition
  matrix, the destination aperture and a 32-entry requester-ID firewall (`random_traffic`, `errors`).
- Segment rewrite by a host through its own BAR0, applied to the host's next TLP (`segment_rewrite`).
- Cell buffer of 32 KB per port in four single-port banks with SECDED, per-class reserves, per-destination caps,
  and a write queue with a credit rule for the case where one bank holds the free cells (`cellbuf_unit`).
- PCIe ordering per source and destination pair with windowed sequence stamps, relaxed and ID-based ordering
  (`ordering_wrap`, formal proof `order_window`).
- Weighted deficit round robin between sources with token-bucket caps, checked against transmit credits
  (`fair_share`, formal proof `sched_service`).
- Posted writes split at the destination's Max Payload Size.
- 256-entry non-posted tracker per port with 10-bit tags of generation 01, 10, 11 and 32 entries reserved per
  source (`read_throughput`, formal proof `tracker`).
- Register file on AXI4-Lite and BAR0 of every host with lock bits, first-error capture with header log, error
  counters and the management interrupt (`errors`, `bar0_flood`, `regs_unit`).

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Fair sharing, 256-byte writes from three hosts at weights 4:2:1, 200,000 cycles | each share within 5% of its weight | 0.5714, 0.2857, 0.1429 (weights give 0.5714, 0.2857, 0.1429) | `make test` (`fair_share`) |
| Destination utilisation on cycles with credits | at least 95% | 99.99% | `make test` (`fair_share`) |
| Read throughput, 512-byte reads at 1.5 us completion latency | at least 90% of the completion beat rate | 100.0% | `make test` (`read_throughput`) |
| Read throughput with 64-byte completions | at least 90% | 100.0% | `make test` (`read_throughput_64b`) |
| Line and branch coverage of the RTL, Verilator, whole test list | 90% each | 95.7% of lines, 94.8% of branches | `make coverage` |
| Stall isolation | at most 5% loss | not measured, containment not built | `make test` (`stall_isolation`, known failing) |
| Reset containment | every request answered and every cell and tag free within 2,048 cycles | not measured, containment not built | `make test` (`reset_containment`, known failing) |

## Building and testing

The test command is `make ci`, which runs `lint`, `test`, `elab`, `formal` and `mutants`. CI calls it through
`.ci/run`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build and the RAM wrapper configurations |
| `make test` | every test of `dv/tests/testlist.txt` in the simulator, then the same testbench in Verilator |
| `make elab` | the synthesis tool's lint with chip rules: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs in `formal/`: `order_window` and `sched_service` (abc pdr, unbounded) and `tracker` (k-induction at 4 entries) |
| `make model` | the Murphi ordering models in `model/` (outside CI; needs the Debian package rumur) |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/table.rst`, each run on a copy against its test: 29 killed, 1 waived as proved equivalent |
| `make coverage` | Verilator line and branch coverage of the test list |
| `make synth` | synthesis of the full design at 575 MHz on ASAP7 |
| `make pnr` | layout, not built yet |

## Known issues

Each line gives the gap and its reason. Tests named here fail and are listed in `dv/tests/known_failures.txt`, so
they run in every CI pass without failing it.

1. Containment and reset of one port (link down, hot reset, function-level reset) is not built. The port event
   inputs are ignored and `ntb_ctl_flr_done` never pulses, so requests to a reset host are never answered
   (`reset_containment`, `containment_split_read`, `containment_stale_completion`). The reset-containment target is
   not measured.
2. Stall detection and host blocking are not built, so a host that withholds credits eventually stops every host
   that sends to it (`stall_isolation`, `stall_isolation_np`, `stall_split_read`). The stall-isolation target is not
   measured.
3. Read splitting to the destination's Max Read Request Size and completion re-splitting to the requester's Max
   Payload Size and read completion boundary are not built. Reads leave whole and completions pass as the completer
   sent them (`split_read_park`, `split_read_error`, `completion_rcb`). The reference model does not yet predict
   split reads either.
4. Completion timeouts and tracker quarantine are not built (`timeout_middle`, `late_completion`). A read that is
   never answered holds its tracker entry for ever.
5. Doorbells, scratchpads, message registers and MSI-X are not built. BAR0 pages 0x3000 and 0x4000 read as zero
   and ignore writes (`doorbell_msix`).
6. The per-partition statistics counters (bytes, TLPs and credit-stall cycles per pair) are not built. Error
   counters and first-error capture are built.
7. Timing is not closed. Synthesis of the full design (`make synth`) reports a worst setup slack of -312.7 ps with
   ideal clocks before repair, and its own layout estimate meets the 1,739 ps clock with 74 ps to spare. Unit runs
   still show failing register-to-register paths in the cell buffer's credit pipeline (-128 ps) and the egress
   cell return path (-184 ps from a port with a 30% input delay). Layout, the fast corner and hold were not run.
8. `make pnr` (layout, equivalence checking of the routed netlist, and the gate-level test from unknown values) is
   not built, so `make pnr` fails.
9. `make coverage` is not part of CI, and the test plan has no cover points (covergroups) yet.
10. The tracker's tag allocation proof runs at 4 entries, because the proof at 8 entries did not finish in five
    minutes.
11. The cell buffer keeps parity on the descriptor links, so a link error is detected and fatal rather than
    corrected. Its error events carry no header.
12. Management writes to an aperture take effect one 32-bit half at a time, so a TLP translated in between sees a
    half-updated aperture.
13. The internal source of a port sends at most one TLP every two cycles.
