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
buffer ``q`` is local unit ``q``. The link between them is registered at both ends and nothing on it is granted in
the cycle of the request. A client spends a slot for every pop or cell read it sends and gets the slot back with a
credit pulse when the buffer grants the request. Every request is answered exactly once, in request order per
client: a pop with a descriptor or an empty answer, a read with its data and an uncorrectable flag. A granted read
frees its cell. The client frees the descriptor when it is done with it, and may ask for it to be answered from the
local queue instead.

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

The ordering rules for purges, split reads, the internal source and the counter width were model checked
before this RTL was written. They are given, with the cases that the models found, in "Ordering and
containment rules".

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

Port ingress
------------

The ingress of a port (``kntb_ingress``) takes every receive beat of its controller, writes the payload
into its own cell buffer, and decides for each TLP where its descriptor goes. It is split into a receive
stage (``kntb_ingress_rx``), a header queue (``kntb_ingress_hdrq``) and a lookup pipeline
(``kntb_ingress_lookup``) that holds the translation (``kntb_xlate``), the requester-ID firewall
(``kntb_firewall``) and the ordering stamps (``kntb_ingress_order``). Assertions are placed in
``kntb_ingress_checker``, which is bound to ``kntb_ingress``.

Receive stage
~~~~~~~~~~~~~

The receive side has no ready signal, so the stage accepts a beat in every cycle. The beat is registered
once, then split into the TLPs it carries. A TLP that starts at byte 0 fills its cells beat by beat. A
TLP that starts at byte 32 has its payload shifted down by 32 bytes: the upper half of each beat is held
and joined to the lower half of the next one. One beat completes at most two cells, and the cells are
written in payload order on ``ing_cbuf_cell_wr_valid`` slot 0 first, taking
``cbuf_ing_cell_alloc_ptr[0]`` and then ``[1]``. The pointers are recorded in the cell list of the TLP.

The arrival of each header is reported on ``ing_cbuf_arrival_*`` in the cycle of its sop beat. The data
credits reported are those of ``data_credits()`` for a TLP with data and zero otherwise.

A TLP is pushed into the header queue in the cycle its last cell is written, or in the cycle after its
sop beat was registered when it carries no data. Up to two TLPs are pushed per cycle, in arrival order.

A TLP whose payload is larger than 512 bytes is malformed. Only its first eight cells are written, and
its later beats are absorbed without writes. It is dropped with ``ERR_MALFORMED``.

Header queue
~~~~~~~~~~~~

The header queue holds ``HDR_QUEUE_DEPTH`` (64) entries in two one-read one-write RAMs of 32 entries,
one for even and one for odd entries, so two pushes in one cycle land in different RAMs. An entry holds
the header, BAR-hit flags, cell list, cell count, the first 64 payload bits and the malformed flag. The
cell buffer keeps at most 64 headers in flight, so the queue cannot overflow. The head is read again in
every cycle it waits, so the RAM needs no output hold.

Lookup pipeline
~~~~~~~~~~~~~~~

The lookup takes one header per cycle through four stages and an output register.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Header queue RAM output. Classification by type and BAR hit, firewall compare of all 32
       entries, 4 KB crossing of the request, segment index and segment RAM read, tracker lookup of a
       completion.
   * - 2
     - Segment RAM output. Translated address, peer and translation check, partition check.
   * - 3
     - Destination aperture compare.
   * - 4
     - Outcome, descriptor, ordering stamp, tracker result of a completion.
   * - 5
     - Enqueue and drop requests to the cell buffer, error event.

A BAR hit is taken in the order BAR0, BAR2, BAR4. Translation ORs the base, with the bits below the
window cleared, into the offset. A request whose last byte lies in another slot or segment is found
without an adder, because windows are 4 KB or larger and a request spans at most two 4 KB pages.

Every stage advances when the stage after it is empty or advancing. Stage 4 waits for the cell buffer
to accept both its requests and, for a completion, for its tracker result. The pipeline adds no bubble
of its own, so back-to-back headers leave at one per cycle while the cell buffer is ready.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Last beat of a TLP to its cell writes
     - 2 cycles
   * - Last beat of a TLP to ``ing_cbuf_enq_valid`` or ``ing_cbuf_drop_valid``, no stall
     - 8 cycles
   * - Header queue entries
     - 64
   * - Tracker results waiting
     - 4 at most
   * - Cell writes per cycle
     - 2 at most
   * - Error events per cycle
     - 1 at most

Outcomes
~~~~~~~~

The outcome of each TLP follows the table of lookup outcomes in the interface specification. Every
header ends in exactly one enqueue or one drop with ``ing_cbuf_drop_cells_only`` low. Two TLPs also
free their cells with a separate drop with ``ing_cbuf_drop_cells_only`` high, in the same or a later
cycle than their enqueue: a BAR0 write, whose one or two payload DWs travel in the low 64 bits of
``desc.cells``, and a rejected non-posted request with data (an I/O or configuration write), whose
local descriptor has no cells. The next header reaches the output register only after both requests of
the previous one were accepted.

A malformed TLP is dropped with ``ERR_MALFORMED`` and gets no completion, even when it is non-posted.

Error events
~~~~~~~~~~~~

Errors are found only in stage 4, which decides one header per cycle, so ``ing_regs_err`` carries at
most one event per cycle and none is lost. The event is asserted for one cycle, in the cycle the
header's requests first appear at the output, with the received header.

Ordering stamps
~~~~~~~~~~~~~~~

Stage 4 keeps a posted counter per destination, advanced when a posted write toward that destination
leaves stage 4. A posted write is stamped with the counter after the increment. A non-posted request or
a completion is stamped with the counter of its destination. ``ing_egr_posted_enq_seq`` is a second
counter per destination that advances when the cell buffer accepts the posted write, so it never runs
ahead of the queue. A completion with Relaxed Ordering set has ``order_free`` set.

With ID-based ordering set, the stamp comes from a table of ``IDO_TABLE_ENTRIES`` (4) requester IDs per
destination, each holding the sequence of the last posted write from that ID. A non-posted request is
keyed by its requester ID and a completion by its completer ID. An ID not in the table takes the floor
of the table. Every posted write updates its ID's entry or replaces one in round-robin order. A
replaced entry raises the floor to the counter value before the write.

Lookup state changes
~~~~~~~~~~~~~~~~~~~~

A TLP is looked up once. It takes the segment entry, window and firewall state of the cycle it leaves
stage 1 or stage 2, and keeps its translation however long it waits afterwards.

A BAR0 write of length one or two DWs into page ``BAR0_LOOKUP_PAGE`` is counted when it leaves stage 1.
While the count is not zero, no header leaves stage 1. Each pulse of ``regs_ing_lookup_commit`` lowers
the count by one. The next TLP of the host therefore sees the new entry. The register file must pulse
the commit once for every such write that it receives, also for a write that a lock bit ignores, or
the port stays held.

A segment write on ``regs_ing_seg_wr`` to the entry being read in the same cycle is forwarded, so the
read returns the new entry.

Segment read-back
~~~~~~~~~~~~~~~~~

A pulse of ``regs_ing_seg_rd_req`` with an index starts one read-back, which is answered by a one-cycle
pulse of ``ing_regs_seg_rd_valid`` with the entry. The register file must not start another read-back
before the answer. The read uses a cycle in which the lookup does not read the segment RAM. When it has
waited more than 8 cycles, stage 1 is held for one cycle to give it the port, unless stage 2 holds a
BAR4 request that is reading its entry again.

Assertions
~~~~~~~~~~

``kntb_ingress_checker`` checks these properties:

- the header queue never overflows, and a second push comes only with a first one
- every header leaving stage 4 ends in exactly one enqueue or one header-ending drop, and a
  cells-only drop comes only with an enqueue
- headers ending never outnumber headers arrived, and at most 64 are in flight
- cell writes use slot 0 first, and only with a valid allocation pointer
- no header leaves stage 1 while the lookup is held, and a commit comes only while it is held
- the enqueue, drop and tracker lookup requests stay stable until accepted
- at most four tracker results wait, and an error event carries a code

Unit testbench
~~~~~~~~~~~~~~

``kntb_ingress_tb`` (file list ``dv/unit/ingress/tb.f``) drives port 1 with straddled beats, models the
cell buffer, tracker and register file, and predicts each descriptor, drop and error from its own
translation, firewall and ordering model. It covers two starts per beat, 96-byte writes at byte 32,
short writes back to back, BAR0, BAR2 and BAR4 requests, translation misses, partition, aperture and
firewall rejections at their boundaries, unsupported types, expected and unexpected completions,
ID-based ordering, a segment rewrite through BAR0 followed in the next beat by a request to that
segment, and segment read-back. Backpressure is random on the enqueue, drop and tracker ports. It
prints ``TEST PASSED`` or ``TEST FAILED``.

Cell buffer
-----------

Each port has one cell buffer (``kntb_cellbuf``). It stores the payload of every TLP its
ingress receives in 64-byte cells, keeps one descriptor per TLP in linked-list queues per
destination and class, serves its clients over a registered link, and returns receive credits
to its controller as cells and descriptors free. Its modules are listed below. SECDED coding
uses the generic Hamming encoder and decoder ``kntb_secded_enc`` and ``kntb_secded_dec``, and
the constants and types of the unit are in ``kntb_cellbuf_pkg``.

.. list-table:: Cell buffer modules
   :header-rows: 1

   * - Module
     - Function
   * - ``kntb_cellbuf_alloc``
     - free lists of the four banks and the two pre-allocated pointers
   * - ``kntb_cellbuf_cells``
     - banks, write queue, cell read queues and read arbiter
   * - ``kntb_cellbuf_request_queue``
     - input register and queue of the requests of one client
   * - ``kntb_cellbuf_queues``
     - enqueue stages, descriptor store, linked lists, pops, frees and relinks
   * - ``kntb_cellbuf_desc_free``
     - free list of descriptor indexes
   * - ``kntb_cellbuf_purge``
     - purge walk of a contained port
   * - ``kntb_cellbuf_credit``
     - receive credits, split into ``kntb_cellbuf_credit_account`` (charges),
       ``kntb_cellbuf_credit_room`` (room per class) and ``kntb_cellbuf_credit_grant``
       (decision)

Ports
~~~~~

The ingress, cell write and drop ports are described under the port ingress. The ports below
serve the clients, the split-read pool and containment. Arrays indexed by client have one
entry per port. Client ``c`` of buffer ``q`` is egress ``c`` for ``c != q`` and local unit
``q`` for ``c == q``.

.. list-table:: Client link (every signal leaves a flop and enters a flop)
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``egr_cbuf_pop_valid[c]``, ``egr_cbuf_pop_class[c]``
     - in
     - Pop request for the head of queue ``[c][class]``. Spends one pop slot.
   * - ``cbuf_egr_pop_credit[c]``
     - out
     - One-cycle pulse, one pop slot given back
   * - ``cbuf_egr_desc_valid[c]``, ``cbuf_egr_desc_empty[c]``, ``cbuf_egr_desc_class[c]``,
       ``cbuf_egr_desc_idx[c]``, ``cbuf_egr_desc[c]``
     - out
     - Answer to the oldest pop of client ``c``. With ``empty`` set the queue had no
       descriptor and the other fields are meaningless.
   * - ``cbuf_egr_voq_nonempty[c][class]``
     - out
     - Queue ``[c][class]`` held a descriptor one cycle earlier. A hint only.
   * - ``egr_cbuf_rd_valid[c]``, ``egr_cbuf_rd_ptr[c]``, ``egr_cbuf_rd_tag[c]``,
       ``egr_cbuf_rd_keep[c]``
     - in
     - Cell read. Spends one read slot. Ignored for the own-port client. With ``keep`` set
       the cell stays allocated after the read.
   * - ``cbuf_egr_rd_credit[c]``
     - out
     - One-cycle pulse, one read slot given back
   * - ``cbuf_egr_rd_valid[c]``, ``cbuf_egr_rd_tag[c]``, ``cbuf_egr_rd_data[c]``,
       ``cbuf_egr_rd_uncorrectable[c]``
     - out
     - Answer to the oldest read of client ``c``, corrected
   * - ``egr_cbuf_free_valid[c]``, ``egr_cbuf_free_idx[c]``, ``egr_cbuf_free_answer[c]``,
       ``egr_cbuf_free_cells[c]``
     - in
     - Descriptor free, one per client and cycle, no handshake. With ``answer`` set the
       descriptor is relinked into the local queue instead. With ``cells`` set the buffer
       also frees the payload cells of the descriptor.

.. list-table:: Enqueue, split-read pool and containment
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``ing_cbuf_enq_op``, ``ing_cbuf_enq_link_idx``
     - in
     - Operation of the enqueue port (``kntb_enq_op_e``) and the held descriptor that
       ``ENQ_LINK`` and ``ENQ_FREE`` name
   * - ``cbuf_ing_enq_idx``
     - out
     - Descriptor index taken by the operation accepted in this cycle
   * - ``cbuf_ing_synth_ready``
     - out
     - Registered. A descriptor is kept for one more ``ENQ_SYNTH``.
   * - ``cbuf_egr_split_room``
     - out
     - Registered. Cells free in the split-read pool.
   * - ``egr_cbuf_split_take_valid``, ``egr_cbuf_split_take_cells``
     - in
     - Egress of this port takes cells from the pool. Never more than the room.
   * - ``trk_cbuf_split_return_valid``, ``trk_cbuf_split_return_cells``
     - in
     - Tracker of this port gives back the part of a reservation that held descriptors did
       not use
   * - ``ctn_fenced``
     - in
     - Level. The port is contained by an event.
   * - ``ctn_purge[x]``, ``ctn_purge_fence``
     - in
     - One-cycle pulse that starts the purge of port ``x``, with the fence flag of the event
   * - ``cbuf_ctn_purge_done``
     - out
     - One-cycle pulse when the purge is complete
   * - ``cbuf_egr_purged_posted[d]``
     - out
     - One-cycle pulse for every posted write toward ``d`` that the purge freed

Cells
~~~~~

The 512 cells are held in four single-port banks of 128 words. A cell pointer is
``{bank, row}`` with the bank in the two upper bits. Every 64-bit word of a cell carries a
(72,64) SECDED code, so a bank word is 576 bits, with word ``i`` of the cell in bits
``72i+71:72i`` (data in the low 64 bits, then seven Hamming bits and the overall parity bit).

Each bank has its own free list, a 128-entry FIFO in flops that takes two pushes and two pops
per cycle. After reset the lists are filled with every row in 128 cycles. The allocator keeps
two pre-allocated pointers. Slot 0 always holds the pointer whose bank has the most free cells,
so a cycle with a single write draws down the fullest bank. The two slots are in different
banks whenever two banks have free cells. A slot used by the ingress is refilled in the same
cycle from the fullest bank other than the bank of the slot that was kept. The refill is
computed from registered state for each of the four ways the two slots can be used, and the
write valids of the cycle only select one of them. Banks are ranked by their free-list counts
from six pairwise compares, with the lower bank first on a tie. The compares are made on the
counts of the next cycle and registered, so the refill starts at flops.

Writes are registered, encoded and then written in the following cycle. A write goes straight
to its bank unless the bank is already written in that cycle, in which case it enters the
write queue (eight entries, in flops). Which bank is written from which source is decided one
cycle ahead, from the write queue state that the cycle leaves, the pointers the ingress writes
and the reads expected in the next cycle, so the bank controls and the cancellation of read
grants come from flops. The read expected from a client is the request behind its read queue
head, or the head itself when nothing is behind it, so the plan does not wait for the read
grants of the cycle.

While the write queue holds fewer than two entries, a new write whose bank a read head wants in
the same cycle goes to the write queue instead, and the queue head gives way to such a read
once before it is written. Without this a read loses its bank to a write in every cycle in
which the allocation follows the reads. With one egress reading 64-byte cells as fast as the
ingress writes them, that happened in about one read cycle in six. The queue head is written first in every cycle, ahead
of new writes to the same bank. The queue words are held in two arrays of four entries split
by index parity, because one array of eight 576-bit words is over the 4,096-bit limit for flop
arrays. The head entry is also copied into a register, so the bank write does not wait for
the queue read.

Reads yield to every write. The head of every client's read queue competes for its bank, and
up to three reads are granted per cycle, one per bank that is not written. Among clients that
want the same bank the one nearest a rotating first position wins, and the position advances
every cycle, so every client is first once in four cycles. The winner of each bank is chosen
without looking at the bank writes, and a write only cancels its grant, so the bank address
does not wait for the write decision. A granted read frees its cell, which reaches the free
list of its bank one cycle later and is counted as free from that cycle. A read with
``egr_cbuf_rd_keep`` set returns the same data and leaves the cell allocated. A client reads a
cell with keep when a later read needs the same cell, as when a completion piece starts inside
a cell that the piece before it ends in, and sends the last read of the cell without keep.
Every cell must be read exactly once without keep, and no read may follow it. Data is decoded in
the cycle after the bank read and registered per client, with ``cbuf_egr_rd_uncorrectable``
set when any of the eight words had an uncorrectable error.

Client link
~~~~~~~~~~~

Every client request enters an input register and then a queue of its own, ``CBUF_POP_SLOTS``
(4) pop requests or ``CBUF_RD_SLOTS`` (8) cell reads per client. The client starts with that
many slots after reset, spends one per request and gets one back with every credit pulse. A
slot is given back when its request is granted, so the queue can never overflow. While a pop
queue is empty its input register is its head, and a pop can be granted in the cycle after it
was sent. A read queue keeps its head in a register of its own, so that the bank writes can be
planned around the reads, and a read is granted two cycles after it was sent at the earliest.
The credit pulse is asserted in the cycle after the grant and the answer two cycles after the
grant, so a pop that meets no other is answered three cycles after it was sent and a read four
cycles after. Requests of one client are granted in order, and every
answer has a fixed delay after its grant, so every request is answered exactly once and in
request order. All arbitration is inside the buffer.

A pop of an empty queue is answered with ``cbuf_egr_desc_empty`` set, so a client may pop on
the registered nonempty hint and correctness never depends on it. One pop is granted per
cycle, so every egress can take one descriptor per cycle only while the others are idle, and
the three egress ports share one descriptor per cycle. A read is granted in every cycle in
which its bank is neither written nor won by another client, so every egress can take one
cell per cycle.

Frees are registered on entry. A freed index is back in the free list, and its charges are
released, in the third cycle after the free. A free with ``answer`` set does not
free the descriptor. It marks it answered and queues it for a relink into the local queue,
where its next pop returns it with ``local_kind`` set to ``LOCAL_REJECT_CA``, so that the local
unit answers it with a Completer Abort. Relinks wait in a vector of one bit per descriptor
and are linked one per cycle, ahead of the enqueues. An answered descriptor stays charged to
the destination and class it was queued for until the local unit frees it. Only non-posted
requests without data may be answered this way, because the local queue holds no cells.

A client must free a descriptor only after the read credit of its last cell read has come
back. The cell is then free, and the charges of the descriptor are released after it, which
the credit rules below rely on.

A client that drops a descriptor without reading its cells (an egress dropping a prefetched
head of a contained port) frees it with ``egr_cbuf_free_cells`` set. Every cell of such a
descriptor must still be allocated, so none of them may have been read without keep, and
``answer`` must not be set with it. The free waits in a vector of one bit per descriptor until
the store read port is free, its cell list is then read and handed to the cell release, and
the descriptor is freed as the buffer frees its own. The cells are therefore free some cycles
after the free, one per cycle, and the descriptor charges may be released before the last of
them, which the bank balance limit covers.

Descriptors and queues
~~~~~~~~~~~~~~~~~~~~~~

The 256 descriptors are stored in a one-read one-write RAM of 256 x 256 bits. The 225-bit
``kntb_desc_t`` is stored with a SECDED code of nine bits. Head and tail pointers of the 16
queues ``[destination][class]``, the link after each head, the next links and the nonempty
flags are flops. A pop takes the new head from the stored link after the head, so it reads no
link. That link is read again in the cycle after the pop, and a second pop of the same queue in
that cycle takes the value of this read directly. Every link carries a parity bit. Descriptor
indexes come from a free FIFO that takes one pop and up to five pushes per cycle, one per
client and one from the buffer itself.

The store read port serves, in this order of priority, the purge walk, the cell read of an
``ENQ_FREE``, the cell read of a client free with ``egr_cbuf_free_cells`` and the client pops.
The client pops are granted round robin over the clients with a request, one per cycle. The new head and the last-entry flag of every queue are computed from
registered state, and the popped queue is a one-hot vector, so the grant only selects. The
descriptor is read in the grant cycle, decoded in the next one and registered on the return
bus of its client in the cycle after that. A corrected descriptor error is counted. The parity
of every link is checked when the link is read after a pop. An uncorrectable descriptor error
or a link parity error is fatal: the buffer stops granting credits until the global reset and
reports ``ERR_ECC_UNCORR``.

Drops, client frees with cells and the descriptors that the buffer frees itself hand their
cells to one cell release that frees one cell per cycle. Drops and the lists of the buffer take
turns when both wait, so
``cbuf_ing_drop_ready`` can stay low for up to 15 cycles. A descriptor of the local queue has
returned its payload cells with a cells-only drop, so the buffer never frees cells for it.

Enqueue operations
~~~~~~~~~~~~~~~~~~

The enqueue port takes one operation per cycle, in lookup order. Every operation passes the
same two stages. The first takes a descriptor index where the operation needs one, and the
second waits until every cell write that was in the write queue when the operation entered it
has reached its bank, then writes the store, links the descriptor or reads it for a free.
Operations therefore take effect in the order they were accepted.

.. list-table:: Enqueue operations
   :header-rows: 1

   * - Operation
     - Index
     - Header end
     - Result
     - Charged to
   * - ``ENQ_QUEUE``
     - taken
     - yes
     - stored and linked into ``[dest][class]``
     - its class and destination
   * - ``ENQ_HOLD``
     - taken, given on ``cbuf_ing_enq_idx``
     - yes
     - stored, linked into no queue
     - split-read pool
   * - ``ENQ_LINK``
     - named
     - no
     - the held descriptor is linked at the tail of ``[dest][CLS_CPL]``
     - unchanged
   * - ``ENQ_FREE``
     - named
     - no
     - the held descriptor is freed with its cells
     - released
   * - ``ENQ_SYNTH``
     - taken
     - no
     - stored and linked at the tail of ``[dest][CLS_CPL]``
     - descriptors kept for built completions

A header end releases the arrival charge of the TLP, so the credits of a held completion come
back as if it had been dropped. ``cbuf_ing_enq_idx`` is valid in the accept cycle. Sixteen
descriptors (``SYNTH_DESCS``) are kept for built completions and are not offered as receive
credits. ``cbuf_ing_synth_ready`` is set while fewer than sixteen are in use, counting one
accepted in the same cycle, and ``ENQ_SYNTH`` is accepted only while it is set. A built
completion must carry no data.

The split-read pool (``split_pool`` cells) is set apart from the credit pool. The egress takes
cells from it for a sub-request and must not take more than ``cbuf_egr_split_room``, which
already counts a take of the cycle before. The tracker gives back what held descriptors did
not use once the sub-request is finished. The cells of a held descriptor stay taken until the
descriptor is freed, by ``ENQ_FREE`` or, after ``ENQ_LINK``, by the client that sends it. A
held descriptor counts neither against its class nor against the destination cap. Every held
completion carries at least one cell, so the pool also keeps one descriptor for each of its
cells out of the receive credits. The pool size should therefore stay well below 240.

Purge
~~~~~

A purge pulse of port ``x`` is registered, and in the next cycle every queue listed below is
detached: its head and tail move into registers of the walk and the queue is marked empty. A
descriptor linked into such a queue in that same cycle joins the detached list. From the next
cycle on, a client pop of a detached queue is answered empty, so no descriptor of a contained
port reaches a client after the pulse. No client pop is granted in the detach cycle. The walk
then frees or answers the detached lists, one descriptor at a time, ahead of every client pop.
The containment sequencer must not start a purge before the last one is done. A descriptor
linked into a walked queue after the detach cycle is not purged, so the queues walked must
receive no enqueues during the walk, which the unavailability of ``x`` and the fence of its
ingress ensure.

.. list-table:: Queues walked by the purge of port x
   :header-rows: 1

   * - Buffer
     - Queues freed
     - Queues answered
   * - ``q != x``
     - ``[x][P]``, ``[x][CPL]``
     - ``[x][NP]``, relinked into the local queue as ``LOCAL_REJECT_CA``
   * - ``x``, with fence
     - ``[d][P]`` and ``[d][NP]`` of every ``d != x``, and the local queue
     - none
   * - ``x``, without fence
     - none
     - none

A descriptor is freed like a client free, and its cells go to the cell release. The walk reads
a descriptor only while the release holds no list waiting and no walked descriptor is still
being read, without looking at the cells, so a purge takes two cycles per descriptor without
cells and three per descriptor with cells or one per cell, whichever is more. The link after
the walked descriptor is read in the cycle after the step, from a registered index. A full
buffer is purged in less than 800 cycles. Every posted write freed toward ``d`` is reported on ``cbuf_egr_purged_posted[d]``
one cycle after it is freed. ``cbuf_ctn_purge_done`` pulses once every walked descriptor is
freed or relinked and every cell has been released.

While ``ctn_fenced`` is set the buffer grants no credits. When it falls, the credits that were
outstanding are void, because the controller starts again from zero, so the outstanding
counts are cleared and the credits are granted again from the state the buffer holds.

Receive credits
~~~~~~~~~~~~~~~

The buffer tracks, per class, the header and data credits it has granted that have not yet
been consumed by an arrival, the headers that have arrived and not yet ended, and the cells and
descriptors held by queued descriptors. A class is charged for its cells and descriptor at
arrival. The charge moves to the queued descriptor when it is enqueued, and is released when
the header is dropped or held or its descriptor is freed. The classes of ended headers come
from a FIFO of arrival charges, which is read one cycle before the release. Arrivals and
header ends are registered once before they are counted, both with the same delay, and a
grant is counted from its output register.

The accounting relies on the following rules of the ingress:

* enqueues, holds and header-ending drops come in arrival order;
* a header never ends in its arrival cycle;
* the ingress writes exactly ``ceil(data_credits/4)`` cells for every TLP;
* ``ing_cbuf_cell_wr_valid[1]`` is only asserted together with ``ing_cbuf_cell_wr_valid[0]``.

Outstanding credits of ``h`` headers and ``d`` data credits can bring at most
``min(h + floor(d/4), d, 8h)`` cells, because every TLP with data takes one header, at least
one data credit and at most eight cells. Granting ``a`` more headers adds at most
``min(8a, a + floor(d/4))`` cells to this bound, and ``b`` more data credits add at most ``b``.
Grants are sized from these limits, so the bound never grows past the room that was checked.

Credits of a class are granted only while all of the following hold after the grant:

* the sum over the classes of the larger of their use and their reserve stays within the cell
  pool (512 cells less the split-read pool) and within the descriptor pool (256 descriptors
  less the 16 kept for built completions and one for every cell of the split-read pool);
* headers in flight plus outstanding header credits stay within ``HDR_QUEUE_DEPTH`` (64);
* the cells the outstanding credits can still bring stay within the bank balance limit below;
* no destination that has TLPs of the class queued holds more cells than its cap.

The room of every class is computed by a pipeline of nine registered stages with at most two
add or compare levels each, and a decision can be made in every cycle.

.. list-table:: Room pipeline
   :header-rows: 1

   * - Stage
     - Result
   * - 1
     - both bounds on the cells of outstanding credits, held cells, descriptors in use, headers
       in flight, registered bank free counts, capped classes
   * - 2
     - cells in use per class, free cells of all banks and of the fullest one
   * - 3
     - charges against the reserves, header queue slack, cells owed and outstanding
   * - 4
     - slack of the cell and descriptor pools, the bank balance limit
   * - 5
     - cell and header room per class, data credit limit
   * - 6
     - room within the bank limit, with and without the data credits already held
   * - 7
     - header grant
   * - 8
     - worst-case cells of the header grant and the room it leaves
   * - 9
     - data grant, its cost, the cell and header margins left after the grant

The decision grants one class per cycle, round robin over the classes whose grant fits, at most
12 headers and 64 data credits at a time. A grant reaches the accounting state one cycle after
its decision, so the stages work on state that is ten decisions old. A class that was granted
is not granted again for ten cycles, until its own grant is part of the state the stages see,
so its outstanding limits are never checked on stale counts. The last ten decisions therefore
hold at most one grant of each class. The decision keeps the worst-case cells and the headers
of the last grant of every class while its hold runs, and grants a class only when the sums
over the held grants fit in the margins of its candidate. No add follows the decision. The window is charged against every class, so a grant of one
class can hold back another class for up to ten cycles even when it fits in its own reserve.
Arrivals and frees only lower the use, so stale stages are conservative. A destination over its
cap stops the credits of the class after at most 13 cycles.

.. list-table:: Outstanding credit limits per class
   :header-rows: 1

   * - Class
     - Header credits
     - Data credits
   * - Posted
     - 24
     - 384 (96 cells)
   * - Non-posted
     - 8
     - 16 (4 cells)
   * - Completion
     - 28
     - 384 (96 cells)

The limits let one class receive one 64-byte beat per cycle of 256-byte and 512-byte TLPs
when credits take up to 64 cycles to reach the controller and be used. Completions get the
most headers, because 64-byte completions need one header per cycle and the credit loop takes
more than 24 cycles in the top-level test. The header limits add up to 60, which leaves four
headers of the header queue for TLPs in flight. No credits are
granted before both free lists are built (256 cycles after reset), after a fatal error or while
the port is fenced.

.. list-table:: Defaults for configuration fields left at zero
   :header-rows: 1

   * - Field
     - Value used
   * - ``cell_reserve[class]``
     - 32 cells
   * - ``desc_reserve[class]``
     - 16 descriptors
   * - ``dest_cap[destination]``
     - 256 cells
   * - ``split_pool``
     - 0 cells

Bank balance limit
~~~~~~~~~~~~~~~~~~

Credits are granted against the total of free cells, but a beat can complete two cells that
must go to two banks. If only one bank has free cells, both pre-allocated pointers are in that
bank and one of the two writes of each such beat has to wait in the write queue. The limit
below keeps the queue from overflowing by restricting what the credits can bring, not what the
ingress may send.

Let ``M`` be the free cells (free list and pre-allocated pointers) of the fullest bank and
``R`` those of the other three banks together. The cells that arrived headers still owe plus
the cells that outstanding credits can bring must stay within ``T = M + R`` when ``M <= R``,
and within ``2R + min(M - R, 6)`` otherwise. Cells of the fullest bank beyond what the other
banks can pair with therefore count as usable only up to six.

Apart from a write that gives way to a read, which adds at most two entries to a queue that
held fewer than two, the queue grows by one exactly in a cycle whose two writes are in the same
bank, and that happens only after the other banks have no free cells left. Because slot 0 is always the
fullest bank, the first ``2R`` cells of any sequence of writes pair the fullest bank with
another one and leave the queue alone. After that at most six cells remain credited, which is
at most three same-bank cycles and three queue entries, five with the writes that gave way to
reads. The queue head is written in every cycle but one in which it gave way, so the queue
drains. Eight entries leave three entries of margin for pointers that were allocated before a
free changed which bank is fullest. A checker
property asserts the bound in every cycle. The single free bank case of the unit test
measured a peak of three entries. With the limit replaced by the plain total of free cells,
the same case fills the queue past its eight entries on every seed, and the checker and the
data comparison both fail.

The limit costs throughput only while the buffer is nearly full and unbalanced. It is released
as reads free cells in the other banks.

Error reporting
~~~~~~~~~~~~~~~

``cbuf_regs_err`` carries one event per cycle, ``ERR_ECC_UNCORR`` if any cell read or
descriptor in that cycle had an uncorrectable error and ``ERR_ECC_CORR`` if one was corrected.
The header log field is zero. Saturating 16-bit counters of corrected and uncorrectable errors
(``ecc_corrected_count_q`` and ``ecc_uncorrectable_count_q``) are kept in the unit.

Verification
~~~~~~~~~~~~

The bound checker ``kntb_cellbuf_checker`` samples every handshake at the clock edge and
asserts the properties below.

.. list-table:: Checker properties
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_cell_allocated_once``, ``a_cell_freed_once``
     - No cell is written while held or freed while free.
   * - ``a_read_of_held_cell``
     - Every granted read, with or without keep, names a held cell.
   * - ``a_free_count_consistent``
     - Free cells, held cells and the cells read in the last cycle add up to 512.
   * - ``a_write_on_allocated_pointer``, ``a_pointers_distinct``, ``a_write_slot_order``
     - Writes use valid pre-allocated pointers, which are distinct, slot 0 first.
   * - ``a_write_queue_bound``, ``a_write_plan_consistent``
     - The write queue never exceeds its eight entries, and a write of the queue head is
       planned only while the queue holds an entry.
   * - ``a_no_cell_overgrant``, ``a_pools_within_size``, ``a_no_header_overgrant``
     - The worst case of granted credits fits the free cells, the pools, the descriptors and
       the header limit.
   * - ``a_pop_one_per_cycle``, ``a_one_read_per_bank``
     - At most one pop per cycle, and reads granted in one cycle are in different banks.
   * - ``a_pop_answered_once``, ``a_read_answered_once``
     - No answer comes without an open request.
   * - ``a_pop_answered_in_order``, ``a_read_answered_in_order``
     - Every answer carries the class or tag of the oldest open request of its client.
   * - ``a_pop_answered_in_time``
     - The oldest open pop is answered within 24 cycles in which the store serves pops.
   * - ``a_pop_slots_respected``, ``a_read_slots_respected``
     - A client never has more requests open than its slots.
   * - ``a_pop_queue_bound``, ``a_read_queue_bound``
     - The request queues never hold more than the slots.
   * - ``a_no_own_read``
     - The own-port client sends no cell read and gets no read credit.
   * - ``a_cell_list_kept``
     - The cells of a descriptor freed by the buffer never overwrite a list not yet released.
   * - ``a_purge_after_done``, ``a_purge_one_port``
     - A purge starts only when the last one is done, for one port.
   * - ``a_free_cells_not_answered``
     - No client free has both ``answer`` and ``cells`` set.
   * - ``a_walked_queue_answered_empty``
     - From the pulse until the purge is done, every pop of a walked queue that is granted
       after the detach cycle is answered empty.
   * - ``a_link_names_held``, ``a_hold_takes_free_index``
     - ``ENQ_LINK`` and ``ENQ_FREE`` name a held descriptor, and ``ENQ_HOLD`` never takes one.
   * - ``a_split_take_within_room``, ``a_synth_within_reserve``
     - The egress takes no more than the pool room, and built completions stay within their
       descriptors.

The testbench ``kntb_cellbuf_tb`` drives the buffer with a host and ingress model and four
client models that follow the link rules: slots, credits, pops on the hint and sometimes on an
empty queue, reads of the cells of returned descriptors, and frees after the last cell has
returned. It predicts every descriptor and cell from its own record of what was written and
queued, and accepts an empty answer only while the queue is empty in its model or its oldest
entry was enqueued less than 64 cycles before. It checks in every cycle that the credits it
holds can never bring more cells than are free, more headers than 64 in flight or more than the
free descriptors. It runs random traffic with drops, local descriptors, answered reads and
single and double bit flips injected into the bank macro models, a reset under traffic, a full
pool with reserves, a destination cap, the receive rate, the single free bank case (banks 0 to
2 full of cells for stalled peers, all free cells in bank 3 and its credits free, described
below), held completions and the split-read pool, built completions, purges, and descriptor
errors, first a corrected one and then a fatal one.

The single free bank case needs the pool full and every free cell in one bank. A first peer is
given 408 cells and then reads only its cells in bank 3, which leaves bank 3 empty and the
other banks nearly full. A second peer then receives about 88 cells one beat at a time, which
all land in bank 3 because it is the fullest. The first peer is drained, a third peer fills
the pool, and the second peer is read, so bank 3 alone has free cells (64 or more, against at
most 8 in the other banks) and their credits are released. The host then holds its credits
until the buffer stops granting and sends one-DW writes two per beat. The case fails if the
write queue passes eight entries or any cell is read back wrong.

The held completion case fills the credit pool with posted writes for a stalled peer, takes 56
cells of a 64-cell split-read pool and holds 40 one-cell completions. The completion credits
the host still holds must cover at least 16 cells, which fails when held completions are
charged to their class. Half of them are then linked and half freed, the tracker gives back 16
cells, and after the clients drain the queues the room must be 64 again. With no client
reading, exactly 16 of 32 built completions must be accepted, and the rest after the clients
free them.

The purge case fills every queue with no client reading and purges port 1, then port 0 with
its fence set, then port 0 without fence. The model predicts the descriptors freed, the reads
answered from the local queue and the posted writes reported per destination, and after each
purge the free cells of the banks must equal the cells the model holds. No credit may be
granted while the port is fenced, and every class must get credits within 100 cycles of its
release. A last purge fills queue ``[1][P]`` with at least 40 posted writes, lets client 1 pop
that queue on every free slot, whatever the hint, and purges port 0 with its fence set. The
model removes the queue at the pulse, after the two answers that pops granted before it still
receive, so any descriptor answered later fails the case. With the walk popping the live
queues instead of detached lists, client 1 received 24 descriptors of the walked queue after
the pulse on seed 1, popping on the hint alone.

The keep case runs random traffic in which every cell is read twice with keep and then once
without. Every read is compared with the data written, the reads with keep must be exactly
twice the other reads, and after the drain all 512 cells must be free. With keep ignored by the
buffer, ``a_free_count_consistent`` fails in this case.

The unread free case runs random traffic in which the clients free half of the descriptors
with cells as soon as they are returned, with ``egr_cbuf_free_cells`` set and without reading
them. The model releases the cells at the free. After the drain and 32 more cycles all 512
cells and 256 descriptors must be free. With the cells flag ignored, every cell of the case
leaks and the count check fails.

The descriptor error counts are predicted by the testbench. Every descriptor queued when a bit
of the descriptor store is flipped is marked, and its return counts as corrected after one
flip and as uncorrectable after two. The injection waits until every header has ended and the
last enqueue has reached the store.

The full pool case expects the cells held plus the worst case of the credits held (at least
the reserve for the non-posted and completion classes, and the payload cells still charged to
local descriptors) to reach 512 cells less 16. The cap case expects the capped destination to
hold no more cells than it held, plus the cells owed and the worst case of the posted credits
held, at any cycle up to 13 cycles after it reached the cap.

The receive rate case sends one class at a time with every reader taking cells as soon as it
can. Credits are usable by the host model 64 cycles after the buffer returns them, and a TLP
starts right after the last beat of the one before it, one beat per cycle. After 1,000 cycles
of warm-up the beats received in 4,000 cycles must be at least 95% of the cycles, for
256-byte and 512-byte posted writes and 512-byte completions.

.. list-table:: Unit test results
   :header-rows: 1

   * - Simulator
     - Seeds
     - Result
   * - Poppy
     - 1 to 4
     - passed, receive rate 100% in all three cases, 35 to 37 same-bank write pairs and a
       write queue peak of 3 in the single free bank case, purges of 201 to 239, 389 to 403
       and 17 cycles, and of 115 to 127 cycles with client pops, in which client 1 took 2 to 6
       descriptors before the pulse and none after it, 4,250 to 4,328 reads with keep (twice
       the reads without), 389 to 435 descriptors freed unread and all 512 cells free after
       both cases
   * - Verilator 5.052 with assertions
     - 1
     - passed, receive rate 100% in all three cases, 33 same-bank write pairs and a write
       queue peak of 3, purges of 251, 427, 17 and 118 cycles, client 1 took 5 descriptors
       before the pulse, 4,274 reads with keep, 436 descriptors freed unread, all 512 cells
       free after both cases

Egress scheduler, ordering and posted re-segmentation
-----------------------------------------------------

The egress of port d is split into a scheduler side (kntb_egress and the units below) and a data side
(kntb_egress_xmit). The scheduler side chooses one piece per cycle among four sources, the three peer
buffers and the internal source of port d, and hands it with its final header to the data side, which
reads the cells, transmits the piece and frees the descriptor.

.. table:: Scheduler-side modules

   ============================== ==========================================================
   Module                         Function
   ============================== ==========================================================
   kntb_egress_prefetch           head descriptors of one peer source, six per class
   kntb_egress_prefetch_internal  registered candidate for the internal source
   kntb_order                     retire counters and the stamp window check
   kntb_reseg_piece               current piece of one head, kept ahead of the grant
   kntb_sched                     credits, token buckets and deficit round robin
   kntb_reseg_issue               final header and the one-entry stage toward the data side
   ============================== ==========================================================

Prefetch
~~~~~~~~

For every peer source and class a queue of six descriptors holds the head and those behind it.
A class may request a pop while its held and in-flight descriptors number fewer than six, so a
returned descriptor always finds room and one source and class can send one short TLP per cycle
while descriptors return two cycles after their pop. The pop request is driven from a registered
room flag. The classes of one source take turns on the buffer's single
descriptor pop, and the turn moves only on a grant. The head register is written from the second
entry or the return bus, and its next value is given to the ordering check so that a new head carries
a valid met bit in its first cycle.

The internal source is presented by the local unit with valid and pop. Its class, credit need and cost
are registered one cycle after the TLP appears, and it is not eligible in the cycle after a pop. The
local unit must hold the TLP stable until it is popped.

Ordering
~~~~~~~~

retired[q] counts posted writes of source q whose last piece has been granted. Pieces are transmitted
in grant order, so a grant is enough. A read or completion head with stamp s is met when
s − retired[q] is zero or larger than enq[q] − retired[q], modulo 2^SEQ_W. A completion with
order_free set is always met. Posted writes do not check stamps, because they sit in their own
queue and leave in order.

The met bit is registered. It is computed in parallel for the three possible next heads (the head
kept, the entry behind it, the descriptor on the return bus) from this cycle's retire count, and the
pop only selects the result, so a retirement is seen one cycle late. That can only delay a head,
never release it early. A head that stays in place keeps its met bit once it is set, because after
enough later posted writes its stamp can wrap back into the outstanding window although every write
it waited for has retired. An internal TLP is met when the window check passes for every peer's
stamp.

Scheduling
~~~~~~~~~~

A candidate (source, class) is eligible when it is valid and met, header and data credits of its
class cover its current piece (unless that type is infinite), the tracker can allocate for its
source if it is a read, the source's tokens are not negative, and the issue stage can take a piece.
Every eligibility term is a sign bit of an add computed from registered values, so the grant only
selects.

.. table:: Scheduler state and the values precomputed per candidate

   ===================== ==========================================================================
   State                 Precomputed
   ===================== ==========================================================================
   credits[class]        credits + pending returns − need (header and data)
   deficit[source]       deficit − cost, and deficit + quantum − cost
   tokens[source]        tokens + pending refill − 4 × cost (quarter bytes)
   ===================== ==========================================================================

The cost of a piece is its payload in bytes, or 32 bytes for a TLP without data. The quantum is the
weight times 512 bytes, with weight 0 acting as 1. Each source offers the head of its next class in
round robin order among its eligible classes. The current source keeps the grant while that head fits
its deficit. Otherwise the next eligible source in ring order is granted with a fresh quantum, which
always covers one piece. A source that leaves the turn with nothing eligible loses its deficit.
Offering only the class in turn matters: if any fitting class could be chosen, a 512-byte head could
be skipped forever by smaller heads of its own source.

Credits are debited at the grant of each piece. Returns from the controller and token refills are
registered and enter the counters one cycle later. A token bucket with rate 0 is disabled. Refill
stops while tokens reach the programmed depth, so tokens can exceed the depth by at most two refills.

Re-segmentation of posted writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A posted write longer than the destination's Max Payload Size is sent as pieces at payload offsets
that are multiples of it, so every piece starts on a cell boundary and its cells are a slice of the
descriptor's cell list. Each piece is granted on its own, and other sources may interleave.

.. table:: Byte enables of a piece

   ====================== ===================== ====================
   Piece                  first_be              last_be
   ====================== ===================== ====================
   only piece             original first_be     original last_be
   first of several       original first_be     1111
   middle                 1111                  1111
   last, two DWs or more  1111                  original last_be
   last, one DW           original last_be      0000
   ====================== ===================== ====================

The address, length, byte enables and cells of the next piece are registered ahead of the grant, so
the issue stage only selects. The write is retired and the head popped when its last piece is
granted. Reads and completions are sent whole. Splitting reads to the Max Read Request Size and
re-splitting completions to the requester's Max Payload Size are not yet implemented.

Issue
~~~~~

Requests carry requester ID = bdf of the port. A read carries trk_egr_free_tag ({generation, index},
or the index alone when tag10_enable is clear) and writes its tracker entry in the grant cycle:
source, original requester ID and tag, attributes, traffic class, and lower address and byte count
computed from the read's address, length and byte enables. Completions keep the restored requester ID
and tag and carry completer ID = bdf. The internal source's header is taken as built, with the
completer ID (completions) or requester ID (requests) set to bdf. Nothing is granted while the issue
stage is full and the data side is not ready.

Verification
~~~~~~~~~~~~

The bound checkers (kntb_sched_checker, kntb_order_checker, kntb_egress_prefetch_checker,
kntb_reseg_checker) hold the handshake, queue and invariant assertions, including bounded service
(SERVICE_BOUND cycles, 32,768 by default, which covers the full-size worst case of 4-byte heads at
weight 15) and the window rule.

.. table:: Formal proofs (formal/, abc pdr, unbounded)

   ============== =============================================== ========================
   Proof          Configuration                                   Time
   ============== =============================================== ========================
   order_window   SEQ_W 3, one pair, one read head                about 10 s
   sched_service  weights 1, heads of 256 or 512 bytes            about 75 s
   ============== =============================================== ========================

order_window proves that no read or completion is granted while an earlier posted write of its pair
is not retired, that any stamp is met once nothing is outstanding, and that a stamp whose writes have
retired stays met while fewer than 2^SEQ_W writes follow it. The harness keeps fewer than 2^SEQ_W
writes outstanding, as the descriptor count does in the design.

sched_service runs with infinite credits, no caps and free valid, met, tracker and cost inputs. It
proves that a head eligible for 24 consecutive cycles has been granted, that only eligible heads are
granted, and that a grant is made in every cycle with an eligible head.

The unit testbench (dv/unit/egress) drives behavioral source buffers, a tracker, an internal source
and a controller, and uses the real data side. It checks shares at weights 4:2:1 with 256-byte writes
over 40,000 cycles, then random mixed traffic at Max Payload Size 128 with tight credits, random
backpressure and one capped source. Every header is checked against the testbench's own model,
including the piece split, posted order per pair, credits never exceeded and the tracker entry of
every read.

Limitations
~~~~~~~~~~~

The purge walk of containment, the stall score and the statistics hooks are not yet implemented.
The internal source sends at most one TLP every two cycles. The credit inputs, the infinite flags,
the Max Payload Size and the weights and bucket settings are registered at the egress boundary, and
the issue stage holds two pieces so that the data side's ready reaches the scheduler from a flop.
The tracker allocation is still driven combinationally from the grant.

Egress data side
----------------

The data side of each egress port (``kntb_egress_xmit``) takes the pieces granted by the scheduler, reads their cells from the source buffers, stages them and packs them into transmit beats. Pieces leave in exactly the order they were accepted. The unit contains a piece queue, one cell reader for each peer buffer, a staging buffer of 16 cells and the transmit packer (``kntb_txpack``).

Piece queue and staging
~~~~~~~~~~~~~~~~~~~~~~~

Accepted pieces enter a 16-entry piece queue. Each piece reserves its cells in a running cell sequence, which numbers the staging slots modulo 64. A cell with sequence number *n* is staged in slot *n* mod 16. The reservation pointer advances by the number of cells of each accepted piece, and the release pointer advances as the packer sends the last half of each cell.

``xmit_sched_ready`` depends on registered state only. It is asserted when the piece queue has a free entry, no cell reader job queue is full, and no more than 24 cells are reserved and not yet sent. A piece of up to eight cells can therefore always be taken, and the reservation never exceeds 32 cells.

The staging buffer is held in flops as two arrays of 16 x 256 bits, one for the lower and one for the upper half of every cell. Each array stays within the 4,096-bit limit for flop arrays. Cell returns are written by tag, so returns from different buffers can arrive in any order.

Cell reads
~~~~~~~~~~

Every peer buffer has its own reader with an eight-entry job queue. A piece is handed to the reader of its source when it has cells, or when it is the last piece of a peer descriptor. The reader issues one request per cycle for the head job, in cell order, with the staging slot as tag, and drives the request, pointer and tag from a register. A request is only raised once its staging slot has been released by the packer, so a read never overwrites data that has not been sent. Readers of different buffers work in parallel.

Returned data is written to its slot, and the arrival count of the owning piece is decremented. A return flagged uncorrectable marks the piece for poisoning. A piece is ready for transmission when every cell has arrived.

Descriptor free
~~~~~~~~~~~~~~~

The reader frees the descriptor on ``egr_cbuf_desc_free_valid`` of the source buffer one cycle after the grant of the last cell of a piece with ``last_piece`` set. A last piece without cells is freed when its job reaches the head of the reader queue, which is after the reads of earlier pieces from the same buffer. Internal pieces never free a descriptor.

Transmit packer
~~~~~~~~~~~~~~~

The packer looks at the oldest two pieces of the queue and builds one beat per cycle from two 32-byte halves. A TLP occupies one half for every 32 bytes of payload, and one half when it has no payload. An internal piece carries its inline data in the first eight bytes of its half.

The lower half continues the current TLP, or starts the oldest piece with ``sop[0]`` when all its cells are present. When the TLP in the lower half ends there, the next piece starts in the upper half with ``sop[1]`` if it is ready. Otherwise the upper half stays empty. Every data word outside a TLP's payload is sent as zero, so no stale data of an earlier TLP leaves in a beat, and a header slot without a start is zero. Each queued piece carries the mask of the data words its last half uses. The output registers hold the beat while ``ctl_ntb_tx_ready`` is low.

The header of a piece with an uncorrectable cell is sent with ``poisoned`` set, and ``xmit_regs_err`` reports ``ERR_ECC_UNCORR`` with that header in the cycle the beat is built. Two poisoned TLPs are never started in the same beat, so that every poisoned piece gives exactly one error event. The second one then starts in the lower half of the next beat.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

A piece without cells reaches the transmit registers two cycles after it is accepted. A piece with cells needs two cycles after its last cell has returned. The packer sends one beat per cycle as long as the next piece is ready when the current one ends. For 512-byte pieces read at one cell per cycle, this holds for a cell return latency of up to five cycles (the registered read request takes one of the six the staging allows), because the reads of the piece after next start as soon as the cells of the current piece are sent. The cell buffer returns data two cycles after the grant.

.. list-table:: Measured utilisation (unit testbench, return latency 4 cycles, grants and transmit ready always high)
   :header-rows: 1

   * - Traffic
     - Beats
     - Cycles
     - Utilisation
   * - 128 posted writes of 512 bytes from one source
     - 1,024
     - 1,024
     - 1.000
   * - 128 posted writes of 512 bytes, sources in rotation
     - 1,024
     - 1,024
     - 1.000
   * - 128 posted writes of 512 bytes from one source, return latency 6 cycles
     - 1,024
     - 1,087
     - 0.942

Limits
~~~~~~

Every piece starts at byte 0 of its first cell. Completion pieces that start inside a cell are not shifted.

A piece holds at most 512 bytes of payload. Longer lengths are flagged by the checker.

Checker
~~~~~~~

``kntb_egress_xmit_checker`` is bound to every instance. It checks the handshake stability of the piece input and the transmit output, that reservations and the piece queue stay within their limits, that every read targets a released staging slot and every return an outstanding one, that each source gets exactly the reads and descriptor frees of its pieces, that headers leave in acceptance order, and the start rules of the beat format with the payload length of every TLP.

Non-posted tracker
------------------

Each egress port has one tracker (``kntb_tracker``) that holds the reads sent out of that port
and matches the completions its ingress receives for them. The tracker has 256 entries. The
static fields of an entry (``kntb_trk_entry_t``) are written once, at allocation, into a
256 x 54 one-read one-write register file. The dynamic state of every entry is held in flops,
so a completion lookup reads it without a RAM access and without a search.

Entry state
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Use
   * - ``state``
     - 2
     - free, active, or quarantine (reserved for timeouts and containment)
   * - ``generation``
     - 2
     - generation of the tag the entry was issued with (01, 10 or 11)
   * - ``source``
     - 2
     - peer port charged for the entry
   * - ``remaining``
     - 13
     - bytes still expected
   * - ``age``
     - 2
     - timeout age, advanced by the shared tick (not yet used)
   * - ``has_successor``, ``successor``
     - 1 + 8
     - next sub-request of a split read (not yet used)

The static fields are the source, the original requester ID and tag, the lower address and byte
count of the original request, its attributes and traffic class. Only the source, requester ID
and tag are read today. The lower address and byte count are kept for split reads, whose
completions are renumbered relative to the original request.

Allocation
~~~~~~~~~~

Free entries wait in a free FIFO of 256 tags held in flops. Each FIFO word carries the entry
index and the generation that the entry will be issued with, so ``trk_egr_free_tag`` is the FIFO
head as it stands. After reset the FIFO holds every index with generation 01.

The egress allocates by raising ``egr_trk_alloc_valid`` with the static fields. The head entry
becomes active with ``remaining`` set to the byte count of the request, and its static fields
are written to the RAM in the same cycle.

Each peer source owns 32 entries. The other 160 are shared. The tracker counts the entries held
by each source and the shared entries in use (the sum over sources of the count above 32).
``trk_egr_avail[s]`` is registered and is high when source ``s`` is a peer and it holds fewer
than 32 entries or fewer than 160 shared entries are in use. It is computed from the counts
after the allocation and release of the previous cycle, so an allocation made while it is high
always finds a free entry. ``trk_egr_avail`` is low during reset and in the first cycle after it.
The own port never allocates.

Completion lookup
~~~~~~~~~~~~~~~~~

The ingress presents every received completion header on ``ing_trk_lookup_valid``. The tracker
accepts one lookup per cycle (``trk_ing_lookup_ready`` is high from the second cycle after reset)
and returns one result per lookup, in order, two cycles after acceptance, with no ready.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - accept, read the static fields at the tag's index
   * - 1
     - read the entry state, match, update ``remaining`` or release the entry
   * - 2
     - ``trk_ing_result_valid`` and ``trk_regs_err``

The entry state is written at the end of cycle 1, and the next lookup reads it in its own
cycle 1, so completions of one tag can arrive back to back.

A completion is matched when all of the following hold:

- the tag's index bits select an entry, and that entry is active;
- the tag's generation bits are 00 or equal the entry's generation (a host with 10-bit tags
  disabled returns the 8-bit index, which is matched by index alone);
- the completion is a CplD, or a Cpl with a status other than SC;
- its byte count equals the entry's ``remaining``;
- the entry was not allocated in the cycle the lookup was accepted, because the static fields
  are then undefined.

A matched completion delivers min(byte count, length x 4 - lower address[1:0]) bytes, where a
length of 0 stands for 1,024 DW. It is the last for its entry (``last`` = 1) when it delivers the
whole byte count or its status is not SC. The entry is then released, its generation advances
(01, 10, 11, 01) and it is written to the tail of the free FIFO. A generation of 00 is never
issued. Poisoned completions are matched and counted like any other.

.. list-table::
   :header-rows: 1

   * - Result field
     - Hit
     - Miss
   * - ``hit``
     - 1
     - 0
   * - ``source``, ``requester_id``, ``tag``
     - from the entry
     - 0
   * - ``byte_count``, ``lower_addr``
     - as received
     - as received
   * - ``last``
     - entry released
     - 0

A miss also raises ``trk_regs_err`` in the same cycle with ``ERR_UNEXPECTED`` and the received
header. Because reads are not split yet, the byte count and lower address of a completion are
already relative to the original request and are passed on unchanged.

Later work
~~~~~~~~~~

Timeouts will use one tick shared by all entries, with a period of a quarter of the programmed
timeout, and advance ``age`` of every active entry on the tick. An entry whose age reaches four
times out. The walk that answers timed-out entries takes the RAM read port for one cycle per
entry, and ``trk_ing_lookup_ready`` falls in those cycles so the ingress header queue absorbs
the delay.

A split read will link its sub-requests through ``successor``. A completion for a sub-request
that is not the oldest of its chain is parked on its entry and released into the queue when the
earlier sub-requests finish.

Entries released by a timeout or by containment of their requester move to the quarantine state
instead of the free FIFO. They are charged to no source, and return to the free FIFO once their
expected bytes have arrived or one more timeout period has passed.

Verification
~~~~~~~~~~~~

The checker ``kntb_tracker_checker`` is bound to every tracker. It checks that an allocation is
made only while ``trk_egr_avail`` allows it and takes a free entry, that every entry is either
in the free FIFO exactly once or held, that the source and shared counts match the held
entries, that ``trk_egr_avail`` follows the reservation rule, that no generation 00 is held or
issued, and that each lookup gets its result two cycles later.

The formal proof (SymbiYosys, ``formal/tracker.sby``) runs the tracker with 4 entries and one
reserved per peer, so one entry is shared, and proves the same properties, written as immediate
assertions, for any sequence of allocations within ``trk_egr_avail`` and any completion headers.
The proof is unbounded (k-induction with a depth of 3). The static-field RAM does not affect
these properties.

The unit testbench ``kntb_tracker_tb`` runs 20,000 cycles of random allocations from the three
peers with interleaved completions split on 64- and 128-byte boundaries, back-to-back pieces of
one tag, error completions, 8-bit tags, and unexpected completions (free index, wrong
generation, wrong byte count, SC without data). It then exhausts the shared pool from one
source, checks that the other sources still get their reserved entries, and drains the tracker.
Expected results and ``trk_egr_avail`` come from a model in the testbench.

Local unit
----------

Each port has a local unit (``kntb_local``) that serves the local queue of its own cell buffer.
The queue holds BAR0 accesses and rejected non-posted requests of the own host, in arrival order.
The unit pops the queue in order, sends BAR0 accesses to the register file and builds the
completions that the egress of the same port sends as internal TLPs.

Flow
~~~~

The unit pops the local queue (class ``LOCAL_QUEUE_CLASS``) while it is not empty and fewer than
eight descriptors are in flight. A descriptor is in flight from its grant until its free has
left the unit. Every queue inside the unit has eight entries, so none can overflow, including the
queue of register responses, which has no ready.

.. list-table::
   :header-rows: 1

   * - Queue
     - Holds
   * - request
     - returned descriptors, decoded into a BAR0 access and the completion fields
   * - pending
     - BAR0 reads and rejects awaiting their completion, in order
   * - response
     - register read responses, in order
   * - internal
     - built internal TLPs with their descriptor index
   * - free
     - descriptor indices to free, one queue for answered requests and one for writes

A BAR0 descriptor becomes a ``kntb_bar0_req_t``: write for a MWr, offset from address bits 15:2,
two DWs for a length of 2, the byte enables, and data from the low 64 bits of the cell list. A
write is done when the register file accepts it. A read waits in the pending queue for its
response. A reject needs no register access and enters the pending queue directly.

The head of the pending queue is built into an internal TLP when it is a reject, or when it is a
read and its response has arrived. The completion carries the requester ID, tag, attributes and
traffic class of the request and ``ctl_local_port_cfg.bdf`` as completer ID.

.. list-table::
   :header-rows: 1

   * - Request
     - Completion
     - Status
     - Length
   * - BAR0 read, response without error
     - CplD with the response data
     - SC
     - as requested
   * - BAR0 read, response with error
     - Cpl
     - CA
     - 0
   * - ``LOCAL_REJECT_UR``
     - Cpl
     - UR
     - 0
   * - ``LOCAL_REJECT_CA``
     - Cpl
     - CA
     - 0

For a memory read (MRd or MRdLk), the byte count and lower address are those of a completion
carrying the whole request, as the PCIe base specification gives them from the address, length
and byte enables. For any other request they are 4 and 0.

Every internal TLP is stamped, in the cycle it is built, with ``ing_local_posted_enq_seq`` of
every port. MSI-X writes will be a second writer of the internal queue at that point, stamped the
same way and counted in the same in-flight limit.

A BAR0 write descriptor is freed after the register file accepts the write, and a read or reject
descriptor after the egress pops its internal TLP. Both go through the free queues, so a free
appears on ``local_cbuf_desc_free_valid`` one or more cycles after the event. Answered requests
are freed ahead of writes when both are waiting.

Verification
~~~~~~~~~~~~

The checker ``kntb_local_checker`` checks the in-flight limit, that descriptor returns and
register responses were requested, that requests and internal TLPs stay stable until taken, and
that the egress pops only a valid TLP. ``kntb_local_fifo_checker`` checks every internal queue
for overflow and underflow.

The unit testbench ``kntb_local_tb`` sends 4,000 random descriptors (BAR0 writes and reads of one
or two DWs, rejects of memory, I/O, configuration and locked reads) through models of the cell
buffer, register file and egress with random grants, latencies and backpressure. It checks every
register access, every internal TLP and its stamp, and that each descriptor is freed exactly once
and only after it is done.

Register file and partition manager
-----------------------------------

The register file (``kntb_regs``) holds every programmed value of the bridge and serves two kinds of requesters:
the management processor through AXI4-Lite and each host through the BAR0 queue of its own port. The register map
is given in the register manual. Every scalar value leaves the unit as ``regs_cfg`` straight from its flops, and the
firewall tables as ``regs_ing_fw_table``. BAR4 segment entries are the exception, because they live in the
translation RAM of each ingress and are written and read back through ``regs_ing_seg_wr`` and
``regs_ing_seg_rd_*``.

.. list-table:: Sub-modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``kntb_regs``
     - Arbiter, access engine, register flops, staging registers, segment write and read back, lookup commit
   * - ``kntb_regs_axil``
     - AXI4-Lite slave with one write and one read in flight
   * - ``kntb_regs_read``
     - Read multiplexer of the second stage
   * - ``kntb_regs_err``
     - First-error capture, error counters, interrupt status and ``ntb_mgmt_irq``
   * - ``kntb_regs_pkg``
     - Register kinds, address decode and field helpers
   * - ``kntb_regs_checker``
     - Bound assertions on the AXI4-Lite handshakes, BAR0 responses, commits and segment reads

Access engine
~~~~~~~~~~~~~

Five requesters (hosts 0 to 3 and management) are arbitrated round robin. A grant loads the access register, which
holds one access of one or two DWs. ``regs_local_req_ready`` is the grant itself and depends on
``local_regs_req_valid`` of the same cycle. A new access is granted in the cycle the previous one finishes, so
single-DW accesses run back to back at one per cycle. A two-DW access takes two cycles, one per DW.

The engine has two stages. In the execute stage the DW offset is decoded into a register kind, a port and an
index, and a write updates its flops at the end of the cycle. The decoded selection of a read is registered, and
in the second stage ``kntb_regs_read`` selects the data from the current flops. A read in the second stage
therefore sees every write of earlier accesses and none of later ones. Read responses to host p leave on
``regs_local_rsp`` two cycles after the last DW executed, in execution order. The AXI4-Lite response is
registered one cycle later again.

Management uses one AXI4-Lite front end that holds an address and data pair for writes and an address for reads.
When both a write and a read wait, they alternate. The ready signals are held low in reset and in the first cycle
after it. ``awprot`` and ``arprot`` are ignored.

Commit of lookup state
~~~~~~~~~~~~~~~~~~~~~~

A write to a segment high word builds the 64-bit ``kntb_segment_t`` from the staging register of its requester and
registers it on ``regs_ing_seg_wr`` of the view port. Writes to BAR2 bases, window enables, sizes, the firewall
enable and firewall entries update flops. In both cases the new value is visible in the cycle after the execute
stage. When the access is a host write into the lookup page, ``regs_ing_lookup_commit`` of that host pulses in
that same cycle. A two-DW access pulses once, after its second DW. The pulse is also given for a write that the
lock bit discarded and for a write to an unmapped offset of the lookup page, because the ingress holds its lookup
stage for every such write. A management write gets its AXI4-Lite response at least one cycle after the commit.

Segment reads are sent to the ingress as a one-cycle request. The engine holds the access until
``ing_regs_seg_rd_valid`` arrives and proceeds in the following cycle. A segment read takes about four cycles
plus the latency of the ingress. The ingress must return the new value for a read requested in any cycle after the
cycle of the write.

Errors
~~~~~~

Each port has five error sources: ingress, cell buffer, egress, tracker and the register file itself, which
reports ``ERR_BAR0_ACCESS`` for unmapped and locked host accesses. Every source may report once per cycle. Counters
add the number of reports of their code in that cycle and saturate. The first-error capture takes the lowest
source of the first cycle with a report. ``ntb_mgmt_irq`` is registered from the enabled status bits, so it rises
one cycle after the status bit.

The register file never sets ``regs_local_rsp.error``. A host cannot cause an error completion through BAR0.

Timing
~~~~~~

The longest paths are the offset decode into the write enables of the firewall table (128 entries of 32 bits) and
the second-stage read multiplexer, which is about eight levels of 4:1 selection. No path holds an adder wider
than the 17-bit saturating error counter.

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
