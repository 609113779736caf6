Kaveh-NTB architecture
======================

The bridge has four identical port slices and a register file shared by all of them. A slice holds the ingress,
the cell buffer, the egress with its re-segmentation and transmit stages, the non-posted tracker and the local unit
of one port. Every TLP that a host sends is classified, translated and checked by its own ingress, stored once in
its own cell buffer, and later read out by the egress of its destination. The egress of port ``d`` reads the cell
buffers of the three other ports and the internal source of its own port. Tracker ``d`` holds the reads sent out of
egress ``d`` and is looked up by ingress ``d`` when host ``d`` answers them.

.. code-block:: text

          host p                                             host d
            |                                                  ^
     rx beats, credits                                   tx beats, credits
            v                                                  |
   +-----------------+   descriptors   +-------------+   +-------------+
   | ingress p       |---------------->| cell buffer |-->| egress d    |<-- internal source d
   | lookup: xlate,  |   cells         | p           |   | prefetch,   |    (local unit d)
   | firewall, trk p |---------------->|             |   | order, sched|
   +-----------------+                 +-------------+   | xmit        |--> tracker d
            |  BAR0 and rejects (local queue)             +-------------+
            v
   local unit p <--> register file (AXI4-Lite, four BAR0 queues)

All logic runs on ``clk``. ``rst_n`` passes through the reset synchronizer (``kntb_reset_sync``) and its
synchronized copy resets every unit. Link down, hot reset and function-level reset are functional events handled by
containment, never hardware resets.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Instances
   * - Port ingress, address translation, requester-ID firewall
     - ``kntb_ingress`` with ``kntb_ingress_rx``, ``kntb_ingress_hdrq``, ``kntb_ingress_lookup``,
       ``kntb_ingress_order``, ``kntb_xlate``, ``kntb_firewall``
     - 4
   * - Cell buffer and receive credits
     - ``kntb_cellbuf`` with ``kntb_cellbuf_alloc``, ``kntb_cellbuf_cells``, ``kntb_cellbuf_queues``,
       ``kntb_cellbuf_credit``, ``kntb_secded_enc``, ``kntb_secded_dec``
     - 4
   * - Egress scheduler, ordering engine, posted re-segmentation
     - ``kntb_egress`` with ``kntb_egress_prefetch``, ``kntb_order``, ``kntb_sched``, ``kntb_reseg_piece``,
       ``kntb_reseg_issue``
     - 4
   * - Egress data side and transmit packer
     - ``kntb_egress_xmit``
     - 4
   * - Non-posted tracker and completion mapper
     - ``kntb_tracker``
     - 4
   * - Local unit (BAR0 queue, internal source)
     - ``kntb_local``
     - 4
   * - Register file and partition manager
     - ``kntb_regs``
     - 1

The containment sequencer, doorbells and messages, MSI-X and statistics units are specified below and in the
interface specification, and are not part of this build.

Unit boundaries
---------------

Every type that crosses a unit boundary is in ``kntb_pkg``. The boundaries follow these rules.

Every header that reaches an ingress ends in exactly one enqueue into its cell buffer or exactly one header-ending
drop. A drop frees the TLP's cells. A BAR0 write is enqueued to the local queue with its payload DWs copied into the
descriptor, and its payload cells are returned by a separate cells-only drop. The cell buffer counts the headers in
flight (credited or arrived, not yet enqueued or dropped) and never lets them exceed the header queue depth of 64.

Each buffer has a client port per destination. Client ``d`` of buffer ``q`` is egress ``d``, and client ``q`` of
buffer ``q`` is local unit ``q``. A client pops the head descriptor of one of its queues with a request that is
granted in the same cycle (one grant per buffer per cycle) and receives the descriptor later, in grant order. It
reads cells with requests that are also granted in the same cycle. Data returns in grant order with an
uncorrectable flag, and a granted read frees its cell. The client frees the descriptor when it is done with it.

Cells are allocated before they arrive. The buffer offers two pointers per cycle, in two different banks whenever
two banks have free cells, and the ingress takes them in order. A descriptor is linked into its queue only after all
its cells are in the banks.

The egress hands the data side one piece per grant. A piece is one TLP as it will be sent, with its final header
and its cell list, or with inline data for an internal TLP. The data side transmits pieces in exactly the order it
received them, so the ordering engine may count a posted write as retired when its last piece is granted.

The tracker offers a registered availability flag per source that already accounts for the previous cycle's
allocation, and the tag of the next free entry. Completion lookups are pipelined and answered in order.

Ordering
--------

Each ingress keeps a posted sequence counter per destination (10 bits). A posted write takes the next value as
its stamp. A read or completion takes the counter's current value, which is the sequence of the last posted write
it must not pass. A completion with relaxed ordering is marked order-free. With ID-based ordering the stamp is the
last sequence of a posted write from the same requester ID (the completer ID for a completion) toward that
destination, from a table of four recent IDs per destination. An ID not in the table takes the table's floor, which
is raised to the counter value whenever an entry is evicted, so a miss is never unsafe.

The egress of ``d`` keeps, per source ``q``, the count of posted writes retired. A stamp ``s`` is unmet only while
``0 < (s - retired) <= (enqueued - retired)`` modulo 2^10, so a stamp older than every outstanding posted write is
met however long it waited. An internal TLP carries one stamp per peer, taken when it was built, and waits until
each is met.

Containment
-----------

Containment is specified here and is not part of this build.

Link down, hot reset or function-level reset of port ``x`` fences ingress ``x`` (a partly received TLP is
discarded and no credits are returned), lets egress ``x`` finish the TLP it is sending, and marks ``x`` unavailable
in every slice. Every queue is then purged of ``x``'s TLPs by a walk of one descriptor per cycle per buffer.
Requests toward ``x`` that have not started get CA completions from the internal source of their own port, posted
writes and completions toward ``x`` are freed, and posted writes of ``x`` are freed and counted as retired. A
completion or internal interrupt write stamped behind a purged posted write is not delivered as a success: the
completion is replaced by one CA completion for its read, and the interrupt write is cancelled. Every original read
in tracker ``x`` gets one CA completion for the bytes not yet queued, and entries in other trackers whose requester
was ``x`` go to quarantine. Port ``x`` reports contained and stays fenced until management releases it.

A host that withholds credits is blocked by the same machinery. Each egress keeps a stall score per class toward
its host. A class's score rises by one in every cycle in which a head TLP of that class is held by the host's
credits alone, and falls by the stall weight (reset value 8) in every cycle that sends a beat of that class, never
below zero. When any class's score passes the stall threshold (reset value 4,096) the host is blocked: requests
toward it are answered with CA, posted writes and completions toward it are dropped, its entries in other trackers
go to quarantine, its new non-posted requests are dropped, and every read in its own tracker that still has
unissued sub-requests is ended with one CA completion while its issued entries go to quarantine.

Re-segmentation
---------------

Posted writes above the destination's Max Payload Size are split at payload offsets that are multiples of it, so
every piece starts on a cell boundary. This build sends reads and completions whole. Read splitting to the
destination's Max Read Request Size and completion re-splitting to the requester's Max Payload Size are specified
as follows and not built: every sub-request but the last ends at an address aligned to the Max Read Request Size,
a completion for a later sub-request is parked until the earlier ones have finished, an error status or timeout on
any sub-request ends the original read with one error completion covering every byte not yet sent and cancels the
rest, and an off-boundary completion tail is joined to the next completion of the same read so that every
completion piece but the last ends on the requester's read completion boundary.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Array
     - Per port
     - Organization
   * - Cell data
     - 4 x 128 x 576 bits
     - four single-port banks, each nine ``fakeram7_128x64`` macros
   * - Descriptors
     - 256 x 256 bits
     - one-read one-write, eight ``fakeregfile_128x64`` macros
   * - Header queue
     - 64 entries
     - one-read one-write register-file macros
   * - BAR4 segments
     - 256 x 64 bits
     - one-read one-write, two ``fakeregfile_128x64`` macros
   * - Tracker static fields
     - 256 x 64 bits
     - one-read one-write, two ``fakeregfile_128x64`` macros

Arrays of 4,096 bits or less are flops. The RAM wrappers (``kntb_ram_sp`` and ``kntb_ram_1r1w``) pick the macros.
A read of the address written in the same cycle is undefined in the one-read one-write macros, so every user
bypasses or avoids it.
