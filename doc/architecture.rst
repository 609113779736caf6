Kaveh-NTB architecture
======================

The bridge has four identical port slices and a register file shared by all of them. A slice holds the ingress,
the cell buffer, the egress with its re-segmentation and transmit stages, the non-posted tracker, the local unit and
the MSI-X queue of one port. Every TLP that a host sends is classified, translated and checked by its own ingress,
stored once in its own cell buffer, and later read out by the egress of its destination. The egress of port ``d``
reads the cell buffers of the three other ports and the internal source of its own port. Tracker ``d`` holds the
reads sent out of egress ``d`` and is looked up by ingress ``d`` when host ``d`` answers them.

.. code-block:: text

          host p                                             host d
            |                                                  ^
     rx beats, credits                                   tx beats, credits
            v                                                  |
   +-----------------+   descriptors   +-------------+   +-------------+
   | ingress p       |---------------->| cell buffer |-->| egress d    |<-- internal source d
   | lookup: xlate,  |   cells         | p           |   | prefetch,   |    (local unit d,
   | firewall, trk p |---------------->|             |   | order, sched|     MSI-X queue d)
   +-----------------+                 +-------------+   | xmit        |--> tracker d
            |  BAR0 and rejects (local queue)             +-------------+
            v
   local unit p <--> register file (AXI4-Lite, four BAR0 queues)

All logic runs on ``clk``. ``rst_n`` passes through the reset synchronizer (``kntb_reset_sync``), and its
synchronized copy resets every unit. Link down, hot reset and function-level reset are functional events handled by
containment, never hardware resets. Every type that crosses a unit boundary is defined in ``kntb_pkg``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Instances
   * - Port ingress, address translation, requester-ID firewall
     - ``kntb_ingress`` with ``kntb_ingress_rx``, ``kntb_ingress_hdrq``, ``kntb_ingress_lookup``,
       ``kntb_ingress_order``, ``kntb_xlate``, ``kntb_firewall``
     - 4
   * - Cell buffer and receive credits
     - ``kntb_cellbuf`` with ``kntb_cellbuf_alloc``, ``kntb_cellbuf_cells``, ``kntb_cellbuf_request_queue``,
       ``kntb_cellbuf_queues``, ``kntb_cellbuf_pending``, ``kntb_cellbuf_return``, ``kntb_cellbuf_desc_free``,
       ``kntb_cellbuf_purge``, ``kntb_cellbuf_credit`` (``_account``, ``_room``, ``_grant``), ``kntb_secded_enc``,
       ``kntb_secded_dec``
     - 4
   * - Egress scheduler, ordering engine, re-segmentation
     - ``kntb_egress`` with ``kntb_egress_prefetch``, ``kntb_egress_prefetch_internal``, ``kntb_order``,
       ``kntb_reseg_piece`` (completions in ``kntb_reseg_cpl`` with the tail store ``kntb_reseg_tail``),
       ``kntb_sched``, ``kntb_sched_stall``, ``kntb_reseg_issue``, ``kntb_egress_purge``,
       ``kntb_egress_mark``, ``kntb_egress_stop``
     - 4
   * - Egress data side and transmit packer
     - ``kntb_egress_xmit`` with ``kntb_egress_xmit_reader`` and ``kntb_txpack``
     - 4
   * - Non-posted tracker and completion mapper
     - ``kntb_tracker`` with ``kntb_tracker_alloc``, ``kntb_tracker_lookup``, ``kntb_tracker_park``,
       ``kntb_tracker_engine``
     - 4
   * - Local unit (BAR0 queue, internal completions)
     - ``kntb_local``
     - 4
   * - MSI-X write queue
     - ``kntb_msix``
     - 4
   * - Containment and reset
     - ``kntb_contain`` with ``kntb_contain_seq``
     - 1
   * - Register file and partition manager, doorbells, scratchpads, messages and MSI-X tables
     - ``kntb_regs`` with the modules listed under "Register file and partition manager"
     - 1
   * - Statistics
     - ``kntb_stats``
     - 1

Unit boundaries
---------------

The four slices are placed apart. Every signal between two slices, or between a slice and a shared unit, leaves a
flop on one side and enters a flop on the other, and no request is granted in the same cycle across such a
boundary. A client that reads a buffer in another slice does so with registered requests, a fixed return latency
and slots that it counts itself.

Every header that reaches an ingress ends in exactly one enqueue into its cell buffer or exactly one header-ending
drop. A drop frees the TLP's cells. The cell buffer counts the headers in flight (credited or arrived, not yet
enqueued or dropped) and never lets them exceed the header queue depth of 64.

Cells are allocated before they arrive. The buffer offers two pointers per cycle, and a descriptor is linked into
its queue only after all its cells are in the banks.

The egress hands the data side one piece per grant. A piece is one TLP as it will be sent, with its final header
and its cell list, or with inline data for an internal TLP. The data side transmits pieces in exactly the order it
received them, so the ordering engine may count a posted write as retired when its last piece is granted.

The tracker offers a registered availability flag per source that already accounts for the previous cycle's
allocation, and the tag of its next free entry. Completion lookups are pipelined and answered in order.

Ordering
--------

Each ingress keeps a posted sequence counter of ``SEQ_W`` (10) bits per destination. A posted write takes the next
value as its stamp. A read or completion takes the counter's current value, which is the sequence of the last
posted write it must not pass. The egress of ``d`` counts, per source ``q``, the posted writes retired. A stamp
``s`` is unmet only while ``0 < (s - retired) <= (enqueued - retired)`` modulo 2^10, so a stamp older than every
outstanding posted write is met however long it waited. A completion with Relaxed Ordering set is marked
order-free and never waits.

With ID-based ordering the stamp is the sequence of the last posted write toward that destination from the same
requester ID (the completer ID for a completion). It comes from a table of ``IDO_TABLE_ENTRIES`` (4) IDs per
destination. An ID not in the table takes the table's floor, which is raised to the counter value whenever an
entry is evicted, so a miss is never unsafe.

An internal TLP (register-read, UR and CA completions of the local unit, MSI-X writes) carries one stamp per peer,
taken from the enqueue counts of every peer toward its port when it was built, and waits until each is met. This
places an MSI-X write behind every posted write that preceded the register write that raised it.

The rules for purges, split reads, the internal source and the counter width were model checked before the RTL
was written. They are given, with the cases that the models found, in "Ordering and containment rules". The
outcomes at the ports are those of the interface specification, section Ordering.

Port ingress
------------

The ingress of a port (``kntb_ingress``) takes every receive beat of its controller, writes the payload into its own
cell buffer and decides for each TLP where its descriptor goes. It is split into a receive stage, a header queue
and a lookup pipeline that holds the translation, the firewall and the ordering stamps.

Receive stage
~~~~~~~~~~~~~

The receive side has no ready signal, so the stage accepts a beat in every cycle. The beat is registered once and
then split into the TLPs it carries. A TLP that starts at byte 0 fills its cells beat by beat. A TLP that starts at
byte 32 has its payload shifted down by 32 bytes, with the upper half of each beat held and joined to the lower half
of the next one. One beat completes at most two cells, which are written in payload order on
``ing_cbuf_cell_wr_valid`` slot 0 first, taking ``cbuf_ing_cell_alloc_ptr[0]`` and then ``[1]``. The pointers are
recorded in the cell list of the TLP.

The arrival of each header is reported on ``ing_cbuf_arrival_*`` in the cycle of its sop beat, with the data credits
of ``data_credits()`` for a TLP with data. A TLP is pushed into the header queue in the cycle its last cell is
written, or in the cycle after its sop beat was registered when it carries no data. Up to two TLPs are pushed per
cycle, in arrival order. A TLP whose payload is larger than 512 bytes is malformed. Only its first eight cells are
written, its later beats are absorbed, and it is dropped with ``ERR_MALFORMED`` and no completion.

While ``ctn_ing_fenced`` is high every beat is ignored. A TLP that was partly received when the fence rose is pushed
once, with the cells it has and its ``discard`` flag set, so that the lookup frees them. After the fence falls the
stage has no open TLP, so the rest of a TLP that began during the fence is ignored.

Header queue
~~~~~~~~~~~~

The header queue holds ``HDR_QUEUE_DEPTH`` (64) entries in two one-read one-write RAMs of 32 entries, one for even
and one for odd entries, so two pushes in one cycle land in different RAMs. An entry holds the header, BAR-hit flags,
cell list, cell count, the first 64 payload bits and the malformed flag. The cell buffer keeps at most 64 headers in
flight, so the queue cannot overflow. The head is read again in every cycle it waits.

Lookup pipeline
~~~~~~~~~~~~~~~

The lookup takes one header per cycle through four stages and an output register.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Header queue RAM output. Classification by type and BAR hit (BAR0, BAR2, BAR4 in that order), firewall
       compare of all 32 entries, 4 KB crossing of the request, segment index and segment RAM read, tracker lookup
       of a completion
   * - 2
     - Segment RAM output. Translated address, peer and translation check, partition check
   * - 3
     - Destination aperture compare, in an upper and a lower half of the page number
   * - 4
     - Aperture result, outcome, descriptor, ordering stamp, tracker result of a completion
   * - 5
     - Enqueue and drop requests to the cell buffer, error event

Translation ORs the base, with the bits below the window cleared, into the offset. A request whose last byte lies in
another slot or segment is found without an adder, because windows are 4 KB or larger and a request spans at most
two 4 KB pages. Every stage advances when the stage after it is empty or advancing. Stage 4 waits for the cell buffer
to accept both its requests and, for a completion, for its tracker result, so back-to-back headers leave at one per
cycle while the buffer is ready.

The tracker results arrive in one ordered stream with the tracker's own operations. An operation at the head of the
stream takes the output register in place of stage 4 and becomes an ``ENQ_LINK``, ``ENQ_FREE`` or ``ENQ_SYNTH``
toward queue [source][CPL]. A tracker error completion is stamped like a completion toward its requester and waits
for ``cbuf_ing_synth_ready``. A completion with a hold result becomes an ``ENQ_HOLD``, and the descriptor index that
the buffer returns goes back to the tracker with the entry. The descriptor of a matched or built completion carries
the tracker entry of the result in ``trk_entry`` (which indexes the tail store of the egress) and the entry of the
first sub-request of its read in ``trk_first`` (which names the read in the egress marks).

Every descriptor also carries the epoch of the ingress in ``contain_epoch``. The epoch is one flop that toggles when
``ctn_lookup_fenced`` falls, that is at every release of the port from a fence, and it leaves the ingress as
``ing_egr_contain_epoch`` toward the egress of every port.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Last beat of a TLP to its cell writes
     - 2 cycles
   * - Last beat of a TLP to ``ing_cbuf_enq_valid`` or ``ing_cbuf_drop_valid``, no stall
     - 8 cycles
   * - Tracker results waiting
     - 8 at most (4 lookup results and 4 tracker operations)
   * - Cell writes per cycle
     - 2 at most
   * - Error events per cycle
     - 1 at most, from stage 4, with the received header

Outcomes
~~~~~~~~

The outcome of each TLP follows the interface specification, section Outcome of every received TLP. Every header
ends in exactly one enqueue or one drop with ``ing_cbuf_drop_cells_only`` low. Three kinds of TLP also free their
cells with a separate drop with ``ing_cbuf_drop_cells_only`` high, in the same or a later cycle than their enqueue:

* a BAR0 write, whose one or two payload DWs travel in the low 64 bits of ``desc.cells``;
* a rejected non-posted request with data (an I/O or configuration write), whose local descriptor has no cells;
* a completion whose tracker result has ``malformed`` set, which is queued or held as the tracker says but as a Cpl
  with status CA, length 0 and no cells, and reported with ``ERR_MALFORMED``.

The next header reaches the output register only after both requests of the previous one were accepted.

Containment changes the outcome in stage 4, from ``ctn_ing_unavail``, ``ctn_ing_blocked`` and ``ctn_ing_fenced``
registered at the ingress input. The rules are applied in this order.

1. A header with the discard flag, and while fenced every header other than a completion, is dropped with its cells
   and no error event. A header with the discard flag takes the malformed route in stage 1, so a completion cut by
   the fence is never looked up. A completion received whole before the fence is looked up and queued as usual. One
   whose entry the purge has already released is dropped without an error event.
2. While blocked, a non-posted request of the port's own host is dropped with its cells and no error event.
3. A TLP that would be queued toward an unavailable peer gets ``ERR_UNAVAILABLE``. A non-posted request goes to the
   local queue as ``LOCAL_REJECT_CA`` with its original address. A posted write or completion is dropped with its
   cells, and neither posted counter counts a dropped write.
4. A tracker error completion toward an unavailable requester is dropped at the head of the result stream and its
   operation credit returned, because queued it would hold a built-completion descriptor until the requester's own
   purge.
5. A held completion that the tracker links toward an unavailable requester is sent to the buffer as ``ENQ_FREE``,
   because the buffer may already have detached the queue.

``ing_regs_drops`` reports, one cycle after the fact, the TLPs dropped by the fence in each cycle (starts ignored at
the receive side plus the header dropped by stage 4, at most three) and the request dropped because the host is
blocked. Its ``bar0`` bit is set when the header that stage 4 dropped for the fence is a BAR0 access, which the
register file counts in ``BAR0_DROPS``. A TLP that starts after the fence, or one cut short by it, is counted in
``FENCE_DROPS`` only.

Ordering stamps
~~~~~~~~~~~~~~~

Stage 4 keeps a posted counter per destination, advanced when a posted write toward it leaves stage 4. A posted write
is stamped with the counter after the increment, and a non-posted request or completion with the counter of its
destination. ``ing_egr_posted_enq_seq`` is a second counter per destination that advances when the cell buffer accepts the
posted write, so it never runs ahead of the queue. The egress, local unit and MSI-X queue of the destination take
their enqueue counts from it. A completion with
Relaxed Ordering set has ``order_free`` set. The ID-based table keys a non-posted request by its requester ID and a
completion by its completer ID. Every posted write updates its ID's entry or replaces one in round-robin order, and a
replaced entry raises the floor to the counter value before the write.

Lookup state changes
~~~~~~~~~~~~~~~~~~~~

A TLP is looked up once. It takes the segment entry, window and firewall state of the cycle it leaves stage 1 or
stage 2, and keeps its translation however long it waits afterwards.

A BAR0 write of one or two DWs into page ``BAR0_LOOKUP_PAGE`` is counted when it leaves stage 1. While the count is
not zero no header leaves stage 1, and each pulse of ``regs_ing_lookup_commit`` lowers it by one, so the host's next
TLP sees the new entry. The register file must pulse the commit once for every such write it receives, also for a
write that a lock bit ignores, or the port stays held. While the port is fenced the count is held at zero, because a
counted write may be dropped by the fence or freed by the purge and would never commit, and a later commit is
ignored. A segment write on ``regs_ing_seg_wr`` to the entry being read in the same cycle is forwarded to the read.

Segment read-back
~~~~~~~~~~~~~~~~~

A pulse of ``regs_ing_seg_rd_req`` with an index starts one read-back, answered by a one-cycle pulse of
``ing_regs_seg_rd_valid`` with the entry. The register file starts no other read-back before the answer. The read
uses a cycle in which the lookup does not read the segment RAM. After 8 cycles of waiting, stage 1 is held for one
cycle to give it the port, unless stage 2 holds a BAR4 request that is reading its entry again.

Cell buffer
-----------

Each port has one cell buffer (``kntb_cellbuf``). It stores the payload of every TLP its ingress receives in 64-byte
cells, keeps one descriptor per TLP in linked-list queues per destination and class, serves its clients over a
registered link, and returns receive credits to its controller as cells and descriptors free. Client ``c`` of buffer
``q`` is egress ``c`` for ``c != q`` and local unit ``q`` for ``c == q``. The constants and types of the unit are in
``kntb_cellbuf_pkg``.

Cells
~~~~~

The 512 cells are held in four single-port banks of 128 words. A cell pointer is ``{bank, row}`` with the bank in
the two upper bits. Every 64-bit word of a cell carries a (72,64) SECDED code, so a bank word is 576 bits, with word
``i`` of the cell in bits ``72i+71:72i`` (data in the low 64 bits, then seven Hamming bits and the overall parity
bit).

Each bank has its own free list, a 128-entry FIFO in flops that takes two pushes and two pops per cycle and is
filled with every row in 128 cycles after reset. The allocator keeps two pre-allocated pointers. Slot 0 always holds
the pointer whose bank has the most free cells, and the two slots are in different banks whenever two banks have
free cells. A slot used by the ingress is refilled in the same cycle from the fullest bank other than the bank of
the slot that was kept. The refill is computed from registered state for each of the four ways the two slots can be
used, and the write valids only select one of them. Banks are ranked from six pairwise compares of their free
counts, lower bank first on a tie, made on the counts of the next cycle and registered.

Writes are registered, encoded and written in the following cycle. A write goes straight to its bank unless the bank
is already written in that cycle, in which case it enters the write queue (eight entries in flops, as two arrays of
four split by index parity to stay within the 4,096-bit flop limit, with the head copied into a register). Which
bank is written from which source is planned one cycle ahead, from the write queue state, the pointers the ingress
writes and the reads expected in the next cycle (the request behind each read queue head, or the head itself when
nothing is behind it). The queue head is written first in every cycle, ahead of new writes to the same bank. While
the write queue holds fewer than two entries, a new write whose bank a read head wants goes to the queue instead,
and the queue head gives way to such a read once before it is written, so a read does not lose its bank in every
cycle in which the allocation follows the reads.

Reads yield to every write. The head of every client's read queue competes for its bank, and up to three reads are
granted per cycle, one per bank that is not written. Among clients that want the same bank the one nearest a
rotating first position wins, and the position advances every cycle. A write only cancels a read grant, so the bank
address does not wait for the write decision. A granted read frees its cell, which reaches the free list one cycle
later. A read with ``egr_cbuf_rd_keep`` set returns the same data and leaves the cell allocated. Every cell must be
read exactly once without keep, and no read may follow that one. Data is decoded in the cycle after the bank read
and registered per client, with ``cbuf_egr_rd_uncorrectable`` set when any of the eight words was uncorrectable.

An injection request (``regs_cbuf_ecc_inject``) arms a register in the write stage. The first cell that the ingress
writes on slot 0 while it is armed takes the hit, its word inverted at the named bits after the encoder, and
``cbuf_regs_ecc_inject_done`` pulses from a flop in the cycle after that write.

Client link
~~~~~~~~~~~

.. list-table:: Client link of buffer q (every signal leaves a flop and enters a flop)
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
   * - ``cbuf_egr_desc_valid[c]``, ``_empty``, ``_class``, ``_idx``, ``cbuf_egr_desc[c]``
     - out
     - Answer to the oldest pop of client ``c``. With ``empty`` set the queue had no descriptor.
   * - ``cbuf_egr_voq_nonempty[c][class]``
     - out
     - Queue ``[c][class]`` held a descriptor one cycle earlier. A hint only.
   * - ``egr_cbuf_rd_valid[c]``, ``_ptr``, ``_tag``, ``_keep``
     - in
     - Cell read, spends one read slot. Not used by the own-port client.
   * - ``cbuf_egr_rd_credit[c]``
     - out
     - One-cycle pulse, one read slot given back
   * - ``cbuf_egr_rd_valid[c]``, ``_tag``, ``_data``, ``_uncorrectable``
     - out
     - Answer to the oldest read of client ``c``, corrected
   * - ``egr_cbuf_free_valid[c]``, ``_idx``, ``_answer``, ``_cells``
     - in
     - Descriptor free, one per client and cycle, no handshake. ``answer`` relinks a non-posted request into the
       local queue instead. ``cells`` also frees the payload cells.

Every client request enters an input register and then a queue of its own, ``CBUF_POP_SLOTS`` (4) pops or
``CBUF_RD_SLOTS`` (8) cell reads per client. The client starts with that many slots, spends one per request and gets
one back with every credit pulse, which comes in the cycle after the request is granted, so the queue never
overflows. Requests of one client are granted in order and every answer has a fixed delay after its grant, two
cycles. A pop that meets no other is answered three cycles after it was sent and a read four cycles after. A pop of
an empty queue is answered with ``empty`` set, so correctness never depends on the hint. One pop is granted per
cycle, so the three egress ports share one descriptor per cycle, and a read is granted in every cycle in which its
bank is neither written nor won by another client.

Frees are registered on entry. A freed index is back in the free list, and its charges are released, in the third
cycle after the free. A client must free a descriptor only after the read credit of its last cell read has come
back. A free with ``answer`` set marks the descriptor answered and queues it for a relink into the local queue,
where its next pop returns it with ``local_kind`` set to ``LOCAL_REJECT_CA``. Relinks wait in a vector of one bit
per descriptor and are linked one per cycle, ahead of the enqueues. Only non-posted requests without data may be
answered, and an answered descriptor stays charged to its destination and class until the local unit frees it.

A client that drops a descriptor without reading its cells frees it with ``cells`` set, and ``answer`` must then be
clear. Every cell of such a descriptor must still be allocated. The free waits in a vector of one bit per descriptor
until the store read port is free, its cell list is then read and handed to the cell release, so the cells are free
some cycles later, one per cycle.

Descriptors and queues
~~~~~~~~~~~~~~~~~~~~~~

The 256 descriptors are stored in a one-read one-write RAM of 256 x 256 bits, the 225-bit ``kntb_desc_t`` with a
SECDED code of nine bits. There are twelve queues ``[destination][class]``, and queue ``[own port][posted]`` is the
local queue (``LOCAL_QUEUE_CLASS``). Head and tail pointers, the link after each head, the next links and the
nonempty flags are flops, and every link carries a parity bit. A pop takes the new head from the stored link after
the head, so it reads no link. That link is read again in the cycle after the pop, and a second pop of the same
queue takes it directly. Descriptor indexes come from a free FIFO that takes one pop and up to five pushes per cycle,
one per client and one from the buffer.

The store read port serves, in order of priority, the purge walk, the cell read of an ``ENQ_FREE``, the cell read
of a client free with cells, and the client pops, which are granted round robin, one per cycle. The descriptor is
read in the grant cycle, decoded in the next and registered on the return bus of its client in the cycle after
that. A corrected descriptor error is counted. An uncorrectable descriptor error or a link parity error is fatal, and
the buffer stops granting credits until the global reset and reports ``ERR_ECC_UNCORR``.

Drops, client frees with cells and the descriptors that the buffer frees itself hand their cells to one cell release
that frees one cell per cycle. The release holds two lists, the cells of one drop and the cells of one descriptor
freed by the buffer, and while both hold cells they take turns cycle by cycle. A further list waits in a register
and is taken in the cycle the last cell of the list before it is freed, so ``cbuf_ing_drop_ready`` can stay low for
up to 15 cycles. A descriptor without cells frees its descriptor without entering the release, and a local-queue
descriptor has returned its payload cells with a cells-only drop.

Enqueue operations
~~~~~~~~~~~~~~~~~~

The enqueue port takes one operation per cycle, in lookup order, through two stages. The first takes a descriptor
index where the operation needs one. The second waits until every cell write that was in the write queue when the
operation entered has reached its bank, then writes the store, links the descriptor or reads it for a free.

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

A header end releases the arrival charge of the TLP, so the credits of a held completion come back as if it had been
dropped. Sixteen descriptors (``SYNTH_DESCS``) are kept for built completions and are not offered as receive
credits. ``cbuf_ing_synth_ready`` is set while fewer than sixteen are in use, counting one accepted in the same
cycle. A built completion carries no data.

Split-read pool
~~~~~~~~~~~~~~~

The split-read pool (``split_pool`` cells) is set apart from the credit pool. The egress of the same port takes cells
from it for a sub-request (``egr_cbuf_split_take_valid``, ``egr_cbuf_split_take_cells``, registered, one cycle after
the grant), and must not take more than ``cbuf_egr_split_room``, which already counts a take of the cycle before.
The tracker gives back what held descriptors did not use (``trk_cbuf_split_return_*``). The cells of a held
descriptor stay taken until it is freed, by ``ENQ_FREE`` or by the client that sends it after ``ENQ_LINK``. A held
descriptor counts neither against its class nor against the destination cap. Every held completion carries at least
one cell, so the pool also keeps one descriptor for each of its cells out of the receive credits.

The largest pool is the one that the buffer can back while idle with its host still holding every credit it may have
been granted. Granted credits are never taken back, and each class is charged the larger of its use and its reserve,
so an idle buffer with the reserves at their reset values can be charged as follows.

.. list-table:: Charges of an idle buffer
   :header-rows: 1

   * - Class
     - Descriptors
     - Cells
   * - Posted
     - 24, the outstanding header limit
     - 120, the worst case of 24 headers and 384 data credits
   * - Non-posted
     - 16, the reserve
     - 32, the reserve
   * - Completion
     - 28, the outstanding header limit
     - 124, the worst case of 28 headers and 384 data credits
   * - Total
     - 68
     - 276

Of the 256 descriptors, 16 are kept for built completions and 68 can be charged as above, which leaves 172 for the
pool. The cells do not limit it, because 512 cells less 172 leave 340 for the 276. The register file therefore holds
``split_pool`` at 172 or below (``SPLIT_POOL_MAX``). A reserve raised above the figure in the table lowers the usable
pool by the same amount, which the register manual leaves to management. At 172 the posted class can hold at most 36
descriptors, the 68 less the reserves of the two other classes.

Receive credits
~~~~~~~~~~~~~~~

The buffer tracks, per class, the header and data credits it has granted and not yet seen consumed, the headers that
have arrived and not yet ended, and the cells and descriptors held by queued descriptors. A class is charged for its
cells and descriptor at arrival. The charge moves to the descriptor at the enqueue and is released when the header
is dropped or held or its descriptor is freed. Arrivals and header ends are registered once before they are counted,
with the same delay, and a grant is counted from its output register. The accounting relies on these rules of the
ingress:

* enqueues, holds and header-ending drops come in arrival order;
* a header never ends in its arrival cycle;
* the ingress writes exactly ``ceil(data_credits/4)`` cells for every TLP;
* ``ing_cbuf_cell_wr_valid[1]`` is only asserted together with ``ing_cbuf_cell_wr_valid[0]``.

Outstanding credits of ``h`` headers and ``d`` data credits can bring at most ``min(h + floor(d/4), d, 8h)`` cells,
because every TLP with data takes one header, at least one data credit and at most eight cells. Granting ``a`` more
headers adds at most ``min(8a, a + floor(d/4))`` cells to this bound, and ``b`` more data credits add at most ``b``.
Credits of a class are granted only while all of the following hold after the grant:

* the sum over the classes of the larger of their use and their reserve stays within the cell pool (512 cells less
  the split-read pool) and within the descriptor pool (256 descriptors less the 16 kept for built completions and
  one for every cell of the split-read pool);
* headers in flight plus outstanding header credits stay within ``HDR_QUEUE_DEPTH`` (64);
* the cells the outstanding credits can still bring stay within the bank balance limit;
* no destination that has TLPs of the class queued holds more cells than its cap.

.. list-table:: Outstanding credit limits per class
   :header-rows: 1

   * - Class
     - Header credits
     - Data credits
   * - Posted (``OUT_HDR_MAX_P``, ``OUT_CELL_MAX``)
     - 24
     - 384 (96 cells)
   * - Non-posted (``OUT_HDR_MAX_NP``, ``OUT_CELL_MAX_NP``)
     - 8
     - 16 (4 cells)
   * - Completion (``OUT_HDR_MAX_CPL``, ``OUT_CELL_MAX``)
     - 28
     - 384 (96 cells)

The limits let one class receive one beat per cycle of 256-byte and 512-byte TLPs when credits take up to 64 cycles
to reach the controller and be used. Completions get the most headers, because 64-byte completions need one header
per cycle. The header limits add up to 60, which leaves four headers of the header queue for TLPs in flight.

The room of every class is computed by a pipeline of nine registered stages with at most two add or compare levels
each. The decision grants one class per cycle, round robin over the classes whose grant fits, at most 12 headers and
64 data credits at a time. A grant reaches the accounting state one cycle after its decision, so the stages work on
state that is ten decisions old. A class that was granted is therefore not granted again for ten cycles, and the
decision keeps the worst-case cells and headers of the last grant of every class while its hold runs, granting a
class only when the sums over the held grants fit the margins of its candidate. Arrivals and frees only lower the
use, so stale stages are conservative. A destination over its cap stops the credits of the class after at most 13
cycles.

No credits are granted before both free lists are built (256 cycles after reset), after a fatal error or while the
port is fenced. When the fence falls the outstanding credits are void, because the controller starts again from
zero, so the outstanding counts are cleared and credits are granted again from the state the buffer holds.

.. list-table:: Values used for configuration fields left at zero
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

A beat can complete two cells that must go to two banks. If only one bank has free cells, both pre-allocated pointers
are in that bank and one write of each such beat waits in the write queue. The limit below keeps the queue from
overflowing by restricting what the credits can bring.

Let ``M`` be the free cells (free list and pre-allocated pointers) of the fullest bank and ``R`` those of the other
three banks together. The cells that arrived headers still owe plus the cells that outstanding credits can bring must
stay within ``M + R`` when ``M <= R``, and within ``2R + min(M - R, 6)`` otherwise.

Apart from a write that gives way to a read, which adds at most two entries to a queue that held fewer than two, the
queue grows by one exactly in a cycle whose two writes are in the same bank, and that happens only after the other
banks have no free cells left. Because slot 0 is always the fullest bank, the first ``2R`` cells of any sequence of
writes pair the fullest bank with another. After that at most six cells remain credited, which is at most three
same-bank cycles and three queue entries, five with the writes that gave way to reads. The eight entries leave three
of margin for pointers that were allocated before a free changed which bank is fullest. The limit costs throughput
only while the buffer is nearly full and unbalanced.

Error reporting
~~~~~~~~~~~~~~~

``cbuf_regs_err`` carries the descriptor errors of the buffer, ``ERR_ECC_UNCORR`` for an uncorrectable descriptor or
link error and ``ERR_ECC_CORR`` for a corrected descriptor, with a zero header. Cell errors are reported under the
egress that read the cell (interface specification, section Errors and logging). An uncorrectable cell reaches that
egress on ``cbuf_egr_rd_uncorrectable``, and a corrected one goes to the register file on
``cbuf_regs_cell_corrected``, registered. Saturating 16-bit counters of every corrected and uncorrectable error are
kept in the unit.

Purge
~~~~~

The purge pulses (``ctn_purge``, one bit per port) and ``ctn_purge_fence`` are registered on entry. In the cycle after
the pulse of port ``x``, every queue listed below for ``x`` is detached: its head and tail move into registers of the
walk and the queue is marked empty. A descriptor linked into such a queue in that cycle joins the detached list. From
the next cycle on a client pop of a detached queue is answered empty, and no client pop is granted in the detach
cycle. Several ports can join in one cycle, and a port can join while the lists of other ports are being walked.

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

A queue still detached for an earlier purge is not detached again when another port names it, and counts for both
ports. Whether a list is answered or freed is kept per queue. When buffer ``q`` is fenced itself, ``[x][NP]`` is
freed, also if it was detached for ``x`` earlier, because its requester has been reset.

The walk cursor goes round the twelve queues without stopping and stays on a queue while its list is live. The walk
frees or answers the list under the cursor, one descriptor at a time, ahead of every client pop, so a port that joins
is covered by one full pass from where the cursor stands. The walk reads a descriptor while the waiting register of
the release is empty or taken in that cycle and no walked descriptor is still being read. The link after the walked
descriptor is read in the cycle after the step, so the walk steps at most every other cycle. Client frees with cells
and ``ENQ_FREE`` share the store read port and the waiting register, and the walk comes first on both. Ingress drops
share only the release, which gives the walk every other cycle while both hold cells. Every posted write freed toward
``d`` is reported on ``cbuf_egr_purged_posted[d]`` one cycle after it is freed, and every BAR0 request freed from the
local queue on ``cbuf_regs_bar0_drop``.

A pass over lists of ``D`` descriptors that hold ``C`` cells takes at most ``2 x max(D, C) + 32`` cycles from the
purge pulse to the done pulse, whatever the ingress drops and whatever number of ports the lists belong to. The 32
cycles cover the registered pulse, the detach, the cursor reaching the first list, the last list in the release and
the drain. A client free with cells or an ``ENQ_FREE`` that reaches the release while a port drains counts in ``D``
and ``C`` as well.

Port ``x`` is answered on bit ``x`` of ``cbuf_ctn_purge_done`` once none of the lists it named is live and the
descriptors, answers and cells in flight have drained, so the answer does not wait for the lists of other ports. The
queues walked must receive no enqueues after the detach cycle. The unavailability of ``x`` and the fence of its
ingress ensure this for new TLPs, and the ingress frees a held completion that the tracker links toward ``x``.
Answered reads wait a few cycles for the link port, so from the detach cycle of the fence purge of the buffer's own
port until its done pulse every answer still waiting is freed like a client free with cells, and the drain of that
purge waits for these frees.

Egress scheduler, ordering and re-segmentation
----------------------------------------------

The egress of port ``d`` is split into a scheduler side (``kntb_egress`` and the modules below) and a data side
(``kntb_egress_xmit``). The scheduler side chooses one piece per cycle among four sources, the three peer buffers and
the internal source of port ``d``, and hands it with its final header to the data side, which reads the cells,
transmits the piece and frees the descriptor.

.. list-table:: Scheduler-side modules
   :header-rows: 1

   * - Module
     - Function
   * - ``kntb_egress_prefetch``
     - head descriptors of one peer source, twelve per class
   * - ``kntb_egress_prefetch_internal``
     - internal candidate, from the completion queue or the MSI-X queue
   * - ``kntb_order``
     - retire counters and the stamp window check
   * - ``kntb_reseg_piece``
     - current piece of one head, kept ahead of the grant, with the tail store for completions
   * - ``kntb_sched``
     - credits, token buckets and deficit round robin
   * - ``kntb_sched_stall``
     - stall score per class and the stall flag
   * - ``kntb_reseg_issue``
     - final header and the two-entry stage toward the data side
   * - ``kntb_egress_purge``
     - purges, tracker cancels and the merged buffer frees
   * - ``kntb_egress_mark``
     - marks of completions stamped behind purged writes
   * - ``kntb_egress_stop``
     - transmit stop and removal of discarded pieces

The credit inputs, the infinite flags, the sizes and boundary of the port, and the weights, bucket and stall settings
are registered at the egress boundary. The issue stage holds two pieces, so the data side's ready reaches the
scheduler from a flop. The tracker allocation and the split-pool take are driven from the grant, and the tracker
availability enters the grant without a register of its own.

Prefetch
~~~~~~~~

For every peer source and class the prefetch holds up to twelve descriptors, counting those requested and not yet
received. The first three of a class are kept in flops, because the scheduler and the ordering engine compare the head
and the entry behind it in every cycle. The others wait in a ring of eight entries per class in a one-read one-write
register file (32 rows of 250 bits, six ``fakeregfile_32x46`` macros per source).

The classes of one source take turns on the pop port, one request per cycle, sent from a register while the source
holds a pop slot. A class requests while its hint is set, it holds fewer than twelve descriptors and its ring has room
for every answer still due. After an empty answer a class sends one pop at a time until its hint falls.

Answers are registered on entry. A descriptor goes straight to the flops of its class (the feed) when nothing of that
class waits in the ring or its output register and the third flop entry is free. Otherwise it is written to the ring.
The ring is read for a class whose flops will hold at most two entries after this cycle, so its output always finds
room in the next cycle and one blocked class never holds up another. These choices are made from registered state.
The head is written from the second entry or the feed, with its next value given to the ordering check, so a new
head carries a valid met bit in its first cycle. The second flop entry of each class also goes to the piece register
of that class (see "Completion rate").

A descriptor reaches the head flops nine cycles after its pop: the room register, the pop request register, the
buffer's input register and grant, two cycles to the buffer's answer register, the prefetch input register, the
feed and the head. One class therefore needs nine descriptors held or requested to send a one-beat TLP in every
cycle, and the depth of twelve leaves three cycles for pops that wait at the buffer's pop port.

The internal source has two queues, the completion queue of the local unit (``local_egr_*``) and the MSI-X queue of
the port (``msix_egr_*``, posted). Each presents its head with valid and holds it stable until it is popped. The
internal source offers an MSI-X write whenever one waits, also in place of a completion that has not been granted, so
a completion held by credits never blocks an MSI-X write. A completion is offered only while no MSI-X write waits,
so it never passes one queued before it, provided the MSI-X queue shows a write within two cycles of queueing it. The
class, credit need and cost of the offered TLP are registered one cycle after it appears, and it is not eligible in
the cycle after a pop or a change of the offer, so the internal source sends at most one TLP every two cycles.

Ordering
~~~~~~~~

``retired[q]`` counts the posted writes of source ``q`` whose last piece has been granted, and the posted writes of
``q`` toward this port that a purge freed in buffer ``q`` (one per pulse of ``cbuf_egr_purged_posted[q]``). Both can
count in one cycle. Posted writes check no stamp, because they sit in their own queue and leave in order.

The met bit is registered. It is computed in parallel for the three possible next heads (the head kept, the entry
behind it, the descriptor on the return bus) from this cycle's retire count, and the pop only selects the result, so a
retirement is seen one cycle late, which can only delay a head. A head that stays in place keeps its met bit once it
is set, because after enough later posted writes its stamp can wrap back into the window. An internal TLP is met when
the window check passes for every peer's stamp.

Scheduling
~~~~~~~~~~

A candidate (source, class) is eligible when it is valid and met, the header and data credits of its class cover its
current piece (unless that type is infinite), the tracker can allocate for its source if it is a read, the split-read
pool covers the cells the piece reserves, the source's tokens are not negative, and the issue stage can take a piece.
Every term is a sign bit of an add computed from registered values, so the grant only selects.

.. list-table:: Scheduler state and the values precomputed per candidate
   :header-rows: 1

   * - State
     - Precomputed
   * - ``credits[class]``
     - credits − need (header and data)
   * - ``deficit[source]``
     - deficit − cost, and deficit + quantum − cost
   * - ``tokens[source]``
     - tokens + pending refill − 4 × cost (quarter bytes)
   * - split room
     - room − reserved cells of the piece, with the takes of the two previous grants already subtracted

The cost of a piece is its payload in bytes, or 32 bytes for a TLP without data. The quantum is the weight times 512
bytes, with weight 0 acting as 1. Each source offers the head of its next class in round-robin order among its
eligible classes, so a large head cannot be skipped forever by smaller heads of its own source. The current source
keeps the grant while that head fits its deficit. Otherwise the next eligible source in ring order is granted with a
fresh quantum, which always covers one piece. A source that leaves the turn with nothing eligible loses its deficit.

Credits are debited at the grant of each piece. Returns from the controller are added as the counters are written,
so a return is seen by the compare in the cycle after it arrives. Token refills are registered and enter the counters
one cycle later. A token bucket with rate 0 is disabled. Refill stops while tokens reach the programmed depth, so
tokens can exceed the depth by at most two refills.

Re-segmentation
~~~~~~~~~~~~~~~

Every head has a piece register (``kntb_reseg_piece``, one per source and class) that holds the piece the scheduler
offers next. The first piece is loaded when the head changes and each following piece is worked out from the register
alone, so the grant only chooses between the loaded and the following piece. The head descriptor carries the index
of its last DW within the 4 KB page and its length compared with every Max Read Request Size, both worked out when
the descriptor returned. A head that is cut is loaded with its length, byte count, cell count, credit need and cost
less one unit, corrected in the next cycle, so a cut head waits one cycle after it becomes the head. A head is popped,
and a posted write counted as retired, when its last piece is granted. Pieces of different heads and sources may
interleave.

.. list-table:: Byte enables of a posted piece or a read sub-request
   :header-rows: 1

   * - Piece
     - ``first_be``
     - ``last_be``
   * - only piece
     - original ``first_be``
     - original ``last_be``
   * - first of several
     - original ``first_be``
     - 1111 (0000 if one DW)
   * - middle
     - 1111
     - 1111
   * - last, two DWs or more
     - 1111
     - original ``last_be``
   * - last, one DW
     - original ``last_be``
     - 0000

A posted write longer than the destination's Max Payload Size is sent as pieces at payload offsets that are multiples
of it, so every piece starts on a cell boundary and its cells are a slice of the descriptor's cell list.

A read longer than the destination's Max Read Request Size ``M`` is sent as sub-requests. The first ends at the next
multiple of ``M``, every further one covers ``M`` bytes, and the last ends with the read. A read of ``M`` bytes or
less leaves whole, so zero-length reads and reads with sparse byte enables keep their meaning. Each sub-request
allocates its own tracker entry in its grant cycle.

.. list-table:: Tracker entry of a sub-request (``kntb_trk_entry_t``)
   :header-rows: 1

   * - Field
     - Value
   * - ``source``, ``requester_id``, ``tag``
     - source port, original requester ID and tag
   * - ``attr``, ``tc``
     - those of the read
   * - ``byte_count``, ``lower_addr``
     - those of the whole read, as for a completion carrying it all
   * - ``chain_first``, ``chain_last``
     - first and last sub-request of the read (both set if whole)
   * - ``sub_bytes``
     - byte count of a completion carrying this whole sub-request

The sub-requests of a read are granted in address order, and the next read of the same source becomes the head only
after the last one, so the allocations of one source never interleave two reads. The first sub-request needs only a
tag. Every later one also reserves its completion data in the split-read pool of the egress's own buffer. It is
eligible only while ``cbuf_egr_split_room`` covers ``ceil(length / 16)`` cells, and takes them in the cycle after its
grant. Later sub-requests start on a multiple of ``M`` (128 bytes or more), so every completion of one but its last is
a whole number of cells. While the tracker's ``trk_egr_head_next`` bit of the source is set, every sub-request before
it has finished, so it will be the head of its read and none of its completions can be held. It is then eligible
without room and takes nothing, so a split read always completes, one sub-request at a time when the pool has no room.

A completion whose payload exceeds the requester's Max Payload Size ``P`` is cut. Its first piece ends on the last
read completion boundary ``R`` (64 or 128 bytes, from ``rcb_128``) at or below ``P`` bytes from the start of its first
DW, and every further piece is ``P`` bytes long except the last. ``P`` is a multiple of ``R``, so every piece but the
last ends on ``R``. Each piece carries the byte count and lower address of its first byte:

* byte count of the next piece = byte count − 4 × length + lower address[1:0];
* lower address of the next piece = (lower address[6:2] + length[4:0]) × 4.

The payload of a piece after the first starts at DW ``first_dw`` of ``cells[0]``, and ``num_cells`` counts every cell
the piece touches. When ``first_dw`` is not zero, ``cells[0]`` also holds the end of the piece before, which the data
side reads with keep (see "Shared cells"). A source offers one completion head at a time, so no other completion piece
of the same source is granted between two pieces of one completion. No original read and no translated address
crosses 4 KB, so no piece does either.

Completion tail join
~~~~~~~~~~~~~~~~~~~~

A completion that is not the last of its read (its byte count is larger than the bytes it carries) and ends off the
requester's boundary ``R`` leaves a tail. The tail is every DW after the last boundary inside the completion, or the
whole completion when no boundary lies inside it. This happens when a completer cuts on 64 bytes and the requester has
``rcb_128`` set. The pieces before the tail are cut from the start of the completion to the last boundary, and the
last of them is granted with ``last_piece`` low, so the data side does not free the descriptor. Every piece of such a
completion reads all its cells with keep (``keep_cells`` equal to ``num_cells``), so every cell of a tail descriptor
stays allocated until the descriptor is freed with ``egr_cbuf_free_cells`` set. The tail is then written into the
tail store of the source. A completion that is a tail as a whole sends nothing, and its head is popped as its tail is
written.

The next completion of the same read joins the tail. Its first piece holds the tail in its first ``join_cells`` cells,
as ``join_dws`` DWs from ``first_dw`` on, and its own payload from DW 0 of the next cell. It carries the byte count and
lower address of the tail, and its poisoned bit is the OR of both. It reads the tail cells with keep and frees the
tail's descriptor with all its cells (``join_free``, ``join_free_cells``, ``join_desc_idx``). This piece is cut as if
the completion started at the tail, and where the tail takes two or three cells it ends at the last boundary that
keeps the piece within eight cells. A tail is at most ``R`` − 4 bytes, so the joined piece always holds the whole tail
and reaches the boundary after it.

Tail store
^^^^^^^^^^

Each completion piece register (one per peer source) has a tail store with one slot for every entry of the tracker
of that source, 256 in all, read by the ``trk_entry`` of the completion descriptor and never searched. A read holds at
most one tail, under the entry of the sub-request whose completions are being queued. Completions of a later
sub-request are parked until every sub-request before it has finished, and every sub-request but the last ends on a
multiple of the Max Read Request Size, which is a multiple of ``R``. A tail and the completion that joins it
therefore carry the same entry, which stays allocated while the tail is held, so the store cannot overflow. The
tracker gives an error completion the entry of the oldest unfinished sub-request of its read, or of the last
sub-request when none is in flight. As a guard, a slot hits only when its tag equals the tag of the head.

.. list-table:: Tail store of one completion piece register
   :header-rows: 1

   * - Part
     - Size
     - Storage
   * - valid, orphan
     - 2 × 256 bits
     - flops
   * - tag
     - 10 × 256 bits
     - flops
   * - descriptor index
     - 8 × 256 bits
     - flops
   * - tail fields, own limits
     - 109 × 256 bits
     - one-read one-write RAM wrapper, read data one cycle after the read

.. list-table:: Tail fields
   :header-rows: 1

   * - Field
     - Value
   * - ``requester_id``, ``tag``
     - key of the read
   * - ``idx``
     - descriptor of the completion that left the tail
   * - ``cells``, ``num_cells``, ``first_dw``
     - one to three cells and the offset of the first tail DW
   * - ``dws``
     - tail length in DWs (1 to 31)
   * - ``byte_count``, ``lower_addr``
     - those of the first tail byte
   * - ``poisoned``
     - poisoned bit of the completion
   * - ``own_limit``
     - own DWs a joined piece may take: the Max Payload Size less the tail, and no more than the cells left
       after the tail
   * - ``own_first``
     - own DWs of a joined piece that must be cut, ending it on the last boundary within ``own_limit``

A completion head is held when it is cut, when it may leave a tail, or when its store holds any tail, unless it loads
with a joined piece worked out ahead (see "Completion rate"). In the first held cycle (the check) the valid, orphan
and tag flops of the head's entry are read and the RAM read is issued. On a hit the head is held for one more cycle
(the join), in which the first piece is worked out from the RAM output with the tail in front. ``own_limit`` and
``own_first`` are computed when the tail is written, so the join cycle has one compare and one add.

A tail is written at the grant of the last piece of the completion that leaves it, or, for a completion that is a
tail as a whole, in its check cycle when it was worked out ahead and in the cycle after the check otherwise. The slot
of a joined tail is cleared at the grant of the joined piece, and when that piece also leaves a new tail the write
wins. Writes and clears are registered and take effect in the next cycle, so the grant reaches two flops of the store
and never the entry decode or the RAM. A lookup in that cycle sees a pending write to its entry as a hit when the tag
matches and takes the tail from the registered word, because the RAM read data is undefined while the same word is
written. It does not see a slot that is being cleared.

Error completions
^^^^^^^^^^^^^^^^^

An error completion (no data) of a read with a held tail takes the tail's byte count and lower address, so it covers
every byte not yet sent, and frees the tail's descriptor with its cells unsent. The store keeps exactly the bytes
after the last boundary ``R`` of the data queued toward the requester, so this header is the one that the tracker logs
for a timeout.

Marked completions
^^^^^^^^^^^^^^^^^^

Two inputs tell the piece register about a completion that the egress marks (see "Purge" below).

.. list-table:: Mark inputs of a completion piece register
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``sched_reseg_marked``
     - The head is marked. Valid from the second cycle after the head loads.
   * - ``sched_reseg_drop``
     - The head leaves without its pieces being granted to the piece register, in the cycle it is popped
   * - ``sched_reseg_armed``
     - Marks may be pending for the source, so a head cannot be popped in its first cycle

A marked completion that is a tail as a whole is not taken into the store. A marked head that leaves a tail writes
nothing, because no last piece of it is granted as data. A marked head that joins a tail either has its joined piece
granted to the piece register as it sends the abort, which then frees the tail through ``join_free`` (the joined piece
must not leave a new tail), or leaves with ``sched_reseg_drop`` and no grant, which makes the tail an orphan. The
abort carries the byte count and lower address of the tail in both cases.

An orphan is freed with its cells on ``reseg_tail_free_valid`` ahead of any other tail, in a cycle in which neither the
data side nor the purge frees a descriptor to that source. The orphan is marked a cycle after its head leaves, and the
lookup takes the entry as an orphan in that cycle already. A head whose entry holds an orphan waits in the check stage
until the orphan is freed. The entry to free next is picked from the orphan and valid flops by two trees of pairs,
orphans first, and registered. The take (``sched_reseg_tail_taken``) is registered before it clears the entry, so a
tail leaves at most every other cycle. The entry of a pending clear is masked from both trees, and a registered pick
is offered only while its valid flop is set and no clear of it is pending, so a descriptor is never freed twice. A
head that loads after a joined head that got neither a grant nor a drop also makes the tail an orphan.

Purge
^^^^^^^^^^^^^^^^^^^^^^^

While a purge of this port drops the completion heads of a source, its held tails are freed with their cells, one
every other cycle at most, in cycles in which neither the data side nor the purge frees a descriptor to that source.
The at most 192 tails of one store (the 32 reserved and 160 shared entries a source can hold in a tracker) take at
least 384 cycles. The purge answers done only after the store is empty. Other purges leave the store alone, because
the completions that join the tails are kept.

Cells held by tails
^^^^^^^^^^^^^^^^^^^

A held tail keeps every cell of its completion, at most eight, and its descriptor until it is joined or freed. These
stay charged to the completion class of the completer's buffer, and the completion that frees them can arrive only
while that class has room for it. Only a read of a requester with ``rcb_128`` set toward a completer with ``rcb_128``
clear can leave a tail, because every other completer ends its completions on the requester's boundary, and the
tracker takes a completion that ends off the completer's own boundary as a CA. The tracker of the completer's port
caps the entries of such reads (see "Allocation"), so that the completion room of its buffer can always take one more
full completion. The cap is derived as follows for buffer ``d``.

An idle buffer is still charged for the credits that host ``d`` holds, at most 120 cells and 24 descriptors of posted
credits (96 cells of data and one cell of rounding per header) and 12 cells and 8 descriptors of non-posted credits.
With the posted and non-posted classes at the larger of that charge and their reserve, the completion class can hold

* C = 512 − ``SPLIT_POOL`` − max(``CELL_RESERVE(0)``, 120) − max(``CELL_RESERVE(1)``, 12) cells, and
* D = 240 − ``SPLIT_POOL`` − max(``DESC_RESERVE(0)``, 24) − max(``DESC_RESERVE(1)``, 8) descriptors

(256 descriptors less the 16 kept for built completions and one for every cell of the split-read pool), where a
reserve field of zero counts as its reset value. A read holds at most one tail, so N capped entries hold at most 8N
cells and N descriptors in tails. A further completion needs one descriptor and, by the grant bound
``min(h + floor(d/4), d, 8h)``, up to 32 cells while the 28 completion headers are out. The room takes it whenever
8N + 32 <= C and N + 1 <= D, which gives the cap

   N = min(floor((C − 32) / 8), D − 1), and at least 1.

At the reset values C is 360, D is 200 and N is 41. Everything else in the completion class drains without help from
the completer, because completions queued toward a requester leave as it returns credits, and a requester that stops
returning them is blocked and its completions are discarded. The posted and non-posted classes drain above their
reserves in the same way. At least C − 8N >= 8 cells and D − N >= 1 descriptors therefore become free for the next
completion, however many answers the completer holds back. The destination cap does not change this, because it
withholds credits only while TLPs toward the requester are queued, and a held tail is no longer queued. Every
sub-request of a split read counts as an entry, which is conservative. With C below 40 or D below 2 the cap of 1 does
not give this guarantee, and management must not program such reserves.

Each capped entry holds a read for one completion latency, so at 1.5 µs (863 cycles) the 41 reads of 512 bytes at the
reset values carry about 328 beats per 870 cycles, about 38% of the completion beat rate, where the 90% target needs
about 100 reads in flight. The three requesters share the cap as they share the tags.

Completion rate
^^^^^^^^^^^^^^^

While the store holds any tail, a completion head of that source is held for a check cycle, and a join takes one
more. To keep 64-byte completions toward a requester with ``rcb_128`` set at one a cycle, the piece register works out
the head behind the current one (``prefetch_reseg_second``, with ``prefetch_reseg_second_valid``) a cycle ahead. In
that cycle the store is looked up by its ``trk_entry`` and tag, and the answer is registered and updated in the next
cycle with the write, the join clear and the orphan of that cycle. The head is also worked out as a tail as a whole,
with its own limits, and registered.

A head that is a tail as a whole, was the entry behind the head in the cycle it loaded, and whose read has no tail and
no orphan in the store is popped in its first cycle as the head, and its tail is written from the registered word.
This needs ``sched_reseg_armed`` low, which the mark unit holds high from the fence of the source until its marks end.
When the entry behind it then belongs to the same read, has data, fits with the tail in one piece and leaves no tail
of its own, it loads in that cycle with the joined piece worked out from the registered tail, and is not held. Every
other head takes the check and join cycles, so completions of interleaved reads leave at two in five cycles at worst.

Completers off their boundary
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A completer that ends a completion other than its last off its own read completion boundary could end two
completions of one read inside one block of the requester, and the second would join the tail and end off the
requester's boundary. The tracker takes such a completion as a CA (see "Completion lookup"), so the piece register
never sees it.

Issue
~~~~~

Requests carry requester ID = ``bdf`` of the port. A read sub-request carries ``trk_egr_free_tag`` (``{generation,
index}``, or the index alone when ``tag10_enable`` is clear) and writes its tracker entry in the grant cycle.
Completions keep the restored requester ID and tag, and carry completer ID = ``bdf`` and the byte count and lower
address of their piece. The internal source's header is taken as built, with the completer ID (completions) or
requester ID (requests) set to ``bdf``. Nothing is granted while the issue stage is full and the data side is not
ready.

Stall score and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~~

A candidate is held by credits alone when it is valid and met, its tag and reservation are available and its source's
tokens are not negative, but the header or data credits of its class do not cover it. ``kntb_sched_stall`` keeps a
16-bit score per class. In every cycle the score of a class rises by one when some candidate of that class was held by
credits alone, and falls by ``stall_weight`` (reset value 8) when a transmit beat carried that class, never below zero
and saturating at its maximum. A beat carries the class of every TLP that starts in it and, when its lower half starts
none, the class of the TLP still open. ``egr_ctn_stall`` is set while any score is above ``stall_threshold`` (reset
value 4,096). The candidate state and the beats are registered first, so the flag follows two cycles after the cycle
it counts. While the own port is unavailable every score is held at zero, so a host is not blocked again at its
release by a score that no beat could lower.

``egr_stats_valid``, ``egr_stats_source`` and ``egr_stats_bytes`` report each granted piece one cycle after the data
side takes it from the issue stage, in grant order, with its payload bytes (0 for a piece without data). Pieces of a
purged head are not reported. ``egr_stats_stall[source]`` is set for every cycle in which some head of that source was
held by credits alone.

Purge
~~~~~

The egress registers ``ctn_egr_purge``, ``ctn_egr_purge_fence`` and ``ctn_egr_unavail`` (one bit per port each) on
entry. Purges of several ports may be open at once, and every purge of port ``x`` is answered by exactly one pulse of
``egr_ctn_purge_done[x]``.

.. list-table:: Heads dropped by a purge of port x
   :header-rows: 1

   * - Purge
     - Heads dropped
   * - ``x`` is this port, fence or block
     - every class of every peer source
   * - ``x`` is a peer, fence
     - posted writes and reads of source ``x`` (completions are kept)
   * - ``x`` is a peer, block
     - none

The heads dropped at any time are the union of those covered by the open purges. A covered head is masked from the
scheduler and popped from its prefetch class, one per source per cycle, in a cycle in which the data side frees
nothing to that source, and its descriptor is freed in the source buffer. A head with data of which no piece has been
granted is freed with ``egr_cbuf_free_cells``. A dropped posted write counts as retired. A read dropped by a purge of
this port is freed with ``egr_cbuf_free_answer``, so the local unit of its source answers it with a CA, unless its
first sub-request has already left (the tracker then owns the answer) or a fence purge of its source has been
registered (its local queue may already be detached). Frees of the data side and of the purge leave through one
register per source.

A head of which some pieces were already granted still holds cells that no read has freed. Its remaining pieces are
handed to the data side, one per cycle, exactly as they would have been granted, take no credits and are removed at
the transmit port. While such a rest is handed over the scheduler grants nothing, and one such head is handled at a
time. A completion whose pieces keep their cells for a tail is handed over as one piece without data that frees its
descriptor with every cell.

The done bit of port ``x`` pulses once the purge was registered at least four cycles ago, every class covered by the
purge of ``x`` is empty (counting descriptors requested and not yet answered) and no rest is being handed over. The
rule is evaluated for every port on its own. Covered heads are still dropped after the done pulse, until
``ctn_egr_unavail[x]`` falls. After a purge of this port the scheduler grants nothing, the internal source included,
until ``ctn_egr_unavail[PORT]`` falls. Pieces granted before a block purge are still sent.

A fence purge of a peer ``x`` also marks the completions of ``x`` that waited for a purged write. The egress keeps two
sets of marks for ``x``, one for each value of the epoch of ``x`` (``ing_egr_contain_epoch``). Each set holds an armed
flag, a window and an answered record. In the cycle the purge is registered, the egress arms the set of the current
epoch of ``x`` and latches into it the retire count of ``x`` (with a write granted in that cycle counted) and the
enqueue count of ``x``. The set of the other epoch is not changed. A completion head of ``x`` is marked when the set of
its own ``contain_epoch`` is armed, its stamp lies in the latched window (it was unmet at the purge) and it does not
have ``order_free`` set. The mark is worked out from the registered head, so while ``x`` is armed a new completion head
of ``x`` is held for one cycle until its mark is known.

.. list-table:: Outcome of a marked completion head
   :header-rows: 1

   * - Head
     - Outcome
   * - first marked completion of its read, status SC
     - sent as a Cpl with status CA and length 0, with the byte count and lower address of its first piece, then
       dropped
   * - the same, joining a held tail of its read
     - as above, with the byte count and lower address of the tail, and the tail is freed with its cells
   * - first marked completion of its read, error status
     - sent unchanged
   * - a later completion of a read already answered
     - dropped, never sent, also when it is not marked

A later completion of an answered read is dropped also when its own stamp was met at the purge, while the set of its
epoch is armed, because a completion that the tracker parked before the purged write arrived carries an older stamp
than the completions linked ahead of it. A read is named by the tracker entry of its first sub-request, carried in
``trk_first`` by every completion of the read and by the CA that the tracker of ``x`` queues for it. Each set has one
answered bit per tracker entry, 256 bits in flops, cleared when a fence purge of that peer arms the set. The bit is set
when a marked completion that does not finish the read is sent as CA, and cleared when the completion that finishes
the read is dropped. A completion finishes its read when it is an error completion, has no data, or its byte count is
not larger than its payload bytes less lower address[1:0]. A converted head needs header credits only. It is handed to
the data side as a piece without cells that is not the last, and the head is then dropped like a covered head.
Dropped marked heads are freed with their cells.

Both sets of ``x`` are disarmed when ``x`` is available again and the completion class of ``x`` is seen empty in the
prefetch and in the buffer's queue hint. The set of the older epoch is also disarmed when a completion head of ``x``
carries the current epoch, because the completion queue of ``x`` holds the epochs in arrival order. A completion that
``x`` queues after its release carries the epoch that started at the release, whose set is not armed, so it is never
marked, even with a stamp inside the latched window. A second fence of ``x`` arms the set of the new epoch and leaves
the set of the first one armed with its answered record.

Transmit stop
~~~~~~~~~~~~~

While ``ctn_egr_fenced`` is set the scheduler grants nothing, from the second cycle after it rises. Pieces granted
before that can wait in the data side for tens of cycles, so the egress also stops them at its transmit port. It
follows the TLP boundaries of the beats leaving the data side (a TLP takes ``ceil(length / 8)`` beat halves, or one
half without data) and removes from a beat every TLP that starts in it while the stop is set. A beat left empty is
taken from the data side and not sent, and the TLP in progress is finished. The stop is sampled when the data side
loads a beat, so a beat that waits for ``ctl_ntb_tx_ready`` is never changed, and no TLP starts later than the third
cycle after ``ctn_egr_fenced`` rises at the egress while the controller is ready. The stopped pieces have taken their
credits and tracker entries, which the purge of the tracker answers. A block without fence stops nothing.

Every piece that enters the issue stage carries a discard bit, with a register-read mark (``local_egr_read``) and an
interrupt-write mark (every TLP taken by ``egr_msix_pop``), in a ring of 32 entries written in issue order. The ring is
read once when the piece leaves the issue stage and once when its TLP starts at the transmit port. Every marked TLP
removed from a beat gives one bit on ``egr_regs_read_drop`` or ``egr_regs_msix_drop`` (one per slot) from a flop in
the next cycle, which the register file counts in ``PURGE_DROPS``.

Tracker cancel
~~~~~~~~~~~~~~

When a split read ends early the tracker sends ``trk_egr_cancel_valid`` with the source and the entry of the read's
first sub-request. The egress registers it and keeps, per source, the entry that the first sub-request of the current
read was given. If the non-posted head of that source is still the read named, with sub-requests left, it is masked
from the scheduler and freed without an answer in the next cycle in which the data side frees nothing to that source.
A cancel for a read that has sent its last sub-request, or that names another entry, is ignored. Sub-requests granted
before the cancel arrived still leave, and the tracker drops their completions.

Limitations
~~~~~~~~~~~

The answered record names a read by the entry of its first sub-request, and the tracker returns that entry to its free
FIFO when the last completion of the first sub-request is queued, while later sub-requests can still be in flight. A
second read that takes the entry before the fence, and has completions queued ahead of the completion that finishes
the first read, shares its bit. It can then lose its answer, or the first read can get a second CA. The entry is issued
again only after every entry that was free when it was released, so this needs a nearly full tracker and a split read
whose later sub-requests are still in flight after that many allocations.

The epoch is one bit. When ``x`` is released a second time while completions queued before its first release are still
waiting, and no completion of the middle epoch has reached the head, the set of the first epoch is still armed when
``x`` queues new completions of that same epoch value, which can then be marked or dropped. A middle-epoch completion
still queued behind the old ones at the second release is no longer protected. This needs completions of ``x`` held
back by credits of this port across two full containments of ``x``.

MSI-X writes of the internal source stamped behind a purged write are not cancelled by the egress. The MSI-X queue
marks and drops them itself (see "MSI-X").

Egress data side
----------------

The data side of each egress port (``kntb_egress_xmit``) takes the pieces granted by the scheduler, reads their cells
from the source buffers, stages them with the payload aligned to DW 0 and packs them into transmit beats. Pieces leave
in exactly the order they were accepted. The unit contains a piece queue, one cell reader per peer buffer, a return
stage that rotates cells into place, a staging buffer of 16 cells and the transmit packer (``kntb_txpack``).

Piece queue and staging
~~~~~~~~~~~~~~~~~~~~~~~

Accepted pieces enter a 16-entry piece queue. Each piece reserves its cells in a running cell sequence, and a cell with
sequence number *n* is read into staging slot *n* mod 16. The reservation pointer advances by the cells of each
accepted piece, and the release pointer as the packer sends the last half of each cell. ``xmit_sched_ready`` depends
on registered state only. It is asserted when the piece queue has a free entry, no reader job queue is full and no
more than 24 cells are reserved and not yet sent, so a piece of up to eight cells can always be taken and the
reservation never exceeds 32 cells.

The oldest two pieces of the queue are also held in registers, with their arrival and poison flags, so the packer
starts from flops. The staging buffer is held in flops as two arrays of 16 x 256 bits, one for the lower and one for
the upper half of every cell, each within the 4,096-bit flop limit, with a write enable per DW.

Cell reads
~~~~~~~~~~

Every peer buffer has its own reader with an eight-entry job queue. A piece is handed to the reader of its source when
it has cells, when it is the last piece of a peer descriptor, or when it frees a joined tail. The reader issues one
request per cycle for the head job, in cell order, with the staging slot as tag, from a register. A request is raised
only once its staging slot has been released by the packer and only while the reader holds one of the eight read slots
of the buffer, which cover the four-cycle loop from a request to its credit. Returned data is registered on entry with
the owner and placement of its slot. In the following cycle the cell is rotated and written, the arrival count of the
owning piece is decremented, and an uncorrectable flag marks the piece for poisoning.

DW realignment
~~~~~~~~~~~~~~

The payload of a piece starts at DW ``first_dw`` of its first cell. A completion piece that joins a tail holds that
tail in its first ``join_cells`` cells, as ``join_dws`` DWs from ``first_dw`` on, and the rest of its payload from
DW 0 of the next cell. Posted writes and internal pieces have ``first_dw`` and ``join_cells`` zero. The number of cells
must be exactly what the payload needs, and a piece never holds more than eight or more than 512 bytes.

The data side stages every piece so that payload DW *i* lies in DW *i* mod 16 of staging slot base + *i* / 16. Every
DW of one cell moves by the same distance, so a returned cell is rotated toward higher DW positions and written into at
most two adjacent slots of its own piece.

.. list-table:: Placement of cell *k* of a piece, with slot *s* = base + *k*
   :header-rows: 1

   * - Cell
     - Rotation
     - Upper DWs of the rotated cell
     - Lower DWs of the rotated cell
   * - Leading cell (*k* < ``join_cells``, or every cell without a join), ``first_dw`` = 0
     - 0
     - slot *s*, all 16 DWs
     - none
   * - Leading cell, ``first_dw`` = *f* > 0
     - 16 − *f*
     - slot *s* − 1, from DW 16 − *f* on (dropped for *k* = 0)
     - slot *s*, DWs 0 to 15 − *f*
   * - Cell after a joined tail of *J* DWs
     - *J* mod 16
     - slot *s* − ``join_cells`` + *J* / 16, from DW *J* mod 16 on
     - the slot after it, below DW *J* mod 16

Rotations and slot offsets are computed at acceptance. The rotation is two levels of 4:1 selection and stands alone in
the cycle after the return register. The DWs that follow a joined tail in its last cell are overwritten by the next
cell, which always returns later because a piece reads all its cells from one buffer and every buffer answers in
order. DWs after the end of the payload land in slots of the same piece and are never sent.

Shared cells
~~~~~~~~~~~~

The pieces of a cut completion do not end on cell boundaries, so a piece that ends inside a cell shares that cell with
the next piece of its descriptor. A 512-byte completion at lower address 0x20 cut at 128 bytes, for example, gives a
first piece of DWs 0 to 23 in cells 0 and 1 and a second piece that starts at DW 8 of cell 1. The reader sets
``egr_cbuf_rd_keep`` on the read of the last cell of a piece when all of the following hold:

* ``last_piece`` is low;
* the piece has payload and at least one cell of its own descriptor (``num_cells`` greater than ``join_cells``);
* the payload ends inside a cell, that is (``first_dw`` + length) mod 16 ≠ 0 without a join and
  (length − ``join_dws``) mod 16 ≠ 0 with one.

The next piece reads the cell again as its first cell, and that read frees it. A piece also reads its first
``keep_cells`` cells with keep, which the egress sets for every piece of a completion that leaves a tail and for the
tail cells of the piece that joins it. A joined tail is then freed with ``join_free_cells`` set, so the buffer frees
its cells with the descriptor. The rule relies on the pieces of one descriptor being accepted in order. Posted writes
never share a cell.

Descriptor free
~~~~~~~~~~~~~~~

A piece with ``last_piece`` set frees its descriptor, and a piece with ``join_free`` set frees the tail descriptor
``join_desc_idx`` first, with ``egr_cbuf_free_cells`` set when ``join_free_cells`` is set. The frees enter an
eight-entry free queue when the job's last cell is requested, or when a job without cells reaches the head of the
reader queue, each with the number of reads requested so far. A free leaves once the buffer has given back the slots
of that many reads, so the buffer never sees a free ahead of a read of the same descriptor. Frees leave one per cycle,
in job order, with ``egr_cbuf_free_answer`` low. Internal pieces free no descriptor.

Transmit packer
~~~~~~~~~~~~~~~

The packer looks at the oldest two pieces of the queue and builds one beat per cycle from two 32-byte halves. A TLP
occupies one half for every 32 bytes of payload, or one half without payload. An internal piece carries its inline
data in the first eight bytes of its half. Because every piece is staged from DW 0, the packer selects whole halves
and never shifts. The lower half continues the current TLP, or starts the oldest piece with ``sop[0]`` when all its
cells are present. When the TLP in the lower half ends there, the next piece starts in the upper half with ``sop[1]``
if it is ready. Every data word outside a TLP's payload is sent as zero, and the output registers hold the beat while
``ctl_ntb_tx_ready`` is low.

The header of a piece with an uncorrectable cell is sent with ``poisoned`` set, and ``xmit_regs_err`` reports
``ERR_ECC_UNCORR`` with that header in the cycle the beat is built. Two poisoned TLPs are never started in the same
beat, so every poisoned piece gives exactly one error event.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

A piece without cells reaches the transmit registers two cycles after it is accepted. A piece with cells needs three
cycles after its last cell has returned (the return register, the staging write and the beat). The packer sends one
beat per cycle while the next piece is ready when the current one ends. For 512-byte pieces read at one cell per cycle
this holds for a cell return latency of up to four cycles, and the cell buffer returns data two cycles after the
grant.

.. list-table:: Utilisation of the data side (``xmit_unit``, grants and transmit ready always high)
   :header-rows: 1

   * - Traffic
     - Return latency
     - Utilisation
   * - 128 posted writes of 512 bytes, one source or sources in rotation
     - 4
     - 1.000
   * - 128 completions of eight cells at DW offsets 0 to 7, or with a joined tail of 25 to 31 DWs
     - 4
     - 1.000
   * - 128 posted writes of 512 bytes, one source
     - 5
     - 0.942
   * - 128 posted writes of 512 bytes, one source
     - 6
     - 0.890

Non-posted tracker
------------------

Each egress port has one tracker (``kntb_tracker``) that holds the reads sent out of that port, matches the
completions its ingress receives for them, and decides for each completion whether it is queued toward the requester,
held until the earlier part of its read has been queued, or dropped. The tracker has 256 entries, one for every read
or sub-request in flight. The static fields of an entry (``kntb_trk_static_t``) are written once, two cycles after
allocation, into a 256 x 59 one-read one-write register file, and the dynamic state of every entry is held in flops, so
a lookup reads it without a RAM access and without a search. The free FIFO, the open chains and the reservation counts
are in ``kntb_tracker_alloc``, the match and decision of a lookup in ``kntb_tracker_lookup``, and the lists of held
completions in ``kntb_tracker_park``. The engine (``kntb_tracker_engine``) links and frees held completions, ends reads
and ages entries.

Entry state
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Use
   * - ``state``
     - 2
     - free, active or quarantine
   * - ``generation``
     - 2
     - generation of the tag the entry was issued with (01, 10 or 11)
   * - ``source``
     - 2
     - peer port of the original read
   * - ``remaining``
     - 13
     - bytes of this sub-request still expected
   * - ``age``
     - 2
     - timeout age, advanced by the sweep
   * - ``head``
     - 1
     - the oldest unfinished sub-request of its read
   * - ``chain_last``
     - 1
     - the last sub-request of its read
   * - ``errored``
     - 1
     - an error completion is held at the end of the entry's list
   * - ``crossed``
     - 1
     - the bytes of the read queued so far reach a read completion boundary of the requester (set from allocation on
       every sub-request but the first)
   * - ``has_successor``, ``successor``
     - 1 + 8
     - next sub-request of the same read
   * - ``held``
     - 7
     - completions held for this entry and not yet linked or freed
   * - ``reserve_left``
     - 7
     - cells of the split-read pool taken for this sub-request and not used by held completions

The static fields are the original requester ID and tag, the attributes and traffic class, ``bytes_after`` (the bytes
of the original read that follow this sub-request), ``start_lower_addr`` (the original lower address),
``end_lower_addr`` (the low seven bits of the address after the last byte of the original read) and ``first`` (the
entry of the first sub-request of the read). ``first`` is kept in 256 x 8 bits of flops beside the register file,
because one more byte in the 59-bit word would take the register file from two macros to sixteen.

Allocation
~~~~~~~~~~

Free entries wait in a free FIFO of 256 tags in flops. Each word carries the entry index and the generation that the
entry will be issued with, so ``trk_egr_free_tag`` is the FIFO head. After reset the FIFO holds every index with
generation 01. The egress allocates by raising ``egr_trk_alloc_valid`` with ``kntb_trk_entry_t``, once per sub-request
in address order. The tracker links the sub-requests of a read through one open-chain register per source, which holds
the last entry allocated and the running byte offset. The first sub-request of a read is its head. A later one becomes
the head when all the sub-requests before it have finished, and one allocated after that starts as the head. The free
FIFO is popped in the cycle of the allocation. The allocation is registered, and the entry state, the link and the
source counts are written in the next cycle, so the grant reaches only the FIFO pointer and these registers.

Each peer source owns 32 entries (``TRK_RESERVED_PER_SOURCE``), and the other 160 are shared. ``trk_egr_avail[s]`` is
high when ``s`` is a peer, the free FIFO is not empty, and ``s`` holds fewer than 32 entries or fewer than 160 shared
entries are in use. In the cycle after an allocation, whose charge is not yet counted, it requires fewer than 31 or
fewer than 159. Both forms are registered from the counts of the cycle before, and the pending allocation only selects
between them. A released entry leaves the counts one cycle later, so it is offered again one cycle late but never
early. ``trk_egr_avail`` is low during reset and in the first cycle after it. Entries in quarantine are charged to no
source.

When ``rcb_128`` of the tracker's own port is clear, the sources with ``rcb_128`` set are capped together at N entries,
the tail cap derived in "Cells held by tails" from ``SPLIT_POOL``, ``CELL_RESERVE`` and ``DESC_RESERVE`` of the own
port. ``trk_egr_avail[s]`` of such a source also requires their active entries to be fewer than N, or fewer than
N − 1 in the cycle after an allocation. The count is the registered sum of their source counts. An allocation
cancelled at once is counted for one cycle too many, which only makes the cap late. The cap is worked out from the
registered configuration in two registered stages and applies to new allocations only.

Completion lookup
~~~~~~~~~~~~~~~~~

The ingress presents every received completion header on ``ing_trk_lookup_valid``. The tracker accepts at most one
lookup per cycle and returns one result per lookup, in order, two cycles after acceptance. ``trk_ing_lookup_ready`` is
registered. It is low in the first cycle after reset, while the engine queue is nearly full, and while the engine
waits for a cycle without a lookup or a purge walk is open.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - accept, read the static fields and the entry state at the tag's index
   * - 1
     - match, decide, update the entry
   * - 2
     - ``trk_ing_result_valid`` with ``lookup`` set

The entry state is registered in cycle 0, and every write to that entry in cycle 0 is applied to the registered copy
in the same order as to the entry. A completion matches when all of the following hold:

* the tag's index bits select an entry that is active or in quarantine;
* the tag's generation bits are 00 or equal the entry's generation (a host with 10-bit tags disabled returns the 8-bit
  index, which is matched by index alone);
* the completion is a CplD, or a Cpl with a status other than SC;
* its byte count equals the entry's ``remaining``, which is not zero;
* no purge is running whose scope holds the entry;
* the entry was not allocated in the cycle the lookup was accepted or in the two cycles before.

A matched completion delivers min(byte count, length x 4 − lower address[1:0]) bytes, where a length of 0 stands for
1,024 DWs. It is the last of its sub-request when it delivers the whole byte count or its status is not SC. Poisoned
completions are matched and counted like any other.

A CplD with status SC that is not the last of its sub-request, and whose lower address plus the bytes it delivers is
not a multiple of the completer's own read completion boundary (``ctl_trk_rcb_128`` of the tracker's port), is
malformed. The lookup decides on it as on a Cpl with status CA. It is the last of its sub-request, uses none of the
entry's split-read pool cells, and its result carries status CA and ``malformed``, so the ingress stores a CA in its
place. The completer goes on sending the rest of the sub-request, so the entry is not released. When the completion is
queued, the entry is put in quarantine with ``remaining`` lowered by the bytes the completion carried. When it is
held, the entry keeps ``errored`` and the lowered ``remaining``, and the splice puts it in quarantine once its held
completions are linked. The later completions of the sub-request match the entry and are dropped.

.. list-table::
   :header-rows: 1

   * - Entry and completion
     - Action
   * - active, head, nothing held, not being spliced
     - ``TRK_DO_QUEUE``
   * - active, any other case
     - ``TRK_DO_HOLD`` on the entry
   * - in quarantine, active with ``errored`` set, or no match
     - ``TRK_DO_DROP``

A queued or held completion carries the original requester ID and tag, ``first``, and the byte count
``byte count + bytes_after``, which is relative to the original read. Its lower address is passed unchanged, because a
translated address keeps the low 12 bits of the original and every sub-request starts where the one before it ended. A
dropped completion is logged by the ingress as ``ERR_UNEXPECTED``.

When the last completion of the head is queued, the entry is released, its generation advances (01, 10, 11, 01) and
its tag is written to the tail of the free FIFO. Its successor becomes the head, and when the successor holds
completions a splice job is queued for the engine. An error completion (UR or CA) of the head is queued at once with
the byte count of every byte not yet queued, the head is released, and an end job quarantines the rest of the read. An
error completion of a later sub-request is held like data and marks its entry ``errored``. It is linked when that
sub-request becomes the head, so the requester receives the data before it and then the error completion, and nothing
of the read follows it.

Held completions and operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress turns ``TRK_DO_HOLD`` into an ``ENQ_HOLD`` and reports the descriptor index one cycle after the buffer
accepts it, on ``ing_trk_held_valid`` with ``ing_trk_held_entry`` and ``ing_trk_held_desc``. ``kntb_tracker_park``
appends it to the entry's list. The lists are linked lists over descriptor indexes, with a head and a tail per entry
and a next pointer per descriptor, all in flops. ``held`` counts a completion from its lookup, so an entry whose index
has not come back yet is never taken as empty. A held completion that the ingress dropped is reported with
``ing_trk_held_dropped`` and its cell count (``ing_trk_held_cells``). The entry's count falls without a list entry and
the cells go back to the split-read pool at once.

The engine emits its operations on the result port with ``lookup`` low, in cycles that carry no lookup result, so an
operation and a lookup result never pass each other. The engine holds four operation credits and gets one back on
every ``ing_trk_op_credit`` pulse.

.. list-table::
   :header-rows: 1

   * - Operation
     - Fields
     - Buffer operation
   * - ``TRK_DO_LINK``
     - ``source``, ``desc_idx``
     - ``ENQ_LINK`` into queue [source][CPL]
   * - ``TRK_DO_FREE``
     - ``source``, ``desc_idx``
     - ``ENQ_FREE``
   * - ``TRK_DO_SYNTH``
     - ``source``, requester ID, tag, ``first``, byte count, lower address, status, attributes, traffic class
     - ``ENQ_SYNTH`` of a Cpl without data, stamped like a completion toward ``source``

A splice job links the held completions of a new head one per cycle, oldest first, while completions of that entry are
held behind them. When the list is empty the entry queues its completions at once, or, when all its bytes have
arrived, it is released and the splice moves on to its successor. An end job walks the rest of a read from the entry
it names. Each entry is put in quarantine (charged to no source, age 0), its held completions are freed, and it is
released at once when it expects no more bytes. When the walk reaches the last allocated sub-request and that is not
the last of the read, the egress is told to stop the read with ``trk_egr_cancel_valid``, ``trk_egr_cancel_source``
and ``trk_egr_cancel_index`` (the entry of the first sub-request). A sub-request allocated after its read ended is put
in quarantine at allocation.

The engine decides from a registered copy of the state of its current entry, refreshed every cycle. The copy can be
used from the second cycle on an entry, and not in the cycle after any other write to the entry. The engine waits while
its copy cannot be used, so a job starts two cycles after it is taken at the earliest, and each further entry of a
splice or walk costs one cycle more.

Split-read pool
~~~~~~~~~~~~~~~

The egress takes one cell of the split-read pool per 64 bytes for every sub-request after the first. The entry keeps
``reserve_left``, which starts at that count and falls by the cells of every completion held for the entry. When the
entry stops being active, ``reserve_left`` is given back on ``trk_cbuf_split_return_valid`` and
``trk_cbuf_split_return_cells`` two cycles later. A sub-request put in quarantine at allocation gives back its whole
reservation. The cells of held completions stay charged to the pool until the buffer frees their descriptors.

``trk_egr_head_next[s]`` (from flops) is set while the read that source ``s`` is issuing has sub-requests left, none of
its sub-requests is in flight and the read has not ended. A sub-request allocated while it is set starts as the head
and reserves nothing.

The pool bounds the read throughput of split reads, because every later sub-request keeps its cells for a whole
completion latency. With ``L`` cycles of latency and a pool of ``C`` cells, 4 KB reads split at 512 bytes reach about
``C x 8 / (7 x L)`` beats per cycle. At 1.5 µs (863 cycles) a pool of 128 cells gives about 0.17, and 90% would need
about 680 cells, more than the buffer holds. Unsplit reads do not use the pool.

Timeouts
~~~~~~~~

The tick counter is cleared by reset and counts every cycle. A tick comes every ``timeout_cycles >> 2`` cycles. Each
tick starts a sweep that visits one entry per cycle, in index order, and advances the age of every active or
quarantined entry up to 3. An active head with bytes outstanding, nothing held and age 3 times out. An entry in
quarantine with age 3 is released. A tick during a sweep starts the next sweep as soon as it ends. Engine jobs take
priority over the sweep, which resumes where it stopped, and the sweep waits a cycle at an entry whose lookup is
accepted in that cycle. A read therefore times out between three and four ticks after its head was allocated, plus the
sweep latency, that is between 0.75 and about 1.0 times the programmed timeout. Only heads time out. In a sweep that
meets no lookup and no engine job, entry ``i`` is visited a fixed number of cycles plus ``i`` after its tick.

A timeout emits ``TRK_DO_SYNTH`` with status CA, byte count ``remaining + bytes_after`` (the bytes not yet queued) and
lower address ``end_lower_addr`` minus that byte count, raises ``trk_regs_err`` with ``ERR_TIMEOUT`` one cycle later,
puts the head in quarantine and starts an end job at its successor. The error event carries a memory read header with
the original requester ID, tag, attributes and traffic class, and the byte count and lower address of the error
completion that the requester receives. The egress still holds the queued bytes after the requester's last boundary
``R`` and sends them in that completion, so the logged lower address is the last multiple of ``R`` at or below the end
of the queued bytes (or ``start_lower_addr`` when the queued bytes reach no such boundary, that is while ``crossed`` is
clear), and the logged byte count is the bytes not yet queued plus the bytes between that address and the end of the
queued bytes. For a 512-byte read at 0x00 toward a requester with ``R`` of 128, of which one 64-byte completion was
queued, the operation carries 448 bytes at 0x40 and the log 512 bytes at 0x00. The logged fields are computed in the
cycle after the operation, from registered operands.

An entry enters quarantine when its read times out, when its requester is contained or blocked, or when a completion
of it is malformed. It is released when the bytes it expected have arrived (late completions are matched by index,
generation and byte count, and dropped), or at the sweep after its age reaches 3, between three and four ticks after
it entered quarantine. A late completion that ends off the completer's boundary only lowers ``remaining``. A late
completion therefore never matches a reused entry whose generation has come round again, nor, with 8-bit tags, a
reused entry with the same index.

Status counts
~~~~~~~~~~~~~

``trk_regs_allocated`` and ``trk_regs_quarantined`` (9 bits each) count the active entries and the entries in
quarantine. Both leave flops loaded in every cycle from the entry state, so they follow the entries one cycle late. The
two counts never include the same entry, and the free entries are 256 minus their sum, less an allocation taken from
the free FIFO and not yet written.

Containment
~~~~~~~~~~~

The tracker registers ``ctn_purge`` and ``ctn_purge_fence`` and answers every pulse of ``ctn_purge[x]`` with exactly
one pulse of ``trk_ctn_purge_done[x]``. Purges of several ports may be open at once, and the engine takes purges before
any job. From the pulse of ``x`` until its answer the lookup matches no entry in the scope of ``x`` (the entries whose
source is ``x``, or every entry for a fence purge of the own port), so the walk sees a fixed set of reads.

There is one walk, which visits the entries in index order, wrapping at the last, and takes each read at its head,
following the successors to the last sub-request. A purge joins the walk between two entries, or starts it where the
last walk stopped, and records that index. A port leaves the walk when the walk comes back to its recorded index,
after exactly one full pass, and is then answered after a pass over the reads being issued (four steps, one per
source, plus the chains of a block). Ports that leave at the same step share that pass. A block of the own port has no
walk and is taken at the next step. When a fence purge of the own port is in the walk, every entry gets the own-port
treatment below, except the reads of a source whose own purge is open as well.

.. list-table::
   :header-rows: 1

   * - Purge
     - Work
   * - Another port ``x``
     - Every read whose source is ``x`` is ended as after an error, without an error completion. Its entries go to
       quarantine, their held completions are freed, and the read that ``x`` is issuing is cancelled.
   * - The own port, ``ctn_purge_fence`` set
     - Every read gets its answer. The head's held completions are linked, then one CA covers the bytes not yet
       queued. Every other entry has its held completions freed. Every entry is released with its generation
       advanced, without quarantine, because the ingress drops everything until the port is readmitted. A read being
       issued with no sub-request in flight is answered from the fields of its last sub-request, which the tracker
       keeps per source. Every read being issued is cancelled.
   * - The own port, ``ctn_purge_fence`` set, for a read whose source has an open purge
     - The read gets no answer. Its held completions are freed and its entries released without a CA, and a read of
       that source still being issued is cancelled without one, because the queues toward that source were detached
       by its own purge.
   * - The own port, ``ctn_purge_fence`` clear (stall block)
     - No walk. Every read still being issued gets one CA for the bytes not yet queued and is cancelled. A read with no
       sub-request in flight is answered from the fields of its last sub-request. Otherwise the engine reads the
       current head and, unless an error completion has already ended the read, cancels it, links the head's held
       completions, sends the CA, and puts the head and every later entry in quarantine with their held completions
       freed, because the blocked host may still answer them. Reads whose sub-requests were all issued are left to
       complete or time out.

The tracker keeps the current head of the read each source is issuing, so a block finds that read without a walk.
While a block ends the read of one source, the lookup matches no entry of that source, and a completion of that source
arriving in those few cycles is dropped as unexpected and its read ends by its timeout.

The walk takes one step per entry, and on a read in its scope one step for the head, one per held completion, one per
error completion and one to release or quarantine each entry. While a walk is open the lookup is accepted in at most
every other cycle. A sweep in progress yields to a new purge and resumes after it. Apart from waits for operation
credits, a pass takes at most the cycles below.

.. list-table:: Walk cycles with a lookup offered in every cycle
   :header-rows: 1

   * - Item
     - Cycles
   * - Entry outside the scope
     - 3
   * - Head of a read in the scope
     - 6
   * - Later entry of a read in the scope
     - 7
   * - Held completion or error completion
     - 2

For another port ``x`` holding 192 entries (its reservation and the whole shared pool) in single-entry reads, 64 other
entries and 256 held completions, a pass takes at most 1,856 cycles, within the 2,048 cycles of the containment
limit. If those 192 entries are later entries of long reads, the bound is 2,048 cycles before the pass over the reads
being issued, so that load is not covered with margin.

The list head of the engine's entry is kept in flops with the pop and append of the cycle applied, and the sweep leaves
an entry alone in a cycle that accepts a lookup of it, so neither the park nor the sweep adds a 256-way selection to
the engine's path.

Local unit
----------

Each port has a local unit (``kntb_local``) that serves the local queue of its own cell buffer.
The queue holds BAR0 accesses and rejected non-posted requests of the own host, in arrival order.
The unit pops the queue in order, sends BAR0 accesses to the register file and builds the
completions that the egress of the same port sends as internal TLPs.

Flow
~~~~

The unit pops the local queue (class ``LOCAL_QUEUE_CLASS``) while its registered hint says the
queue is not empty, it holds a pop slot and fewer than eight descriptors are in flight. A
descriptor is in flight from its pop request until its free has left the unit, or until the buffer
answers the pop as empty. After an empty answer the unit sends one pop at a time until the hint
falls. Every queue inside the unit has eight entries, so none can overflow, including the queue of
register responses, which has no ready. Answers and the hint are registered on entry, and pop
requests and frees leave from registers.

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
     - built internal TLPs with their descriptor index and purge mark
   * - free
     - descriptor indices to free, one queue for answered requests and one for writes

A BAR0 descriptor becomes a ``kntb_bar0_req_t``: write for a MWr, offset from address bits 15:2,
two DWs for a length of 2, the byte enables, and data from the low 64 bits of the cell list. It
is sent from a flop while the unit holds one of the ``REGS_BAR0_SLOTS`` slots of the register file
(see the slice boundary of the register file). A write is done when it is sent, because its slot
guarantees room. A read waits in the pending queue for its response. A reject needs no register access and enters the pending queue directly.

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
every port. MSI-X writes reach the egress through their own queue and are not counted here.

The internal queue is a ring with a valid and a mark bit per entry. When a fence purge of port
``x`` reaches the unit (``ctn_local_purge`` with ``ctn_local_purge_fence``, both registered on entry),
every queued completion, and the one
built in that cycle, whose stamp for ``x`` lies in the outstanding window of ``x`` (against the
retire counts ``egr_local_retired_seq`` of the egress of the same port) is marked, and bit ``x`` of
``local_ctn_purge_done`` pulses in the next cycle. Purges of several ports in one cycle mark every
completion that any of them finds unmet and are answered together. A block purge marks nothing,
because it frees no posted write of the blocked port, and is answered in the same way. A marked register-read completion with data is
presented as a Cpl with status CA, length 0 and no data, keeping its byte count and lower address.
Error completions stay unchanged. The mark is set exactly when the egress holds the completion
unmet in the next cycle, so a completion is never taken in the cycle its content changes, and its
class and cost are registered again before its stamp can be met. Completions built after the purge
are not marked.

While its own port is fenced (``ctn_local_fenced``, registered on entry like the fence of the egress
of the same port), the unit offers nothing to the egress and sends no register access. Every
internal TLP reaching the head of its queue and every request leaving its request queue is dropped
and its descriptor freed once, as for an answered request, because the host has been reset and must
never see a completion for a request made before the reset. A purge of the own port while it is
fenced is answered only once no descriptor is in flight, so bit ``PORT`` of ``local_ctn_purge_done``
can come long after the purge when a register read is still outstanding. Purges of other ports that
arrive meanwhile are answered in the next cycle as usual.

Every BAR0 request (read or write) that leaves the request queue while the own port is fenced never
reaches the register file and gives one pulse on ``local_regs_bar0_drop`` in the next cycle, and
nothing else. Every register-read completion (with data, or with CA after a response error or a purge
mark) dropped at the head of the internal queue gives one pulse on ``local_regs_read_drop`` in the next
cycle. Rejects give none. ``local_egr_read`` marks the offered internal TLP as a register-read
completion, so that the egress can count one that it has taken but stops at its transmit port.

A BAR0 write descriptor is freed after the write has been sent, and a read or reject
descriptor after the egress pops its internal TLP. Both go through the free queues, so a free
appears on ``local_cbuf_free_valid`` two or more cycles after the event. Answered requests
are freed ahead of writes when both are waiting.

Verification
~~~~~~~~~~~~

The checker ``kntb_local_checker`` checks the in-flight limit, that the pop slots never number
more than ``CBUF_POP_SLOTS`` and a pop is sent only with a slot, that descriptor answers and
register responses were requested, that requests and internal TLPs stay stable until taken, and
that the egress pops only a valid TLP and never one its purge marks in that cycle. It also checks
that nothing is offered and no register access is sent while the own port is fenced, and that a
fence purge of the own port is answered with nothing in flight.
``kntb_local_fifo_checker`` checks the other queues for overflow and underflow.

The unit testbench ``kntb_local_tb`` sends 4,000 random descriptors (BAR0 writes and reads of one
or two DWs, rejects of memory, I/O, configuration and locked reads) through models of the cell
buffer, register file and egress with random grants, latencies and backpressure. The buffer model
keeps the pop slots and answers a pop empty when its queue is empty, with a hint that trails the
queue by three cycles. The testbench checks every register access, every internal TLP and its
stamp, that each descriptor is freed exactly once and only after it is done, and that some pops
were answered empty. It drives a purge of a random port about once in 30 cycles with retire counts
that trail the posted counts, takes an internal TLP only when all its stamps are met, and expects a
register-read completion to leave as a CA without data when a purge at or after its build cycle
found its stamp unmet. About one purge in three names two ports in one cycle, and half the purges are
block purges, which must mark nothing. Where the build cycle is not known exactly, both outcomes are accepted. It
also checks one done pulse per purge. A final case fences the own port with a completion queued, a
register read waiting 60 cycles for its response and three requests still in the local queue, then
purges the port. It checks that all eight descriptors are freed once before the done pulse, that
nothing is offered while fenced or in the 40 cycles after the fence falls, and that the unit serves
new requests afterwards. Before the fence, a block purge of the own port and a purge of another port
in one cycle must both be answered within three cycles. With the fence purge, two other ports are
purged, one in the same cycle and one six cycles later, and each must be answered within three
cycles while the own port still drains. The pulses on ``local_regs_read_drop`` must equal the BAR0
reads whose response came back after the fence, the pulses on ``local_regs_bar0_drop`` the BAR0
requests dropped in the request queue (one of them a read), and no pulse may come before the fence.
The testbench also checks ``local_egr_read`` on every internal TLP that the egress takes.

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
     - Input flops for the signals of the slices, and the connections of the modules below
   * - ``kntb_regs_axil``
     - AXI4-Lite slave with one write and one read in flight
   * - ``kntb_regs_engine``
     - BAR0 request queues, arbiter, access register, decode, second stage, responses, lookup commit and the
       register file's own error events
   * - ``kntb_regs_cfg``
     - Configuration, firewall, lock and interrupt enable flops, staging registers and segment writes
   * - ``kntb_regs_lookup``
     - Reads that wait for another unit: segment words from the translation RAMs and pair counters from the
       statistics unit
   * - ``kntb_regs_contain``
     - Containment status, release pulses and drop counters of every port
   * - ``kntb_regs_status``
     - Port status and test block: tracker counts, purge and BAR0 drop counters, cell error injection
   * - ``kntb_regs_drop_counter``
     - One saturating drop counter with its registered clear, used by ``kntb_regs_contain`` and
       ``kntb_regs_status``
   * - ``kntb_regs_read``
     - Read multiplexer of the second stage
   * - ``kntb_regs_err``
     - First-error capture, error counters, interrupt status and ``ntb_mgmt_irq``
   * - ``kntb_regs_doorbell``
     - Doorbells, doorbell masks, vector maps, message registers and scratchpads of BAR0 page 4
   * - ``kntb_regs_msix``
     - MSI-X tables and pending bits of every host, and the choice of the next write to send
   * - ``kntb_regs_slice``
     - One per slice, outside the register file: the flops through which its values enter the slice
   * - ``kntb_regs_pkg``
     - Register kinds, address decode and field helpers
   * - ``kntb_regs_checker``, ``kntb_regs_msix_checker``
     - Bound assertions on the AXI4-Lite handshakes, BAR0 slots and responses, commits, segment reads, MSI-X
       slots and which vector may be sent

Slice boundary
~~~~~~~~~~~~~~

The register file is a shared unit, so every signal between it and a slice leaves a flop on one side and enters a
flop on the other, and nothing is granted across the boundary in one cycle.

.. list-table::
   :header-rows: 1

   * - Signals
     - Leaves
     - Enters
   * - ``regs_cfg``, ``regs_ing_fw_table``, ``regs_ing_seg_wr``, ``regs_ing_seg_rd_req`` and
       ``regs_ing_seg_rd_index``, ``regs_ing_lookup_commit``
     - register flops of ``kntb_regs_cfg``, ``kntb_regs_lookup`` and ``kntb_regs_engine``
     - ``kntb_regs_slice`` of the slice, which feeds the ingress, cell buffer, egress and tracker
   * - ``ing_regs_seg_rd_valid`` and ``ing_regs_seg_rd_data``, ``ing_regs_err``, ``cbuf_regs_err``,
       ``egr_regs_err``, ``trk_regs_err``, ``cbuf_regs_cell_corrected``
     - the units of the slice
     - input flops of ``kntb_regs``
   * - ``trk_regs_allocated``, ``trk_regs_quarantined``, ``local_regs_read_drop``, ``msix_regs_write_drop``,
       ``local_regs_bar0_drop``, ``cbuf_regs_ecc_inject_done``
     - the units of the slice
     - input flops of ``kntb_regs_status``
   * - ``cbuf_regs_bar0_drop``
     - the cell buffer of the slice
     - input flop of ``kntb_regs_status``
   * - ``egr_regs_read_drop``, ``egr_regs_msix_drop``
     - transmit stop of the egress
     - input flop of ``kntb_regs_status``
   * - ``ing_regs_drops``
     - drop flop of the ingress
     - input flops of ``kntb_regs_contain``, and the ``bar0`` bit also of ``kntb_regs_status``
   * - ``regs_cbuf_ecc_inject``
     - request flop of ``kntb_regs_status``
     - input flop of the cell buffer
   * - ``local_regs_req_valid``, ``local_regs_req``
     - request flop of ``kntb_local``
     - BAR0 request queue of ``kntb_regs_engine``
   * - ``regs_local_req_credit``, ``regs_local_rsp_valid``, ``regs_local_rsp``
     - ``kntb_regs_engine``
     - slot counter and response queue of ``kntb_local``
   * - ``regs_msix_req_valid``, ``regs_msix_req``, ``msix_regs_credit``
     - ``kntb_regs_msix``, ``kntb_msix``
     - ``kntb_msix``, ``kntb_regs_msix``

The copies in ``kntb_regs_slice`` have no reset. They load in every cycle, also while the reset is asserted, so
from the first clock edge of the reset on they hold the reset values of the register file. Only the pulses
(segment write valid, segment read request and lookup commit) are reset.

A BAR0 request leaves ``kntb_local`` from a flop and enters a queue of ``REGS_BAR0_SLOTS`` (4) entries per port
in the register file. The local unit starts with four slots, sends a request only while it holds one, and gets a
slot back with each pulse of ``regs_local_req_credit``, which the register file registers in the cycle it grants
the request. A BAR0 write counts as accepted when it is sent, so its descriptor free is queued in that cycle.

Access engine
~~~~~~~~~~~~~

Five requesters (hosts 0 to 3 and management) are arbitrated round robin. The hosts are seen through the heads of
their BAR0 request queues, which are flops. A grant loads the access register, which holds one access of one or
two DWs, pops the queue and returns a slot. A new access is granted in the cycle the previous one finishes, so
single-DW accesses run back to back at one per cycle. A two-DW access takes two cycles, one per DW.

The engine has three stages. The DW about to execute sits in a register of its own, so the decode starts at a
flop. In the execute stage the DW offset is decoded into a register kind, a port and an index, and a write updates
its flops at the end of the cycle. The decoded selection of a read is registered, and in the second stage
``kntb_regs_read``, ``kntb_regs_doorbell`` and ``kntb_regs_msix`` each select their data from the current flops
into a register of their own. The third stage picks one of the three by the register kind and builds the
response. A read therefore sees every write of earlier accesses and none of later ones. Read responses to host p
leave on ``regs_local_rsp`` three cycles after the last DW executed, in execution order. The AXI4-Lite front end
registers the management response from the third stage.

Management uses one AXI4-Lite front end that holds an address and data pair for writes and an address for reads.
When both a write and a read wait, they alternate. The ready signals are held low in reset and in the first cycle
after it. ``awprot`` and ``arprot`` are ignored.

Commit of lookup state
~~~~~~~~~~~~~~~~~~~~~~

A write to a segment high word builds the 64-bit ``kntb_segment_t`` from the staging register of its requester and
registers it on ``regs_ing_seg_wr`` of the view port. Writes to BAR2 bases, apertures, window enables, sizes, the
firewall enable and firewall entries update flops. In both cases the new value leaves the register file in the
cycle after the execute stage and reaches the slice one cycle later through ``kntb_regs_slice``. When the access is
a host write into the lookup page, ``regs_ing_lookup_commit`` of that host pulses with the new value and passes the
same flop, so the ingress sees the pulse and the value in the same cycle. A two-DW access pulses once, after its
second DW. The pulse is also given for a write that the lock bit discarded and for a write to an unmapped offset of
the lookup page, because the ingress holds its lookup stage for every such write. The AXI4-Lite write response of
management is raised at least one cycle after the new value has reached the slices.

Segment reads are sent to the ingress as a one-cycle request. The engine holds the access until
``ing_regs_seg_rd_valid`` has passed the input flop and proceeds in the following cycle. A segment read takes about
six cycles plus the latency of the ingress. The ingress must return the new value for a read requested in any cycle
after the cycle of the write.

Doorbells and messages
~~~~~~~~~~~~~~~~~~~~~~

The doorbell state is written only by register accesses, so it changes at most once per cycle, in the execute
stage, and the second stage reads it like every other register. Doorbells, masks and vector maps are kept per
ordered pair, messages and their full flags per ordered pair, and scratchpads per unordered pair (six blocks of
eight). The decode gives the view port and the peer, and the block of the view port itself is unmapped. An access
that raises an interrupt registers one raise (host and vector) at the end of the execute stage.

MSI-X
~~~~~

``kntb_regs_msix`` keeps the tables (address, data, mask) and pending bits of all four hosts in flops, because
they are written and read only by register accesses. A raise sets its pending bit in the next cycle while
``msix_enable`` of the host is set. In every cycle, each host whose MSI-X is enabled and not function masked and
that holds a free slot sends one pending vector that is not masked. A mask of the vectors above the last one sent
makes the choice round robin: the lowest ready vector under that mask goes first, or the lowest of all when none is
under it. The send clears the pending bit (a raise
of the same vector in the same cycle keeps it set), reads the address and data of the entry, and registers them
on ``regs_msix_req``. ``msix_enable`` and ``msix_function_mask`` enter through a flop.

Each port slice has a ``kntb_msix`` unit between the register file and the internal source of its egress. It
registers the request on arrival, builds the internal TLP (MWr of one DW, requester ID ``bdf`` of the port),
stamps it with ``ing_local_posted_enq_seq`` of every peer in that cycle, and queues it. Stamping after the raising
access has executed is safe, because the posted writes that must go first were enqueued before that access left
the BAR0 queue. The head of the queue is offered on ``msix_egr_valid`` and ``msix_egr_tlp`` and taken by
``egr_msix_pop``. While the own port is fenced (``ctn_msix_fenced``, registered on entry), nothing is offered
and the head is dropped in every cycle, because the host has been reset.

The queue is a ring of ``MSIX_SLOTS`` entries with a valid and a mark bit each, and is marked at a purge in the
same way as the internal queue of the local unit. When a fence purge of port ``x`` reaches the unit
(``ctn_msix_purge`` with ``ctn_msix_purge_fence``, both registered on entry), every queued write, and the one pushed in that cycle, whose stamp for
``x`` lies in the outstanding window of ``x`` against ``egr_msix_retired_seq`` (the retire counts of the egress
of the same port, the net the local unit takes) is marked. A marked write is never offered. It is popped at the
head in the cycle it gets there and its slot is given back, as for a fenced drop. The egress holds a marked
write unmet in the cycle its mark shows, so it cannot be granted while its valid falls. Writes pushed after the
purge are not marked, and the unit sends no done pulse to containment. Every write dropped at the head,
fenced or marked, gives one pulse on ``msix_regs_write_drop`` in the next cycle.

.. list-table:: MSI-X request handshake
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``regs_msix_req_valid[p]``, ``regs_msix_req[p]``
     - register file to slice p
     - One interrupt write (address bits 63:2 and data), from a flop
   * - ``msix_regs_credit[p]``
     - slice p to register file
     - One slot given back, a registered copy of ``egr_msix_pop`` or of a drop (fenced or marked)

The register file holds ``MSIX_SLOTS`` (4) slots per port, spends one per request and gets one back per credit,
so the queue of ``kntb_msix`` never overflows and nothing is granted across the boundary in one cycle. A slot
comes back about six cycles after it was spent when the egress takes the write at once. While all four slots are
out, interrupts stay in the pending bits.

The egress takes MSI-X writes through the posted queue of its internal source (``msix_egr_valid``,
``msix_egr_tlp``, ``egr_msix_pop``), described in the egress prefetch section.

Statistics and containment
~~~~~~~~~~~~~~~~~~~~~~~~~~

A management read of a pair counter is held in the execute stage like a segment read. ``kntb_regs_lookup`` sends
one request on ``regs_stats_rd_valid`` and ``regs_stats_rd_req`` with reader 4 (management), the pair, the counter
and the word, and the access proceeds in the cycle after ``stats_regs_rd_valid``. The statistics unit latches the
high word of a counter for each reader on a low word read, so the two reads of management return one 48-bit
value. In this build the egresses do not drive the statistics unit yet, so ``kntb_top`` ties its inputs to zero
and every counter reads 0.

``kntb_regs_contain`` registers ``ctn_regs_status``, ``ctn_regs_event`` and ``ing_regs_drops`` on entry. A write
of 1 to ``CONTAIN_RELEASE`` of port p leaves on ``regs_ctn_release[p]`` from a flop in the next cycle. A
containment event sets interrupt class 7 of its port in ``kntb_regs_err``, next to the classes of the error codes.

The registered fence of port p also reaches the arbiter. A host access granted while its port is fenced is
dropped: it writes nothing, logs nothing and reads nothing remote, and for a write ``engine_bar0_drop[p]`` pulses
once. A read still returns a response of zero, because the local unit pairs every response with a read it sent,
and the local unit drops that completion while the port is fenced and counts it as a dropped read completion, so
the register file does not count it again. A dropped write into the lookup page still pulses
``regs_ing_lookup_commit``, because the ingress holds its lookup stage for it. The fence reaches the arbiter and
the local unit in the same cycle, both one flop after the containment unit, so no completion of a dropped read
can leave.

``kntb_regs_status`` holds the port status and test block. Its inputs from the slices enter a flop. Each drop
counter is a ``kntb_regs_drop_counter``, as are the two counters of ``kntb_regs_contain``. It registers the
clear after the decode, so the decode stays out of the adder, and adds the drops of the clearing cycle to zero,
saturating at ``0xFFFF``. A fenced BAR0 request is counted by the one unit that drops it.

.. list-table::
   :header-rows: 1

   * - Counter
     - Drops added (at most per cycle)
   * - ``PURGE_DROPS.MSIX``
     - ``msix_regs_write_drop``, writes dropped at the head of the MSI-X queue (1), and ``egr_regs_msix_drop``,
       writes stopped at the transmit port (2)
   * - ``PURGE_DROPS.READ_CPL``
     - ``local_regs_read_drop``, completions dropped in the local queue (1), and ``egr_regs_read_drop``,
       completions stopped at the transmit port (2)
   * - ``BAR0_DROPS``
     - the ``bar0`` bit of ``ing_regs_drops``, requests dropped by ingress stage 4 (1),
       ``local_regs_bar0_drop``, requests leaving the local request queue (1), ``cbuf_regs_bar0_drop``,
       requests freed by the purge walk of the own buffer (1), and ``engine_bar0_drop``, writes granted by the
       arbiter (1)

A write to
``ECC_INJECT`` that sets ``ARM`` while it is clear loads the fields and sends one request on
``regs_cbuf_ecc_inject[p]`` from a flop. ``ARM`` clears on ``cbuf_regs_ecc_inject_done[p]``. Writes while
``ARM`` is set are ignored, so every done pulse answers the one request in flight.

Errors
~~~~~~

Each port has five error sources: ingress, cell buffer, egress, tracker and the register file itself, which
reports ``ERR_BAR0_ACCESS`` for unmapped and locked host accesses. Three more sources carry the corrected cells
that egress p read from each of the three peer buffers (``cbuf_regs_cell_corrected[q][p]``, lowest in the capture
order), each as ``ERR_ECC_CORR`` with a zero header. The reports of the slices enter the register
file through flops. Clears of the log, counters and interrupt status are registered after the decode, so they
reach ``kntb_regs_err`` one cycle after their write executes and the decode stays out of the counter adders. Every source may report once per cycle. Counters
add the number of reports of their code in that cycle and saturate. The first-error capture takes the lowest
source of the first cycle with a report. ``ntb_mgmt_irq`` is registered from the enabled status bits, so it rises
one cycle after the status bit.

The register file never sets ``regs_local_rsp.error``. A host cannot cause an error completion through BAR0.

Verification
~~~~~~~~~~~~

The unit testbench ``kntb_regs_tb`` keeps a model of every register written from the register manual, drives
management and the four BAR0 queues (each holding its four slots) with random and directed accesses, and stands in
for the ingress segment RAMs, the statistics unit, the containment unit and the MSI-X queues of the slices, which
return slots after random delays. It checks every read, every
programmed output, every commit and every interrupt write against the model: the doorbells of every ordered pair,
doorbell masks, vector maps, vector masks with pending bits, the function mask, MSI-X disabled, all slots in use,
messages written while full and acknowledged by the wrong side, scratchpads from both hosts and management, and
same-cycle races of a doorbell set and clear, a message write and acknowledge, and three scratchpad writers, where
it accepts exactly the outcomes listed in the interface specification. It also checks containment status, release
pulses, drop counters and interrupt class 7, and pair counter reads whose counter moves between the low and the
high word.

The port status block is checked against the same model: tracker counts that follow random inputs and ignore
writes, purge and BAR0 drop pulses on every port with clears that land while pulses run, saturation after 65,575
cycles of pulses, and host accesses of a fenced port (a scratchpad write, a lookup page write, an unmapped write,
reads of a scratchpad, a segment word and the identity) that must change no register, log no error, answer every
read with zero, pulse the lookup commit only for the lookup page, and count once each together with drop pulses
of the local unit, purge walk and ingress, also when all four sources pulse in one cycle. The ``bar0`` bit of
``ing_regs_drops`` and both bits of ``egr_regs_read_drop`` and ``egr_regs_msix_drop`` are driven at random with
the other pulses, never both in one slot, and both bits of ``egr_regs_msix_drop`` also in the saturation run. The injection register must send exactly one request per arm with the fields of the model, ignore a write
while armed, keep its fields when ``ARM`` clears on the done pulse, and send nothing for a write without ``ARM``.
Corrected cells of every buffer and client are driven with the other error reports and must be counted and
captured under the client's port only, after every other source of the cycle. With the fence not reaching the
arbiter, or with the corrected cells ignored, the test fails.

``kntb_msix_tb`` sends 9,000 requests through ``kntb_msix`` at full rate and with a slow and a random egress,
resets it in mid-traffic and sends a request in the first cycle after the reset. It checks every internal TLP in
order against the requests and that each stamp lies between the posted counts at the request and at the pop. It
also fences the port with the queue full and requests still arriving for 30 cycles, and checks that every slot
comes back and that no dropped write is offered while fenced or after the fence falls. Purges of one peer, of the
own port and of two ports in one cycle are each run against four queued writes whose stamps the testbench sets,
and the writes dropped must be those that any purged port finds unmet. A block purge of a peer with
unmet stamps must drop nothing. In every phase the pulses on
``msix_regs_write_drop`` must equal the writes dropped.

Timing
~~~~~~

The longest paths are the grant of the arbiter into the DW register, the decode into the write enables of the
MSI-X tables, messages and firewall entries, and the second-stage read multiplexers. Writes of those arrays go by
byte lane, so no write path reads the entry it changes. The MSI-X send path is a 32-bit priority encoder followed by
a 32:1 selection of the 94-bit table entry, both from flops. No path holds an adder wider than the 17-bit saturating
counters, and their clears arrive from flops.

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

Layout
------

The full design is too large for one layout run on the project's machines, so every unit is synthesized, placed
and routed on its own at 575 MHz. All units share the layout configuration ``syn/config.mk`` and the constraints
``syn/kntb.sdc``, and ``syn/units.mk`` lists the units and their parameters. A port slice unit is laid out at
``PORT`` 0, because the four slices differ only in that parameter. The tracker is laid out at 64 entries with 8
reserved per source, because at its full 256 entries it is over 110,000 cells. The tool flow behind ``make pnr`` is
described in ``tools/README.rst``.

Every unit is timed with the same port budget: 30% of the period as maximum delay and 20 ps as minimum delay on
every data port, with 20 ps of clock uncertainty. The budget covers a path across a unit boundary only where one
side of the boundary is a flop, which holds between slices and between a slice and a shared unit.

The port delays of the constraints refer to a virtual clock (``clk_io``) of the same period. After clock-tree
synthesis the layout moves every port delay to the clock's arrival at the register clock pin nearest the mean
insertion delay of the unit's tree, because a port stands for a flop of a neighbouring unit on the same balanced
tree. That arrival follows the tree at each corner. Without it, every input would miss hold by the depth of the
tree. Setup and hold are repaired after global routing, once the port delays are moved.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Process
     - ASAP7, RVT cells, the platform's macros for every array above 4,096 bits
   * - Slow corner (``WC``)
     - SS libraries at 0.63 V and 100 C
   * - Fast corner (``BC``)
     - FF libraries at 0.77 V and 25 C
   * - Floorplan
     - core utilization 40% (30% for the ingress), aspect ratio 1, placement density 0.60, macro halo 5 um, pins
       on every track of the die edge
   * - Clock tree
     - at most 40 ps of skew
   * - Hold repair
     - 40 ps of margin at both corners, on estimated wires after global routing
   * - Signoff timing
     - setup and hold at both corners after extraction of the routed layout

The reset input is a false path until clock-tree synthesis, because the reset net is unbuffered before placement.
The layout removes that exception before clock-tree synthesis, so the recovery and removal checks of every
flop are repaired and reported at both corners. The macros have one timing model, which is used at both corners.

A unit passes when every signal net is routed, the router reports no DRC violation, no setup or hold slack is
negative at either corner, the routed netlist is proved equal to the unit's RTL, and a GDS is written. The
containment unit's testbench also runs on its routed netlist in four-state simulation from unknown values, with a
checker bound to the unit that every control output is known on every clock after reset ends.

The full design is synthesized as a whole at the slow corner but not laid out. Its netlist runs the top-level
testbench in four-state simulation from unknown values, with the macro simulation models, and the checkers that
bind to inner modules are left out. A checker bound to the top requires the receive credit returns, the transmit valids and starts,
the function-level reset done outputs, the AXI4-Lite handshakes and responses and the interrupt to be known on
every clock after reset ends.

No register whose power-up value can reach a decision is left without a reset. Synthesis checks this for the whole
design, and a place where such a value is harmless must be named with its reason in a waiver list, which is empty.

Statistics
----------

The statistics unit (``kntb_stats``) is shared by the four slices. For every source and destination pair it keeps
three 48-bit counters: payload bytes sent, TLPs sent, and credit-stall cycles. Source ``d`` toward destination
``d`` counts the TLPs of the internal source of port ``d``. The counters are reset to zero by ``rst_n`` only. They
wrap at 2^48, which takes more than five days of bytes at the full beat rate, so software takes differences.

.. list-table:: Ports
   :header-rows: 1

   * - Signal
     - Dir
     - Width or type
     - Meaning
   * - ``egr_stats_valid[d]``
     - in
     - 1
     - Egress ``d`` granted a piece in the previous cycle
   * - ``egr_stats_source[d]``
     - in
     - ``kntb_port_t``
     - Source of that piece (``d`` for the internal source)
   * - ``egr_stats_bytes[d]``
     - in
     - ``STATS_BYTES_W``
     - Payload bytes of that piece, zero for a TLP without data
   * - ``egr_stats_stall[d]``
     - in
     - ``NUM_PORTS``
     - Bit ``s``: the head of source ``s`` waited for the credits of ``d`` alone in the previous cycle
   * - ``regs_stats_rd_valid``
     - in
     - 1
     - Read request
   * - ``regs_stats_rd_req``
     - in
     - ``kntb_stats_rd_req_t``
     - Reader (hosts 0 to 3, management 4), pair, counter and word of the read
   * - ``stats_regs_rd_valid``
     - out
     - 1
     - Answer, exactly ``STATS_RD_LATENCY`` (3) cycles after the request
   * - ``stats_regs_rd_data``
     - out
     - 32
     - Counter word

Every input is registered on entry, and every output leaves a flop. The unit takes one request in every cycle and
has no ready signal. Each egress output is driven from a flop of its own slice, so a piece is counted two cycles
after its grant.

A counter is kept as two 24-bit halves, because a 48-bit add does not fit in one cycle. The lower half adds the
increment and registers its carry, and the upper half adds that carry one cycle later. The value of a counter is
therefore the upper half plus the pending carry, followed by the lower half, and a read adds the carry in its own
pipeline stage.

.. list-table:: Read pipeline
   :header-rows: 1

   * - Cycle
     - Step
   * - t
     - ``regs_stats_rd_valid`` and the request, registered at the end of the cycle
   * - t + 1
     - The counter is selected and its halves and pending carry are registered
   * - t + 2
     - The upper half and the carry are added. A read of the low word returns bits 31:0 and latches bits 47:32 for
       its reader. A read of the high word returns the latch of its reader.
   * - t + 3
     - ``stats_regs_rd_valid`` and ``stats_regs_rd_data``

A reader that reads the low word and then the high word of one counter gets one coherent 48-bit value, whatever
other readers do in between, because each reader has its own latch. The high word sits in bits 15:0 of the
answer, and bits 31:16 are zero. A read of the high word without an earlier read of the low word returns the
latch as it stands, which is zero after reset. Counting and reading never stall each other, and a read sees every
increment that was registered before its cycle t + 1.

The unit testbench (``dv/unit/stats``) drives random grants, byte counts and stall bits from four destinations
with random reads from all five readers, and compares every answer with counters and latches that the testbench
keeps itself. After each reset it presets the upper halves through the hierarchy, so that high-word reads see
nonzero values. The unit is reset once under traffic, with a read and a grant in the first cycle after release, and
a final run of 512-byte pieces on one pair carries the lower half into the upper half and bit 31 into the high word.


Containment
-----------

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

Containment unit
~~~~~~~~~~~~~~~~

``kntb_contain`` is one shared unit with a sequencer per port (``kntb_contain_seq``) and a purge arbiter. It
registers every input (the port event pins, ``egr_ctn_stall``, ``regs_ctn_release`` and the done vectors of
the sixteen units) and drives every output from a flop. Each receiving unit registers the ``ctn_*`` signals
again, so a change reaches the logic of a slice two cycles after the sequencer decides it.

A falling edge of ``ctl_ntb_link_up``, a rising edge of ``ctl_ntb_hot_reset`` or a pulse of ``ctl_ntb_flr``
is an event. The edges are taken between two registered samples, and both samples reset to the inactive level
(link down, hot reset high), so a level that is already present when ``rst_n`` is released is not an event.

.. list-table::
   :header-rows: 1

   * - State
     - Outputs of port x
     - Leaves when
   * - Idle
     - none
     - An event (fenced) or ``egr_ctn_stall[x]`` (blocked) arrives
   * - Settle
     - ``ctn_unavail[x]`` and ``ctn_fenced[x]`` or ``ctn_blocked[x]``
     - 16 cycles have passed, so every lookup in flight has seen ``ctn_unavail[x]``
   * - Request
     - as above
     - The arbiter grants the purge, in the next cycle
   * - Purge
     - ``ctn_purge[x]`` for one cycle with ``ctn_purge_fence[x]``, then as above
     - Every unit has returned its done bit for x
   * - Contained
     - as above, ``purge_done`` in the status, one ``ctn_regs_event[x]`` pulse, ``ntb_ctl_flr_done[x]`` when an
       FLR is part of the cause
     - ``regs_ctn_release[x]``

Purges of different ports run at the same time. The arbiter grants a port in the cycle after its sequencer
asks, whatever purges of other ports are open, so several bits of ``ctn_purge`` can be set in one cycle and a
bit can be set while other ports are still being purged. ``ctn_purge_fence[x]`` is set at the grant of x
(1 for a fence purge, 0 for a block purge) and keeps its value until the next grant of x.

Every unit answers the purge of x on bit x of its done vector (``cbuf_ctn_purge_done``,
``egr_ctn_purge_done``, ``trk_ctn_purge_done``, ``local_ctn_purge_done``), exactly once per pulse of
``ctn_purge[x]``, also when it has nothing to free. Bits for several ports can pulse in one cycle. The arbiter
keeps a mask of sixteen done bits per port, clears it at the grant and tells the sequencer of x that its purge
is complete when the mask of x is full. A sequencer asks again only after its open purge is complete, so no
unit sees a second pulse for x before it has answered the first. This is the case of a block purge followed
by a fence purge of the same port.

Each unit answers the purge of x within the time that a purge of x alone takes. A unit that walks a memory and
is already walking for other ports when x joins goes on walking and covers x by one full pass from the point
where x joined. The containment time of every port is therefore the time of its own purge, whatever the other
ports do.

The outcome of events that overlap, as the interface specification gives it, is decided in the sequencer:

- A further event on a fenced port adds its cause and starts nothing new. An FLR that arrives before the
  containment completes is answered by the one ``ntb_ctl_flr_done`` pulse at completion, and one that arrives
  after it is answered in the next cycle.
- An event on a blocked port fences it at once and clears ``ctn_blocked``. If the block purge has not been
  granted yet, the settle time starts again and a single purge with the fence follows. If it has been granted,
  a second purge with the fence follows once every unit has answered the first, and the port reports contained
  only after the second.
- A stall on a port that is already unavailable is ignored. A stall that is still present when a blocked port
  is released blocks it again, so the egress is expected to clear its stall score while its host is
  unavailable.
- A release is taken only in the contained state. A release that arrives earlier is ignored, and one that
  arrives in the same cycle as an event is ignored and the event is handled.

``kntb_contain_checker`` is bound to ``kntb_contain``. It keeps its own record, per port, of the done bits
since the last purge of that port and checks that a port reports contained only after all sixteen units
answered its purge, that a purge comes at least 16 cycles after the port became unavailable, that a port is
not purged again before its last purge was answered, that a unit answers each purge once and only while it is
open, that ``ctn_purge_fence[x]`` is stable while the purge of x is open, that fenced and blocked are
exclusive and imply unavailable, that ``ntb_ctl_flr_done`` and ``ctn_regs_event`` come only with
``purge_done``, and that a port becomes available again only after a release.

``kntb_containment_checker`` is bound to ``kntb_top`` and checks the outcome of a containment across the
buffers. From the purge pulse of port ``x`` until ``x`` is available again, no buffer accepts a queue, link
or synthesized completion toward ``x``. From a fence purge of ``x`` until the fence falls, buffer ``x``
accepts no posted write or request into a queue and nothing into its local queue, and once ``x`` reports
contained it accepts no enqueue operation at all. When ``x`` reports contained, every queue toward ``x``
in the other buffers is empty, and with the fence so are the posted, request and local queues of buffer
``x``. Eight cycles later, because a free reaches the credit accounting of the buffer a few cycles after
the done pulse of the unit that issued it, no posted write or completion toward ``x`` is charged in any
buffer, nothing of the posted and request classes is charged in buffer ``x``, and no descriptor that
buffer ``x`` held for a split read is still held. Requests toward ``x`` that were answered with CA stay
charged until the local unit sends the answer, so they are not checked.

Every cell buffer, egress, tracker and local unit answers a purge with its own done bit, the egresses drive
``egr_ctn_stall`` and the register file drives ``regs_ctn_release``. The purge work of each unit is described in
its own section.

The unit testbench ``kntb_contain_tb`` (file list ``dv/unit/contain/tb.f``) models the sixteen units, each
answering the purge of every port once after its own random delay, and keeps a reference model of every port's
state, cause, purges and pulses. It covers each event alone on every port with its release, events on two
ports in one cycle (both purges must be issued in the same cycle), a port whose event comes while another
port's purge is held open by a unit 500 cycles late (its purge must follow its settle time at once and it must
report contained first), a block purge and then a fence purge of one port while another port is purged (the
fence purge waits for the answers to the block purge only), a second and third event during settle and purge,
an FLR on a contained port, a release during the purge with one unit answering 400 cycles late, an event in
the cycle of a release and in the cycle after one, a stall block with its release, a stall still present at
release, an event during the settle time, the purge and the contained state of a block, and 300 rounds of
random events, stalls and releases.

Re-segmentation
---------------

Posted writes above the destination's Max Payload Size are split at payload offsets that are multiples of it, so
every piece starts on a cell boundary. Reads above the destination's Max Read Request Size leave as sub-requests,
and every sub-request but the last ends at an address aligned to that size. Completions above the requester's Max
Payload Size are cut so that every piece but the last ends on the requester's read completion boundary. The egress
does this as described in "Egress scheduler, ordering and re-segmentation". A completion for a later sub-request is
parked until the earlier ones have finished, an error status or timeout on any sub-request ends the original read
with one error completion covering every byte not yet sent and cancels the rest, and an off-boundary completion
tail is joined to the next completion of the same read.
