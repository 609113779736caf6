Kaveh-NTB architecture
======================

The bridge has four identical port slices and a register file shared by all of them. A slice holds the ingress, the
cell buffer, the egress with its re-segmentation and transmit stages, the non-posted tracker, the local unit and the
MSI-X queue of one port. Every TLP that a host sends is classified, translated and checked by its own ingress, stored
once in its own cell buffer, and later read out by the egress of its destination. The egress of port ``d`` reads the
cell buffers of the three other ports and the internal source of its own port. Tracker ``d`` holds the reads sent out
of egress ``d`` and is looked up by ingress ``d`` when host ``d`` answers them.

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

All logic runs on ``clk``. ``rst_n`` passes through the reset synchronizer (``kntb_reset_sync``), and its synchronized
copy resets every unit. Link down, hot reset and function-level reset are functional events handled by containment,
never hardware resets. Every type that crosses a unit boundary is defined in ``kntb_pkg``.

Units
-----

===========================================  ====================  =========
Unit                                         Module                Instances
===========================================  ====================  =========
Port ingress with translation and firewall   ``kntb_ingress``      4
Cell buffer and receive credits              ``kntb_cellbuf``      4
Egress scheduler, ordering, re-segmentation  ``kntb_egress``       4
Egress data side and transmit packer         ``kntb_egress_xmit``  4
Non-posted tracker                           ``kntb_tracker``      4
Local unit (BAR0 queue, built completions)   ``kntb_local``        4
MSI-X write queue                            ``kntb_msix``         4
Containment                                  ``kntb_contain``      1
Register file, doorbells, MSI-X tables       ``kntb_regs``         1
Statistics                                   ``kntb_stats``        1
===========================================  ====================  =========

The modules below each top module are named in its section. SECDED coding uses the generic Hamming encoder and decoder
``kntb_secded_enc`` and ``kntb_secded_dec``, and every array above 4,096 bits sits behind the RAM wrappers
``kntb_ram_sp`` and ``kntb_ram_1r1w``.

Unit boundaries
---------------

The four slices are placed apart. Every signal between two slices, or between a slice and a shared unit, leaves a flop
on one side and enters a flop on the other, and no request is granted in the same cycle across such a boundary. A
client that reads a buffer in another slice does so with registered requests, a fixed return latency and slots that it
counts itself. Within a unit, a grant or decision selects among values precomputed from registers wherever the clock
leaves no room for an add after it.

Ordering
--------

Each ingress keeps a posted sequence counter of ``SEQ_W`` (10) bits per destination. A posted write takes the next
value as its stamp. A read or completion takes the counter's current value, which is the sequence of the last posted
write it must not pass. The egress of ``d`` counts, per source ``q``, the posted writes retired. A stamp ``s`` is
unmet only while ``0 < (s - retired) <= (enqueued - retired)`` modulo 2^10. A stamp older than every outstanding
posted write is met however long it waited. A completion with Relaxed Ordering set is marked order-free and never
waits.

With ID-based ordering the stamp is the sequence of the last posted write toward that destination from the same
requester ID (the completer ID for a completion). It comes from a table of ``IDO_TABLE_ENTRIES`` (4) IDs per
destination. An ID not in the table takes the table's floor, which is raised to the counter value whenever an entry is
evicted. A miss is never unsafe.

An internal TLP (register-read, UR and CA completions of the local unit, MSI-X writes) carries one stamp per peer,
taken from the enqueue counts of every peer toward its port when it was built, and waits until each is met. This
places an MSI-X write behind every posted write that preceded the register write that raised it. A CA that stands in
for the answer of an unavailable peer x takes the enqueue count of x alone. Its stamp for every other peer is that
peer's retire count, which lies outside the outstanding window and is met at once. It may also pass MSI-X writes, which
are posted writes of the bridge and not of x.

The rules for purges, split reads, the internal source and the counter width were model checked before the RTL was
written. They are given, with the cases that the models found, in "Ordering and containment rules". The outcomes at
the ports are those of the interface specification, section Ordering.

Port ingress
------------

The ingress of a port (``kntb_ingress``) takes every receive beat of its controller, writes the payload into its own
cell buffer and decides for each TLP where its descriptor goes. It is split into a receive stage
(``kntb_ingress_rx``), a header queue (``kntb_ingress_hdrq``) and a lookup pipeline (``kntb_ingress_lookup``) that
holds the translation (``kntb_xlate``), the requester-ID firewall (``kntb_firewall``), the ordering stamps
(``kntb_ingress_order``) and the outcome decision of stage 4 (``kntb_ingress_decide``). The decision is combinational
and reads the registered stage 4 contents, the head of the tracker result queue and the registered containment levels.
``kntb_ingress_checker`` is bound to ``kntb_ingress``.

Receive stage
~~~~~~~~~~~~~

The receive side has no ready signal. The stage accepts a beat in every cycle. The beat is registered once and then
split into the TLPs it carries. A TLP that starts at byte 0 fills its cells beat by beat. A TLP that starts at byte 32
has its payload shifted down by 32 bytes, with the upper half of each beat held and joined to the lower half of the
next one. One beat completes at most two cells, which are written in payload order on ``ing_cbuf_cell_wr_valid`` slot
0 first, taking ``cbuf_ing_cell_alloc_ptr[0]`` and then ``[1]``. The pointers are recorded in the cell list of the
TLP.

The arrival of each header is reported on ``ing_cbuf_arrival_*`` in the cycle of its sop beat, with the data credits of
``data_credits()`` for a TLP with data. These are nine bits wide, because a TLP of 1,024 DWs takes 256. A TLP is pushed
into the header queue in the cycle its last cell is written, or in the cycle after its sop beat was registered when it
carries no data. Up to two TLPs are pushed per cycle, in arrival order. A TLP whose payload is larger than 512 bytes is
malformed. Only its first eight cells are written, its later beats are absorbed, and it is dropped with
``ERR_MALFORMED`` and no completion.

While ``ctn_ing_fenced`` is high every beat is ignored. A TLP that was partly received when the fence rose is pushed
once, with the cells it has and its ``discard`` flag set, so that the lookup frees them. After the fence falls the
stage has no open TLP. The rest of a TLP that began during the fence is ignored.

Header queue
~~~~~~~~~~~~

The header queue holds ``HDR_QUEUE_DEPTH`` (64) entries in two one-read one-write RAMs of 32 entries, one for even and
one for odd entries. Two pushes in one cycle land in different RAMs. An entry holds the header, BAR-hit flags, cell
list, cell count, the first 64 payload bits and the malformed flag. The cell buffer keeps at most 64 headers in
flight, which keeps the queue from overflowing. The head is read again in every cycle it waits.

Lookup pipeline
~~~~~~~~~~~~~~~

The lookup takes one header per cycle through four stages and an output register.

=====  =============================================================================================================
Stage  Work
=====  =============================================================================================================
1      Header queue RAM output. Classification by type and BAR hit (BAR0, BAR2, BAR4 in that order), firewall
       compare of all 32 entries, 4 KB crossing of the request, segment index and segment RAM read, tracker lookup
       of a completion
2      Segment RAM output. Translated address, peer and translation check, partition check
3      Destination aperture compare, in an upper and a lower half of the page number
4      Aperture result, outcome, descriptor, ordering stamp, tracker result of a completion
5      Enqueue and drop requests to the cell buffer, error event
=====  =============================================================================================================

Translation ORs the base, with the bits below the window cleared, into the offset. A request whose last byte lies in
another slot or segment is found without an adder, because windows are 4 KB or larger and a request spans at most two
4 KB pages. Every stage advances when the stage after it is empty or advancing. Stage 4 waits for the cell buffer to
accept both its requests and, for a completion, for its tracker result. Back-to-back headers leave at one per cycle
while the buffer is ready.

The tracker results arrive in one ordered stream with the tracker's own operations. An operation at the head of the
stream takes the output register in place of stage 4 and becomes an ``ENQ_LINK``, ``ENQ_FREE`` or ``ENQ_SYNTH`` toward
queue [source][CPL]. A tracker error completion is stamped like a completion toward its requester and is taken only
while ``cbuf_ing_synth_ready`` is set, which the tracker's count of built completions keeps set for every one it
emits (section "Built completions" of the tracker). A completion with a hold result becomes an ``ENQ_HOLD``, and the descriptor index that the
buffer returns goes back to the tracker with the entry. The descriptor of a matched or built completion carries the
tracker entry of the result in ``trk_entry`` (which indexes the tail store of the egress) and the entry of the first
sub-request of its read in ``trk_first`` (which names the read in the egress marks).

``ing_trk_lookup_idle`` tells the tracker that no completion is left to look up. The ingress counts the completions
pushed into the header queue whose lookup has not been sent (malformed ones and those cut by the fence are not
counted, because they get no lookup), and a lookup taken by the tracker lowers the count. The flop is set in the cycle
after one in which the receive stage took no beat, held none and had no open TLP, nothing was pushed into the header
queue and the count came to zero. Requests behind the last completion may then still wait in the header queue or at
the drop port. While the port is fenced nothing enters the ingress, so once set the flag stays set until the fence
falls.

Every descriptor also carries the epoch of the ingress in ``contain_epoch``. The epoch is one flop that toggles when
``ctn_lookup_fenced`` falls, that is at every release of the port from a fence, and it leaves the ingress as
``ing_egr_contain_epoch`` toward the egress of every port.

The cell writes of a TLP come two cycles after its last beat, and its enqueue or drop request eight cycles after it
when nothing stalls. At most eight tracker results wait (four lookup results and four tracker operations), and stage 4
raises at most one error event per cycle, with the received header.

Outcomes
~~~~~~~~

The outcome of each TLP follows the interface specification, section Outcome of every received TLP. Every header ends
in exactly one enqueue or one drop with ``ing_cbuf_drop_cells_only`` low. Three kinds of TLP also free their cells
with a separate drop with ``ing_cbuf_drop_cells_only`` high, in the same or a later cycle than their enqueue:

* a BAR0 write, whose one or two payload DWs travel in the low 64 bits of ``desc.cells``;
* a rejected non-posted request with data (an I/O or configuration write), whose local descriptor has no cells;
* a completion whose tracker result has ``malformed`` set, which is queued or held as the tracker says but as a Cpl
  with status CA, length 0 and no cells, and reported with ``ERR_MALFORMED``.

The next header reaches the output register only after both requests of the previous one were accepted.

Containment changes the outcome in stage 4, from ``ctn_ing_unavail``, ``ctn_ing_blocked`` and ``ctn_ing_fenced``
registered at the ingress input. The rules are applied in this order.

1. A header with the discard flag, and while fenced every header other than a completion, is dropped with its cells
   and no error event. A header with the discard flag takes the malformed route in stage 1, and a completion cut by
   the fence is never looked up. A completion received whole before the fence is looked up and queued as usual. It
   has ``behind_fence_drop`` set when Relaxed Ordering is clear and the fence has already dropped a posted write
   toward its requester that would have been queued, because its stamp does not cover that write. One whose entry
   the purge has already released is dropped without an error event.
2. While blocked, a non-posted request of the port's own host is dropped with its cells and no error event.
3. A TLP that would be queued toward an unavailable peer gets ``ERR_UNAVAILABLE``. A non-posted request goes to the
   local queue as ``LOCAL_REJECT_CA`` with its original address, keeping ``peer_port``. A posted write or completion
   is dropped with its cells, and neither posted counter counts a dropped write.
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
destination. ``ing_egr_posted_enq_seq`` is a second counter per destination that advances when the cell buffer accepts
the posted write. It never runs ahead of the queue. The egress, local unit and MSI-X queue of the destination take
their enqueue counts from it. A completion with Relaxed Ordering set has ``order_free`` set. The ID-based table keys a
non-posted request by its requester ID and a completion by its completer ID. Every posted write updates its ID's entry
or replaces one in round-robin order, and a replaced entry raises the floor to the counter value before the write.

Lookup state changes
~~~~~~~~~~~~~~~~~~~~

A TLP is looked up once. It takes the segment entry, window and firewall state of the cycle it leaves stage 1 or stage
2, and keeps its translation however long it waits afterwards.

A BAR0 write of one or two DWs into page ``BAR0_LOOKUP_PAGE`` is counted when it leaves stage 1. While the count is
not zero no header leaves stage 1, and each pulse of ``regs_ing_lookup_commit`` lowers it by one. The host's next TLP
sees the new entry. The register file must pulse the commit once for every such write it receives, also for a write
that a lock bit ignores, or the port stays held. While the port is fenced the count is held at zero, because a counted
write may be dropped by the fence or freed by the purge and would never commit, and a later commit is ignored. A
segment write on ``regs_ing_seg_wr`` to the entry being read in the same cycle is forwarded to the read.

Segment read-back
~~~~~~~~~~~~~~~~~

A pulse of ``regs_ing_seg_rd_req`` with an index starts one read-back, answered by a one-cycle pulse of
``ing_regs_seg_rd_valid`` with the entry. The register file starts no other read-back before the answer. The read uses
a cycle in which the lookup does not read the segment RAM. After more than 8 cycles of waiting, stage 1 is held for
one cycle to give it the port, unless stage 2 holds a BAR4 request that is reading its entry again.

Cell buffer
-----------

Each port has one cell buffer (``kntb_cellbuf``). It stores the payload of every TLP its ingress receives in 64-byte
cells, keeps one descriptor per TLP in linked-list queues per destination and class, serves its clients over a
registered link, and returns receive credits to its controller as cells and descriptors free. Client ``c`` of buffer
``q`` is egress ``c`` for ``c != q`` and local unit ``q`` for ``c == q``. The banks and reads are in
``kntb_cellbuf_cells``, the bank free lists in ``kntb_cellbuf_alloc``, the client request queues in
``kntb_cellbuf_request_queue``, the descriptor store and enqueue stages in ``kntb_cellbuf_queues`` with
``kntb_cellbuf_pending``, ``kntb_cellbuf_return`` and ``kntb_cellbuf_desc_free``, the linked lists and pop
arbitration in ``kntb_cellbuf_lists``, the descriptor charges in ``kntb_cellbuf_release``, the purge walk in
``kntb_cellbuf_purge`` and the credits in ``kntb_cellbuf_credit``. Constants and types are in ``kntb_cellbuf_pkg``.

Cells
~~~~~

The 512 cells are held in four single-port banks of 128 words. A cell pointer is ``{bank, row}`` with the bank in the
two upper bits. Every 64-bit word of a cell carries a (72,64) SECDED code. A bank word is 576 bits, with word ``i`` of
the cell in bits ``72i+71:72i`` (data in the low 64 bits, then seven Hamming bits and the overall parity bit).

Each bank has its own free list, a 128-entry FIFO in flops that takes two pushes and two pops per cycle and is filled
with every row in 128 cycles after reset. The allocator keeps two pre-allocated pointers. Slot 0 always holds the
pointer whose bank has the most free cells, and the two slots are in different banks whenever two banks have free
cells. A slot used by the ingress is refilled in the same cycle from the fullest bank other than the bank of the slot
that was kept. Banks are ranked by their free counts, lower bank first on a tie. The change of a count in a cycle is
decoded one-hot per bank, and each pairwise flag is picked from its nine precomputed spreads with an and-or on the
decoded spread of the two banks. While the free lists are filled after reset, the flags are compared on the fill count
alone, which does not include the pops, so no timing path runs from the write valids through the count add to a
compare.

Writes are registered, encoded and written in the following cycle. A write goes straight to its bank unless the bank
is already written in that cycle, in which case it enters the write queue of eight entries. Which bank is written from
which source is planned one cycle ahead, from the write queue, the pointers the ingress writes and the reads expected
in the next cycle. The queue head is written first in every cycle, ahead of new writes to the same bank. While the
write queue holds fewer than two entries, a new write whose bank a read head wants goes to the queue instead, and the
queue head gives way to such a read once before it is written, so that a read does not lose its bank in every cycle in
which the allocation follows the reads.

Reads yield to every write. The head of every client's read queue competes for its bank, and up to three reads are
granted per cycle, one per bank that is not written. Among clients that want the same bank the one nearest a rotating
first position wins, and the position advances every cycle. A granted read frees its cell, which reaches the free list
one cycle later. A read with ``egr_cbuf_rd_keep`` set returns the same data and leaves the cell allocated. Every cell
must be read exactly once without keep, and no read may follow that one. Data is decoded in the cycle after the bank
read and registered per client, with ``cbuf_egr_rd_uncorrectable`` set when any of the eight words was uncorrectable.

An injection request (``regs_cbuf_ecc_inject``) arms a register in the write stage. The first cell that the ingress
writes on slot 0 while it is armed takes the hit, its word inverted at the named bits after the encoder, and
``cbuf_regs_ecc_inject_done`` pulses from a flop in the cycle after that write.

Client link
~~~~~~~~~~~

Each client has a pop port (``egr_cbuf_pop_*``, answered on ``cbuf_egr_desc_*``), a cell read port (``egr_cbuf_rd_*``
with ``keep``, answered on ``cbuf_egr_rd_*`` with the data corrected and an uncorrectable flag), a free port
(``egr_cbuf_free_*`` with ``answer``, ``cells`` and ``lead``, one per cycle and without handshake), a credit pulse per
port (``cbuf_egr_pop_credit``, ``cbuf_egr_rd_credit``) and the queue hint ``cbuf_egr_voq_nonempty``, which shows the
queues one cycle late. The own-port client sends no cell reads.

Every client request enters an input register and then a queue of its own, ``CBUF_POP_SLOTS`` (4) pops or
``CBUF_RD_SLOTS`` (8) cell reads per client. The client starts with that many slots, spends one per request and gets
one back with every credit pulse, which comes in the cycle after the request is granted, and the queue never
overflows. Requests of one client are granted in order and every answer has a fixed delay after its grant, two cycles.
A pop that meets no other is answered three cycles after it was sent and a read four cycles after. A pop of an empty
queue is answered with ``empty`` set, and correctness never depends on the hint. One pop is granted per cycle, which
the three egress ports share, and a read is granted in every cycle in which its bank is neither written nor won by
another client.

Frees are registered on entry. A freed index is back in the free list, and its charges are released, in the third
cycle after the free. A client must free a descriptor only after the read credit of its last cell read has come back.
A free with ``answer`` set marks the descriptor answered and queues it for a relink into the local queue, where its
next pop returns it with ``local_kind`` set to ``LOCAL_REJECT_CA``. Relinks wait in a vector of one bit per descriptor
and are linked one per cycle, ahead of the enqueues. Only non-posted requests without data may be answered, and an
answered descriptor stays charged to its destination and class until the local unit frees it.

A client that drops a descriptor without reading its cells frees it with ``cells`` set, and ``answer`` must then be
clear. Every cell of such a descriptor must still be allocated. The free waits in a vector of one bit per descriptor
until the store read port is free, its cell list is then read and handed to the cell release. The cells are free some
cycles later, one per cycle.

A free with ``egr_cbuf_free_lead`` not zero is a partial free. It gives back the first ``lead`` payload cells of a
descriptor that the client keeps, and leaves the descriptor and its other cells held. ``answer`` and ``cells`` must be
clear with it, ``lead`` must be below the cell count of the descriptor, and the own-port client always sends zero. Only
egress clients send partial frees, for completion descriptors that hold a tail, and only after the read credits of
every read of those cells have come back. A partial free waits in a vector of one bit per descriptor like a free with
cells, and the buffer records ``lead`` for the descriptor. When the store read port is free, the cell list is read and
its first ``lead`` cells are handed to the cell release. In the same cycle the class and destination charges of those
cells are released on the release port of the buffer's own frees, which that read leaves unused. The descriptor charge
stays, and the cell count of the descriptor is lowered by ``lead``. A later free with cells hands only the cells after
the first ``lead`` to the release, and a later free without cells releases the charges of those cells alone. The
release list keeps the cells of the descriptor in place and starts at the first cell it still owns, so no shift
follows the descriptor decoder.

Partial frees are read ahead of frees with cells, because a free of the same descriptor can reach the buffer while its
partial free still waits. A free without cells of a descriptor whose partial free is still open waits in a third
vector behind it and takes the read port only to keep that order, because it must release the charges of the kept
cells alone and must not return the descriptor while its leading cells are still owned. The checker asserts that the
cell list released for a partial free is exactly the first ``lead`` cells of the descriptor and that a later free with
cells releases exactly the kept cells (``a_partial_free_leading``), and that every cell owned by a partly freed
descriptor is one of its kept cells (``a_partial_owns_kept``).

Descriptors and queues
~~~~~~~~~~~~~~~~~~~~~~

The 256 descriptors are stored in a one-read one-write RAM of 256 x 256 bits, the 225-bit ``kntb_desc_t`` with a
SECDED code of nine bits. There are twelve queues ``[destination][class]``, and queue ``[own port][posted]`` is the
local queue (``LOCAL_QUEUE_CLASS``). Pointers, links and nonempty flags are flops, and every link carries a parity
bit. Descriptor indexes come from a free FIFO that takes one pop and up to five pushes per cycle, one per client and
one from the buffer.

The store read port serves, in order of priority, the purge walk, the cell read of an ``ENQ_FREE``, the cell read of a
client partial free, the cell read of a client free with cells, and the client pops, which are granted round robin, one
per cycle. An ``ENQ_FREE`` takes the port only in a cycle in which the walk neither steps nor stepped in the cycle
before. A corrected descriptor error is counted. An uncorrectable descriptor error or a link parity error is fatal,
and the buffer stops granting credits until the global reset and reports ``ERR_ECC_UNCORR``.

Drops, client frees with cells and the descriptors that the buffer frees itself hand their cells to one cell release
that frees one cell per cycle. The release holds three lists: the cells of one drop, the cells of one ``ENQ_FREE``, and
the cells of one other descriptor freed by the buffer (walked, or freed by a client). The drop list takes turns cycle by
cycle with the two others, and the ``ENQ_FREE`` list takes turns with the third in the cycles they get. While the own
port is fenced the order is strict instead: the drop list first, then the ``ENQ_FREE`` list, then the third. The fence
walk of the own tracker waits for a completion held behind the drops and for the ``ENQ_FREE`` operations it sends, and
under the fence both are bounded, because the fenced ingress drops only the cells it held at the fence and no
completion is held after it. Each list except the drop list has a second list waiting in a register, which is taken
in the cycle the last cell of the list before it is freed, so ``cbuf_ing_drop_ready`` can stay low for up to 15 cycles.
A descriptor without cells frees its descriptor without entering the release, and a local-queue descriptor has
returned its payload cells with a cells-only drop.

Because the walk steps only when the list of the descriptor before it has been taken, it leaves the read port free
in most cycles while it frees descriptors with cells, and an ``ENQ_FREE`` then waits for at most one step of the walk
(two cycles) before it reads its descriptor. Consecutive ``ENQ_FREE`` operations are taken one every
``max(2, cells)`` cycles plus such a step while the own port is fenced, and their cells take up to two cycles each
otherwise, four while the ingress also drops. A walk of descriptors without cells steps every other cycle and holds
an ``ENQ_FREE`` until those lists are walked, two cycles per descriptor.

Enqueue operations
~~~~~~~~~~~~~~~~~~

The enqueue port takes one operation per cycle, in lookup order, through two stages. The first takes a descriptor
index where the operation needs one. The second waits until every cell write that was in the write queue when the
operation entered has reached its bank, then writes the store, links the descriptor or reads it for a free.

.. table:: Enqueue operations

   =============  ===========================  ==========  ===========================  ===========================
   Operation      Index                        Header end  Result                       Charged to
   =============  ===========================  ==========  ===========================  ===========================
   ``ENQ_QUEUE``  taken                        yes         stored and linked into       its class and destination
                                                           ``[dest][class]``
   ``ENQ_HOLD``   taken, given on              yes         stored, linked into no       split-read pool
                  ``cbuf_ing_enq_idx``                     queue
   ``ENQ_LINK``   named                        no          the held descriptor is       unchanged
                                                           linked at the tail of
                                                           ``[dest][CLS_CPL]``
   ``ENQ_FREE``   named                        no          the held descriptor is       released
                                                           freed with its cells
   ``ENQ_SYNTH``  taken                        no          stored and linked at the     descriptors kept for built
                                                           tail of ``[dest][CLS_CPL]``  completions
   =============  ===========================  ==========  ===========================  ===========================

A header end releases the arrival charge of the TLP, and the credits of a held completion come back as if it had been
dropped. Sixteen descriptors (``SYNTH_DESCS``) are kept for built completions and are not offered as receive credits.
``cbuf_ing_synth_ready`` is set while fewer than sixteen are in use, counting one accepted in the same cycle. A built
completion carries no data. The tracker of the same port shares the sixteen out among the requesters and counts them
itself, from ``cbuf_trk_synth_release`` and ``cbuf_trk_synth_dest`` (the registered release of each freed built
completion and its destination) and ``cbuf_trk_synth_discard`` (one pulse per discarded ``ENQ_SYNTH``, from a flop).

An ``ENQ_SYNTH`` toward a port whose bit of ``ctn_unavail`` (registered on entry) is set is accepted in any cycle,
without waiting for the enqueue stages. It takes no descriptor and is discarded, because its requester will never take
it. The ingress skips built completions toward unavailable ports, so this arises only for one that it sent earlier and
that was still waiting at the enqueue port, for example behind ``ENQ_FREE`` operations that wait for a purge walk.

``cbuf_ctn_enq_busy`` is set, from a flop, in the cycle after one in which the enqueue port offers an operation or
either stage holds one. The containment unit holds a fence release of the own port while it is set (section
Containment unit).

Split-read pool
~~~~~~~~~~~~~~~

The split-read pool (``split_pool`` cells) is set apart from the credit pool. The egress of the same port takes cells
from it for a sub-request (``egr_cbuf_split_take_valid``, ``egr_cbuf_split_take_cells``, registered, one cycle after
the grant), and must not take more than ``cbuf_egr_split_room``, which already counts a take of the cycle before. The
tracker gives back what held descriptors did not use (``trk_cbuf_split_return_*``). The cells of a held descriptor
stay taken until it is freed, by ``ENQ_FREE`` or by the client that sends it after ``ENQ_LINK``. A held descriptor
counts neither against its class nor against the destination cap. Because every held completion carries at least one
cell, the pool also keeps one descriptor for each of its cells out of the receive credits.

The register file holds ``split_pool`` at or below ``SPLIT_POOL_MAX`` (172), the largest pool that an idle buffer
can back while its host still holds every credit it may have been granted. The register manual derives the figure
(section Per-port management registers). A reserve raised above the charge of its class in that derivation lowers
the usable pool by the same amount, which the register manual leaves to management. At 172 the classes can be charged
68 descriptors, and the posted class can hold at most 36 of them, the 68 less the reserves of the two other classes.

Receive credits
~~~~~~~~~~~~~~~

The buffer tracks, per class, the header and data credits it has granted and not yet seen consumed, the headers that
have arrived and not yet ended, and the cells and descriptors held by queued descriptors. A class is charged for its
cells and descriptor at arrival. The charge moves to the descriptor at the enqueue and is released when the header is
dropped or held or its descriptor is freed. The accounting relies on these rules of the ingress:

* enqueues, holds and header-ending drops come in arrival order, at most one in a cycle;
* a header never ends in its arrival cycle;
* the ingress writes exactly ``min(ceil(data_credits/4), 8)`` cells for every TLP that the fence does not cut short,
  which is the cell charge of its arrival, and the header drop of a TLP that the fence cuts short carries the cells it
  wrote;
* a header with data enters the header queue only with the last cell of its TLP or with the cut of the fence (see
  "Receive stage"), so its enqueue or drop always comes after every cell it carries has been written;
* ``ing_cbuf_cell_wr_valid[1]`` is only asserted together with ``ing_cbuf_cell_wr_valid[0]``.

The cells that an arrived header still owes are its charge less the cells written. When a header drop releases its
arrival charge, the part of the charge beyond the cells that the drop carries is no longer owed. The drop of a TLP
that the fence did not cut short carries its whole charge, so cells are given up in this way only for a TLP cut short
by the fence, and they are the cells that it never wrote.

Outstanding credits of ``h`` headers and ``d`` data credits can bring at most ``min(h + floor(d/4), d, 8h)`` cells,
because every TLP with data takes one header, at least one data credit and at most eight cells. Granting ``a`` more
headers adds at most ``min(8a, a + floor(d/4))`` cells to this bound, and ``b`` more data credits add at most ``b``.
Credits of a class are granted only while all of the following hold after the grant:

* the sum over the classes of the larger of their use and their reserve stays within the cell pool (512 cells less the
  split-read pool) and within the descriptor pool (256 descriptors less the 16 kept for built completions and one for
  every cell of the split-read pool);
* headers in flight plus outstanding header credits stay within ``HDR_QUEUE_DEPTH`` (64);
* the cells the outstanding credits can still bring stay within the bank balance limit;
* no destination that has TLPs of the class queued holds more cells than its cap.

.. table:: Outstanding credit limits per class

   ====================================================  ==============  ====================================
   Class                                                 Header credits  Data credits
   ====================================================  ==============  ====================================
   Posted (``OUT_HDR_MAX_P``, ``OUT_CELL_MAX``)          24              96 cells (up to 387 data credits)
   Non-posted (``OUT_HDR_MAX_NP``, ``OUT_CELL_MAX_NP``)  8               4 cells (up to 19 data credits)
   Completion (``OUT_HDR_MAX_CPL``, ``OUT_CELL_MAX``)    28              96 cells (up to 387 data credits)
   ====================================================  ==============  ====================================

The limits let one class receive one beat per cycle of 256-byte and 512-byte TLPs when credits take up to 64 cycles to
reach the controller and be used. Completions get the most headers, because 64-byte completions need one header per
cycle. The header limits add up to 60, which leaves four headers of the header queue for TLPs in flight.

The room of every class is computed by a pipeline of nine registered stages. The decision grants one class per cycle,
round robin over the classes whose grant fits, at most 12 headers and 64 data credits at a time. The grant register
is duplicated, one copy driving ``ntb_ctl_rx_credit`` and one the accounting, to keep the port load off the adders of
the accounting. A grant reaches the accounting state one cycle after its decision, and the stages work on state that is ten decisions old. A class that
was granted is therefore not granted again for ten cycles, and the decision keeps the worst-case cells and headers of
the last grant of every class while its hold runs, granting a class only when the sums over the held grants fit the
margins of its candidate. Arrivals and frees only lower the use, which makes stale stages conservative. A destination
over its cap stops the credits of the class after at most 13 cycles.

No credits are granted before both free lists are built (256 cycles after reset), after a fatal error or while the
port is fenced. When the fence falls the outstanding credits are void, because the controller starts again from zero.
The outstanding counts are therefore cleared and credits are granted again from the state the buffer holds.

A configuration field left at zero is taken as its reset value: 32 cells for ``cell_reserve``, 16 descriptors for
``desc_reserve``, 256 cells for ``dest_cap`` and no split-read pool.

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

.. table:: Queues walked by the purge of port x

   ====================  ============================================  ============================================
   Buffer                Queues freed                                  Queues answered
   ====================  ============================================  ============================================
   ``q != x``            ``[x][P]``, ``[x][CPL]``                      ``[x][NP]``, relinked into the local queue
                                                                       as ``LOCAL_REJECT_CA``
   ``x``, with fence     ``[d][P]`` and ``[d][NP]`` of every ``d !=    none
                         x``, and the local queue
   ``x``, without fence  ``[d][NP]`` of every ``d != x``               none
   ====================  ============================================  ============================================

A queue still detached for an earlier purge is not detached again when another port names it, and counts for both
ports. Whether a list is answered or freed is kept per queue. When buffer ``q`` is purged itself, ``[x][NP]`` is
freed, also if it was detached for ``x`` earlier or is detached for ``x`` later while ``q`` is still unavailable,
because its requester has been reset or blocked.

The fence pulse of a port whose block purge is still open is taken as a second purge of that port. It detaches the
queues that the fence names and that are not detached already, and the walk covers them by one pass from where the
cursor stands. When the block purge is still being walked, the buffer answers both pulses, in two cycles, once the
lists of the fence are walked and drained. When the block purge is already draining, its answer comes first.

The walk cursor goes round the twelve queues without stopping and stays on a queue while its list is live. The walk
frees or answers the list under the cursor, one descriptor at a time, ahead of every client pop. A port that joins is
covered by one full pass from where the cursor stands. The walk steps at most every other cycle, because the link
after a walked descriptor is read in the cycle after the step. Client frees with cells share the store read port and
the waiting register with the walk, and the walk comes first on both. An ``ENQ_FREE`` has its own waiting register
and list in the release and shares the read port and the release with the walk as described under "Descriptors and
queues". Every posted write freed toward ``d`` is reported on
``cbuf_egr_purged_posted[d]`` one cycle after it is freed, and every BAR0 request freed from the local queue on
``cbuf_regs_bar0_drop``.

A pass over lists of ``D`` descriptors that hold ``C`` cells takes at most ``2 x max(D, C) + 32`` cycles from the
purge pulse to the done pulse, whatever the ingress drops and whatever number of ports the lists belong to, plus one
cycle for each cell that the ingress drops while the own port is fenced (at most 256 per fence). The 32
cycles cover the registered pulse, the detach, the cursor reaching the first list, the last list in the release and
the drain. A client free with cells that reaches the release while a port drains counts in ``D`` and ``C`` as well,
as does every ``ENQ_FREE`` that reaches the release while the walk is open and every TLP that joins a list of the walk
(see below). An ``ENQ_FREE`` frees a held completion, so these add at most the descriptors and cells held for the
split-read pool (172 cells) and those of completions held while the walk runs. A list started after the cursor has
passed its queue waits at most one more turn of the cursor (12 cycles), and a port that such a join sends back from its
drain takes 12 cycles more.

Port ``x`` is walked once none of the lists it named is live. The walk then takes no step for ``x`` until the
descriptors, answers and cells in flight have drained, and bit ``x`` of ``cbuf_ctn_purge_done`` pulses. The drain can
end while other ports are still being walked, so the answer to ``x`` does not wait for their lists. A list of ``x``
that becomes live again during the drain sends ``x`` back to the walk.

The unavailability of ``x`` and the fence of its ingress keep new TLPs out of the queues walked for ``x``, but not a TLP
whose enqueue was decided before ``x`` became unavailable. Such a TLP can reach the links later than the 16 cycles of
the settle time, because it waits at the enqueue port or in the two enqueue stages behind ``ENQ_FREE`` operations,
which share the read port and the release with the walk. A purge therefore keeps the queues it detached closed from
the cycle after the detach until the registered ``ctn_unavail[x]`` falls. A purge of the buffer's own port closes the
queues it detached in the same way. A link of the enqueue path into a closed queue never reaches the live queue. It
is appended to the list that the walk holds for that queue, or
starts a new list there when the walk has already passed. The walk answers a read in such a list unless a purge of
the buffer's own port also closed the queue, and frees every other descriptor. Because the cursor goes
round without stopping, the new list is walked within one pass, also when ``x`` has already been answered. The walk
takes no step in a cycle that appends to the list under the cursor, so the tail it compares against is never the one
being replaced. The join is found from the enqueue stage alone, apart from the store read port that the walk shares, so
the yield forms no combinational loop.

Whether the reads of a list are answered or freed is decided once for the list. A non-posted queue that a purge of the
buffer's own port closed can stay closed by the purge of its destination after the own port is released, while
the walk still holds a list of freed reads for it. A read that links in that state must be answered, so it waits in the
second enqueue stage until the walk has finished that list, and then starts a new one. The waiting read is not a link
into the list, neither for the join nor for the yield of the walk, so the walk goes on stepping through the list and
the wait ends with it. The wait is therefore bounded by the length of that list, and the link toward ``x`` keeps ``x``
from counting as walked in the meantime.

The closed queues alone do not cover a short purge of ``x`` during a long walk of another port, because ``x`` can be
answered and released, and its queues reopened, while the late TLP still waits behind an ``ENQ_FREE``. Port ``x``
therefore counts as walked only while neither the enqueue port nor an enqueue stage holds a link toward ``x``
(``ENQ_QUEUE``, ``ENQ_LINK``, or an ``ENQ_SYNTH`` that is not discarded), as registered in the cycle before. The
ingress decides nothing toward an unavailable port, so every such link was decided before ``x`` became unavailable. It
joins a closed list when it reaches the links, and the walk frees or answers it before ``x`` is answered. The
``ENQ_FREE`` operations ahead of it wait only for the walk, so the purge of ``x`` is answered at the latest shortly
after the lists of the other purges are walked. A block purge of the buffer's own port is not held in this way,
because it leaves
the local queue open and its blocked host can still send BAR0 requests toward it.

Answered reads are the other source of late links. They wait a few cycles for the link port before they are linked
into the local queue, so when buffer ``x`` is fenced while the walk of another port answers the reads of host ``x``,
some answers arrive after the local queue was detached. A peer egress can also answer a read of host ``x`` that it
popped before the fence at any time before ``x`` is released. From the detach cycle of the fence purge of the buffer's
own port until its done pulse, or until the registered ``ctn_unavail[x]`` falls when that is later, every answer
toward the local queue is therefore freed like a client free with cells. The drain of that purge also waits for the
answers already waiting.

``kntb_cellbuf_queue_checker`` asserts (``a_purged_queue_stays_empty``) that from the third cycle after the pulse of ``x``
and while ``ctn_unavail[x]`` is set, ``cbuf_egr_voq_nonempty`` shows no queue that the purge walked. It also asserts
(``a_read_join_outcome``) that a read joining a live list of the walk is answered or freed as the closure of its queue
in that cycle requires.

Egress scheduler, ordering and re-segmentation
----------------------------------------------

The egress of port ``d`` is split into a scheduler side (``kntb_egress`` and the modules below) and a data side
(``kntb_egress_xmit``). The scheduler side chooses one piece per cycle among four sources, the three peer buffers and
the internal source of port ``d``, and hands it with its final header to the data side, which reads the cells,
transmits the piece and frees the descriptor.

=================================  =================================================================================
Module                             Function
=================================  =================================================================================
``kntb_egress_heads``              prefetch and current piece of every peer source
``kntb_egress_prefetch``           head descriptors of one peer source, twelve per class
``kntb_egress_prefetch_internal``  internal candidate, from the completion queue or the MSI-X queue
``kntb_order``                     retire counters and the stamp window check
``kntb_reseg_piece``               current piece of one head, with ``kntb_reseg_cpl`` and its tail store
                                   ``kntb_reseg_tail`` for completions
``kntb_sched``                     credits, token buckets and deficit round robin
``kntb_egress_alloc``              registered tracker offer, tracker allocation and split-pool take
``kntb_egress_output``             issue stage, data side, transmit stop, stall score and statistics
``kntb_sched_stall``               stall score per class and the stall flag
``kntb_reseg_issue``               final header and the two-entry issue stage toward the data side
``kntb_egress_purge``              purges, tracker cancels and the merged buffer frees
``kntb_egress_mark``               marks of completions stamped behind purged writes
``kntb_egress_stale``              drop of the completions that hold the release of a peer too long
``kntb_egress_stop``               transmit stop and removal of discarded pieces
=================================  =================================================================================

The credit inputs, infinite flags, port sizes and boundary, weights, bucket and stall settings are registered at the
egress boundary, and the issue stage holds two pieces, which lets the data side's ready reach the scheduler from a
flop. The tracker's offer (availability, free tags and ``trk_egr_head_next``) is registered on entry, and the tracker
allocation and the split-pool take are loaded into flops at the grant and leave the egress in the next cycle.

Prefetch
~~~~~~~~

For every peer source and class the prefetch holds up to ``PREFETCH_DEPTH`` (13) descriptors, counting those requested
and not yet received. The first ``PREFETCH_FLOPS`` (4) of a class are flops, because the scheduler and the ordering
engine look at the head and the entry behind it, and the head behind those must be in place after a tail as a whole and
its joined piece leave in two cycles. The others wait in a ring of ``PREFETCH_TAIL`` (8) entries per class in a register
file of 32 rows of 250 bits per source. The classes of one source take turns on the pop port, one request per cycle
while the source holds a pop slot. A class requests while its hint is set, it holds fewer than 13 descriptors and its
ring has room for every answer due. After an empty answer it sends one pop at a time until its hint falls.

An answer goes straight to the flops of its class (the feed) when nothing of the class waits in the ring and the last
flop entry is free, and to the ring otherwise. The ring is read for a class whose flops will hold at most three entries
after the cycle, and one blocked class never holds up another. The second flop entry of each class also goes to the
piece register of that class (see "Completion rate"). Because a descriptor reaches the head nine cycles after its pop,
one class needs nine descriptors held or requested to send a one-beat TLP in every cycle, and the depth of 13 leaves
four cycles for pops that wait at the buffer's pop port.

The internal source has two queues, the completion queue of the local unit (``local_egr_*``) and the MSI-X queue of the
port (``msix_egr_*``, posted). Their heads are two candidates of the internal source, the MSI-X write in the posted
class and the completion in the completion class, and the scheduler serves them round robin as it serves the classes
of a peer. A completion held by credits therefore never blocks an MSI-X write. A completion is offered only while no
MSI-X write waits, so it never passes one queued before it, provided the MSI-X queue shows a write within two cycles of
queueing it. A stand-in CA (``local_egr_stand_in`` set) is offered also while an MSI-X write waits, because it follows
only the posted writes of its unavailable peer and an MSI-X write is not one of them. Each candidate is registered one
cycle after its head appears and is not eligible in the cycle after its own pop. The class of the grant selects which
head goes to the issue stage. Each of the two queues sends at most one TLP every two cycles.
``kntb_egress_prefetch_internal_checker`` asserts that a completion other than a stand-in CA is never taken in the
cycle after an MSI-X write waited.

Ordering
~~~~~~~~

``retired[q]`` counts the posted writes of source ``q`` whose last piece has been granted, and those toward this port
that a purge freed in buffer ``q`` (one per pulse of ``cbuf_egr_purged_posted[q]``). Posted writes check no stamp. The
met bit is registered. It is computed for the three possible next heads (the head kept, the entry behind it, the
descriptor on the return bus) from this cycle's retire count. A retirement is seen one cycle late, which can only
delay a head. A head keeps its met bit once it is set, because after enough later posted writes its stamp can wrap
back into the window. An internal head is met when the window check passes for every peer's stamp, and the two heads
of the internal source have a met bit each. Both possible next
counts (``retired[q]`` plus the purge pulse, and that sum plus one) are formed from flops, and the retire of the cycle,
which follows the grant, only selects one of them.

Scheduling
~~~~~~~~~~

A candidate (source, class) is eligible when it is valid and met, the credits of its class cover its current piece
(unless that type is infinite), the tracker can allocate for its source if it is a read, the split-read pool covers
the cells the piece reserves, the source's tokens are not negative, and the issue stage can take a piece. Every term
is the sign bit of an add computed from registered values, so the grant only selects. Whether a head fits the deficit
of its source is decided by a separate compare, a prefix tree of greater and equal terms on deficit and cost, rather
than by the sign of deficit − cost. Synthesis would otherwise share the ripple carry of that subtract, which also feeds
the deficit update, with the grant decision.

===================  ================================================================
State                Precomputed per candidate
===================  ================================================================
``credits[class]``   credits − need (header and data)
``deficit[source]``  deficit ≥ cost, deficit − cost, and deficit + quantum − cost
``tokens[source]``   tokens + pending refill − 4 × cost (quarter bytes)
split room           room − reserved cells, less the takes of the two previous grants
===================  ================================================================

The cost of a piece is its payload in bytes, or 32 bytes without data. The quantum is the weight times 512 bytes, with
weight 0 acting as 1. Each source offers the head of its next class in round-robin order among its eligible classes. A
large head is never skipped forever by smaller heads of its own source. The current source keeps the grant while that
head fits its deficit. Otherwise the next eligible source in ring order is granted with a fresh quantum, which always
covers one piece. A source that leaves the turn with nothing eligible loses its deficit. Credits are debited at the
grant of each piece, and returns are seen by the compare in the cycle after they arrive. Token refills enter one cycle
after they are registered, a rate of 0 disables the bucket, and tokens can exceed the depth by at most two refills.

``ctl_ntb_link_up`` and ``ctl_ntb_hot_reset`` of the port are registered on entry as one restart bit, set while the
link is down or hot reset is high. While it is set, the scheduler holds the header and data credits of every class
that is not infinite at zero, so they are zero from the second cycle after a link-down or hot-reset event, and the
increments of the cycles from the event up to the first cycle after it has ended are lost. This is the restart of
flow control that the interface specifies. The credits of the TLPs that the stop removes are dealt with under
"Transmit stop".

Re-segmentation
~~~~~~~~~~~~~~~

Every head has a piece register (``kntb_reseg_piece``, one per source and class) that holds the piece offered next.
The first piece is loaded when the head changes, and each following piece is worked out from the register alone. The
head descriptor carries the index of its last DW within the 4 KB page and its length compared with every Max Read
Request Size. A head that is cut is loaded with its figures less one unit and corrected in the next cycle. It waits
one cycle after it becomes the head. A head is popped, and a posted write counted as retired, when its last piece is
granted. Pieces of different heads and sources may interleave.

.. table:: Byte enables of a posted piece or a read sub-request

   =====================  =====================  =====================
   Piece                  ``first_be``           ``last_be``
   =====================  =====================  =====================
   only piece             original ``first_be``  original ``last_be``
   first of several       original ``first_be``  1111 (0000 if one DW)
   middle                 1111                   1111
   last, two DWs or more  1111                   original ``last_be``
   last, one DW           original ``last_be``   0000
   =====================  =====================  =====================

A posted write longer than the destination's Max Payload Size is cut at payload offsets that are multiples of it.
Every piece starts on a cell boundary. A read longer than the destination's Max Read Request Size ``M`` is sent as
sub-requests. The first ends at the next multiple of ``M``, every further one covers ``M`` bytes and the last ends
with the read. A read of ``M`` bytes or less leaves whole. Zero-length reads and sparse byte enables keep their
meaning. Each sub-request allocates a tracker entry in its grant cycle with the source, the original requester ID,
tag, attributes and traffic class, the byte count and lower address of the whole read, ``chain_first`` and
``chain_last``, and ``sub_bytes`` (the byte count of a completion carrying the whole sub-request).

The sub-requests of a read are granted in address order, and the next read of the source becomes the head only after
the last one. The first sub-request needs only a tag. Every later one reserves its completion data in the split-read
pool of the egress's own buffer. It is eligible only while ``cbuf_egr_split_room`` covers ``ceil(length / 16)`` cells
and takes them in the cycle after its grant. While the registered ``trk_egr_head_next`` of the source is set, every
earlier sub-request has finished, and the sub-request is eligible without room and takes nothing. The flag is
ignored while an allocation of the source granted in one of the two cycles before has not yet reached the tracker's
flag, and it only selects between room results formed from flops. A split read therefore always completes, one
sub-request at a time when the pool has no room.

A completion whose payload exceeds the requester's Max Payload Size ``P`` is cut. Its first piece ends on the last
read completion boundary ``R`` (64 or 128 bytes, from ``rcb_128``) at or below ``P`` bytes from its first DW, and
every further piece is ``P`` bytes long except the last. Every piece but the last ends on ``R``. Each piece carries
the byte count and lower address of its first byte:

* byte count of the next piece = byte count − 4 × length + lower address[1:0];
* lower address of the next piece = (lower address[6:2] + length[4:0]) × 4.

A piece after the first starts at DW ``first_dw`` of ``cells[0]``, and ``num_cells`` counts every cell it touches. A
source offers one completion head at a time, and no other completion piece of the source is granted between two pieces
of one completion. No original read and no translated address crosses 4 KB, and neither does any piece.

Completion tail join
~~~~~~~~~~~~~~~~~~~~

A completion that is not the last of its read and ends off the requester's boundary ``R`` leaves a tail, which is
every DW after the last boundary inside the completion, or the whole completion. This happens when a completer cuts on
64 bytes and the requester has ``rcb_128`` set. The pieces before the tail are sent, the last of them with
``last_piece`` low, and every piece of the completion reads all its cells with keep (``keep_cells`` equal to
``num_cells``). The last piece before the tail carries ``lead_cells``, the number of cells before the cell that holds
the first tail DW (the tail start in DWs from the start of the completion, divided by 16). Once the buffer has taken
the reads of that piece, the data side sends a partial free of those cells (``egr_cbuf_free_lead``) through the same
free queue as its other frees of that buffer, and the tail descriptor then owns only the one to three cells of the
tail. The tail is written into the tail store of the source at the grant of that piece. A completion that is a tail as
a whole sends nothing, and its ``lead_cells`` is zero.

The next completion of the same read joins the tail. Its first piece holds the tail in its first ``join_cells`` cells,
as ``join_dws`` DWs from ``first_dw`` on, and its own payload from DW 0 of the next cell. It carries the byte count
and lower address of the tail and the OR of both poisoned bits. It reads the tail cells for the last time, without
keep, and frees the tail's descriptor without cells (``join_free`` and ``join_desc_idx``, with ``join_free_cells``
clear). A joined piece that leaves a tail of its own reads every cell with keep, so it frees the old tail with
``join_free_cells`` set, as do an error completion and an abort that cover a tail without reading it. A free without
cells takes no read of the descriptor store, so a pair of 64-byte completions costs the source buffer two pops and no
cell list read. It is cut as if the completion
started at the tail, and where the tail takes two or three cells it ends at the last boundary that keeps the piece
within eight cells. Because a tail is at most ``R`` − 4 bytes, the joined piece always reaches the boundary after it.

Tail store
^^^^^^^^^^

Each completion piece register has a tail store with one slot for every tracker entry, 256 in all, read by the
``trk_entry`` of the completion and never searched. A read holds at most one tail, under the entry of the sub-request
whose completions are being queued, because completions of a later sub-request are parked until every earlier one has
finished and every sub-request but the last ends on a multiple of ``M``, itself a multiple of ``R``. That entry stays
allocated while the tail is held, which keeps the store from overflowing. The tracker gives an error completion the
entry of the oldest unfinished sub-request of its read, or of the last one when none is in flight. A slot hits only
when its tag also equals the tag of the head.

The valid and orphan flags, the 10-bit tag and the 8-bit descriptor index of every slot are flops. The 109-bit tail
fields are held in a one-read one-write RAM whose data comes one cycle after the read. They are the key of the read
(``requester_id``, ``tag``), the descriptor of the completion that left the tail (``idx``), its one to three ``cells``
with ``num_cells`` and ``first_dw``, the tail length ``dws`` (1 to 31), the ``byte_count`` and ``lower_addr`` of the
first tail byte, ``poisoned``, ``own_limit`` (the own DWs a joined piece may take, the Max Payload Size less the tail
and no more than the cells left) and ``own_first`` (the own DWs of a joined piece that must be cut on the last
boundary within ``own_limit``).

A completion head is held when it is cut, when it may leave a tail, or when its store holds any tail, unless it loads
with a joined piece worked out ahead. In the first held cycle (the check) the flags and tag of the head's entry are
read and the RAM read is issued. On a hit the head is held one more cycle (the join), in which the first piece is
worked out with the tail in front. A tail is written at the grant of the last piece of the completion that leaves it
(a tail as a whole in or after its check cycle), and the slot of a joined tail is cleared at the grant of the joined
piece, the write winning when that piece leaves a new tail. Writes and clears are registered and take effect in the
next cycle. A lookup in that cycle takes a pending write to its entry from the registered word, because the RAM read
data is undefined while the same word is written, and does not see a slot that is being cleared.

A partial free leaves the data side through the free queue of the reader, and an orphan or flushed tail leaves the
piece register. Both enter the one free register of the egress toward each buffer (in ``kntb_egress_purge``), which
sends them in the order they enter it, and the buffer takes its frees in that order and reads a waiting partial free
ahead of a free with cells. A tail freed while its partial free still waits in the data side would reach the buffer
first, and the partial free would then name a descriptor that may have been taken again. The issue stage therefore
counts, per source, the partial frees it has issued and the data side has not yet sent (``issue_reseg_part_busy``,
from a flop). The count rises in the second cycle after the grant, before the written tail can be picked, and falls
as the partial free enters the free register. While it is not zero, the piece register offers no tail free of that
source, so a tail free enters the free register at least one cycle after the partial free. A joined tail and an error completion that covers a tail are freed by the data side after
the partial free, through the same queue, and do not wait.
The count never stays above zero without a free owed, because no piece is dropped once the issue stage has taken
it. Pieces behind a fence and the rest of a purged head are read and freed by the data side like any other and only
left out of the beat at the transmit port, and a head that a purge, a stale drop, a blocked requester or its mark
removes before its last piece is granted leaves with ``desc_keep`` clear, so it names no leading cells.

Error completions
^^^^^^^^^^^^^^^^^

An error completion (no data) of a read with a held tail takes the tail's byte count and lower address, which cover
every byte not yet sent, and frees the tail's descriptor with its cells unsent. This header is the one that the
tracker logs for a timeout.

Marked completions
^^^^^^^^^^^^^^^^^^

The egress tells the piece register that its head is marked (``sched_reseg_marked``, from the second cycle of the
head), that a head leaves without a grant (``sched_reseg_drop``), and that marks may be pending for the source
(``sched_reseg_armed``). A marked head is never taken into the store and writes no tail. A marked head that joins a
tail either has its joined piece granted with the abort, which frees the tail through ``join_free`` (that piece must
not leave a new tail), or leaves with ``sched_reseg_drop``, which makes the tail an orphan. The abort carries the byte
count and lower address of the tail in both cases. A head that loads after a joined head that got neither a grant nor
a drop also makes the tail an orphan.

An orphan is freed with its cells on ``reseg_tail_free_valid`` ahead of any other tail, in a cycle in which neither
the data side nor the purge frees a descriptor to that source, and a head whose entry holds an orphan waits in its
check until then. The entry to free is picked by two trees of pairs, orphans first, and registered. The take
(``sched_reseg_tail_taken``) is registered before it clears the entry, which limits the tails to one every other
cycle. An entry with a pending clear is masked from the pick, so that no descriptor is freed twice.

Purge
^^^^^

While a purge of this port drops the completion heads of a source, its held tails are freed with their cells, one
every other cycle at most. The at most 192 tails of one store (the 32 reserved and 160 shared entries a source can
hold) take at least 384 cycles, and the purge answers done only after the store is empty. Other purges leave the store
alone.

Cells held by tails
^^^^^^^^^^^^^^^^^^^

A held tail keeps its descriptor and, from the partial free on, only the cells that hold the tail. A tail is at most
``R`` − 4 bytes from the last boundary of the completion, so it takes at most three cells (``TAIL_CELLS``). Between
the grant of the last piece before the tail and the partial free, a completion keeps every cell, at most eight, for as
long as the data side takes to read them. These stay charged to the completion class of the completer's buffer, and
the completion that frees them can arrive only while that class has room. Only a read of a requester with
``rcb_128`` set toward a completer with ``rcb_128`` clear can leave a tail, because every other completer ends its
completions on the requester's boundary and the tracker takes one that ends off the completer's own boundary as a CA.
The tracker of the completer's port therefore caps the entries of such reads (see "Allocation"), so that the
completion room of its buffer can always take one more full completion. The cap is derived as follows for buffer
``d``.

An idle buffer is still charged for the credits that host ``d`` holds, at most 120 cells and 24 descriptors of posted
credits (96 cells of data and one cell of rounding per header) and 12 cells and 8 descriptors of non-posted credits.
With those classes at the larger of that charge and their reserve, the completion class can hold

* C = 512 − ``SPLIT_POOL`` − max(``CELL_RESERVE(0)``, 120) − max(``CELL_RESERVE(1)``, 12) cells, and
* D = 240 − ``SPLIT_POOL`` − max(``DESC_RESERVE(0)``, 24) − max(``DESC_RESERVE(1)``, 8) descriptors

(256 descriptors less the 16 kept for built completions and one for every cell of the pool), where a reserve of zero
counts as its reset value. A read holds at most one tail, so N capped entries hold at most 3N cells and N descriptors
in tails. A further completion needs one descriptor and, by the grant bound ``min(h + floor(d/4), d, 8h)``, up to 32
cells while the 28 completion headers are out. The room takes it whenever 3N + 32 <= C and N + 1 <= D, which gives the
cap

   N = min(floor((C − 32) / 3), D − 1), and at least 1.

At the reset values C is 360, D is 200 and N is 109. The leading cells of a completion whose tail is held are given
back by the data side as it sends the pieces toward the requester, without help from the completer, and the rest of
the completion class drains in the same way, because completions toward a requester leave as it returns credits and a
requester that stops is blocked and its completions are discarded. The posted and non-posted classes drain above their
reserves. At least C − 3N >= 32 cells and D − N >= 1 descriptors therefore become free for the next completion,
however many answers the completer holds back. The destination cap does not change this, because it withholds
credits only while TLPs toward the requester are queued, and a held tail is no longer queued. Every sub-request of a
split read counts as an entry, which is conservative, because only one of them holds the tail of its read. With C
below 35 or D below 2 the cap of 1 gives no guarantee, and management must not program such reserves.

A completer ends every completion but the last of a sub-request on its own 64-byte boundary, so a tail that does not
take its whole completion is exactly 64 bytes and one that does is shorter, and in practice a tail keeps one or two
cells. The cap still counts three, the most the tail store holds, so that it does not rest on the tracker's check of
the completer's boundary.

The tracker registers floor((C − 32) / 3) as ((C − 32) × 683) >> 11, which is exact for every C below 2,078, and takes
the smaller of that and D − 1 in a second stage. Each capped entry holds a read for one completion latency, so at 1.5 µs
the 109 reads of 512 bytes at the reset values cover the 100 reads that the 90% target needs. Reads toward a completer
with ``rcb_128`` set, and reads of requesters with ``rcb_128`` clear, are not capped. The three requesters share the cap
as they share the tags.

Completion rate
^^^^^^^^^^^^^^^

To keep 64-byte completions toward a requester with ``rcb_128`` set at one a cycle, the piece register works out the
head behind the current one (``prefetch_reseg_second``) a cycle ahead. The store is looked up by its ``trk_entry`` and
tag, the answer is registered and updated in the next cycle with that cycle's write, clear and orphan, and the head is
also worked out as a tail as a whole. A head that is a tail as a whole, was the entry behind the head when it loaded,
and whose read has no tail and no orphan in the store is popped in its first cycle, with ``sched_reseg_armed`` low.
When the entry behind it then belongs to the same read, has data, fits with the tail in one piece and leaves no tail,
it loads in that cycle with the joined piece and is not held. Every other head takes the check and join cycles, and
completions of interleaved reads leave at two in five cycles at worst. Because the joined piece frees the tail without
a read of the descriptor store and the prefetch keeps four heads in flops, a pair of 64-byte completions needs two
store reads and no extra check cycle. With 512-byte reads answered in 64-byte completions at 1.5 µs toward a
requester with ``rcb_128`` set, the completion beats reach 0.9382 per cycle (``read_throughput_64b_rcb``, seed 303,
12,000-cycle window).

Completers off their boundary
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A completer that ended a completion other than its last off its own boundary could end two completions of one read
inside one block of the requester, and the second would join the tail and end off the requester's boundary. The
tracker takes such a completion as a CA (see "Completion lookup"), and the piece register never sees it.

Issue
~~~~~

Requests carry requester ID = ``bdf`` of the port. A read sub-request carries the free tag that its allocation takes
(``{generation, index}``, or the index alone when ``tag10_enable`` is clear, see "Allocation"). Completions keep the restored requester ID and tag, and
carry completer ID = ``bdf`` and the byte count and lower address of their piece. The internal source's header is
taken as built, with the completer ID or requester ID set to ``bdf``.

Stall score and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~~

A candidate is held by credits alone when it is valid and met, its tag and reservation are available and its tokens
are not negative, but the credits of its class do not cover it. ``kntb_sched_stall`` keeps a 16-bit score per class.
In every cycle the score rises by one when some candidate of the class was held by credits alone, and falls by
``stall_weight`` (reset value 8) when a transmit beat carried the class, never below zero and saturating. A beat
carries the class of every TLP that starts in it and, when its lower half starts none, the class of the TLP still
open. ``egr_ctn_stall`` is set while any score is above ``stall_threshold`` (reset value 4,096), two cycles after the
cycle it counts. While the own port is unavailable every score is held at zero.
A host whose egress sends at least one beat of a class per ``stall_weight`` cycles in which that class is held by
credits alone is never blocked while ``stall_threshold`` is at least ``stall_weight``, and sources that send to it are
limited to its rate.

``egr_stats_valid``, ``egr_stats_source`` and ``egr_stats_bytes`` report every TLP whose first beat the controller
has taken, in grant order and one a cycle, with its payload bytes. The transmit stop keeps the source and bytes of
each piece in its ring entry when the data side takes the piece. The entry is settled when its start is removed
from a beat or when the controller takes the beat that holds it, and settled entries are reported in ring order, so
two TLPs that start in one beat are reported in two cycles. A removed TLP and a piece of a purged head settle
without a report. An entry is reported before the ring is loaded over it (``a_report_room``), so a report follows
the controller's take by at most 34 cycles.
``egr_stats_stall[source]`` is set in every cycle in which some head of the source was held by credits alone.

Purge
~~~~~

The egress registers ``ctn_egr_purge``, ``ctn_egr_purge_fence`` and ``ctn_egr_unavail`` (one bit per port) on entry.
Purges of several ports may be open at once, and every purge of ``x`` is answered by exactly one pulse of
``egr_ctn_purge_done[x]``.

=========================  ==============================================================
Purge of port x            Heads dropped
=========================  ==============================================================
this port, fence or block  every class of every peer source
a peer, fence              posted writes and reads of source ``x`` (completions are kept)
a peer, block              reads of source ``x``
=========================  ==============================================================

A covered head is masked from the scheduler and popped, one per source per cycle in a cycle in which the data side
frees nothing to that source, and its descriptor is freed, with ``egr_cbuf_free_cells`` for a head with data of which
no piece was granted. A dropped posted write counts as retired. A read dropped by a purge of this port is freed with
``egr_cbuf_free_answer`` for the local unit of its source to answer with a CA, unless its first sub-request has left
(the tracker owns the answer) or its source is unavailable. A read of an unavailable source is not granted from the
cycle after ``ctn_egr_unavail`` of the source is registered, so every sub-request of it that a tracker holds was
allocated before the purge pulse and is ended by the tracker walk. A head of which some pieces were
granted hands its remaining pieces to the data side, one per cycle and without credits, and they are removed at the
transmit port. The scheduler grants nothing meanwhile. A completion whose pieces keep their cells for a tail is handed
over as one piece without data that frees its descriptor with every cell.

The done bit of ``x`` pulses once the purge was registered at least four cycles ago, every class it covers is empty
(counting descriptors requested and not yet answered) and no rest is being handed over. Covered heads are still
dropped after the done pulse, until ``ctn_egr_unavail[x]`` falls. After a purge of this port the scheduler grants
nothing, the internal source included, until ``ctn_egr_unavail[PORT]`` falls. Pieces granted before a block purge are
still sent.

A fence pulse of a port whose block purge is still open restarts the purge of that port with the heads the fence
covers and the four-cycle wait. Both pulses are answered when it finishes, the fence in the cycle after the block. A
purge that finishes in the cycle of the new pulse is answered in that cycle, and the new purge is answered on its own.

A fence purge of a peer ``x`` also marks the completions of ``x`` that waited for a purged write. The egress keeps two
sets of marks for ``x``, one for each value of the epoch of ``x`` (``ing_egr_contain_epoch``), each with an armed
flag, a window and an answered record. When the purge is registered, the egress arms the set of the current epoch and
latches into it the retire count (with a write granted in that cycle counted) and the enqueue count of ``x``. A
completion head of ``x`` is marked when the set of its own ``contain_epoch`` is armed, its stamp lies in the latched
window or its ``behind_fence_drop`` is set, and ``order_free`` is clear. Because the mark is worked out from the
registered head, a new completion head of ``x`` is held one cycle while ``x`` is armed. A head with
``behind_fence_drop`` can arrive before the purge is registered, and it is held while its set is not armed and its
``contain_epoch`` equals the epoch of ``x``.

A completion of ``x`` can also wait in the enqueue stages of buffer ``x`` until after the release of ``x``, when the
set of its epoch has already been disarmed. This holds for a flagged completion and for the CA that the fence walk
of tracker ``x`` queued behind it. A completion head whose ``contain_epoch`` differs from the epoch of ``x``, both as
``ing_egr_contain_epoch`` shows it and as the egress registered it a cycle earlier, is therefore marked as if its
set were armed, with the window and the answered record of its own epoch. The fence purge of that epoch was
registered before the release, so the set holds its values. Every such head, and every flagged head, is held one
cycle like the heads of an armed ``x``, so that its mark is known before the piece register can take it as a
tail.

=================================================  =================================================================
Head                                               Outcome
=================================================  =================================================================
first marked completion of its read, status SC     sent as a Cpl with status CA and length 0, with the byte count
                                                   and lower address of its first piece (of the tail, when it joins
                                                   one, which is then freed), then dropped
first marked completion of its read, error status  sent unchanged
a later completion of a read already answered      dropped, also when it is not marked
=================================================  =================================================================

A read is named by the tracker entry of its first sub-request, carried in ``trk_first`` by every completion of the
read and by the CA that tracker ``x`` queues for it. The tracker keeps that entry out of its free FIFO until the read
has ended, so no two reads share a bit while either can still queue a completion. Each set has one answered bit per
entry, 256 flops, cleared when the set is armed. The bit is set when a marked completion that does not finish the
read is sent as CA, and cleared when the completion that finishes the read is dropped. A completion finishes its read
when it is an error completion, has no data, or its byte count is not larger than its payload bytes less lower
address[1:0]. A later completion of an answered read is dropped even when its stamp was met, because a completion
parked before the purged write arrived carries an older stamp than those linked ahead of it. A converted head needs
header credits only and is handed to the data side as a piece without cells, and dropped marked heads are freed with
their cells.

The set or clear of a bit is registered with its epoch and entry and written in the next cycle, to keep the grant off
the 256 bits of every set. A head that reads its bit while such a write waits takes the registered value, and a fence
purge that arms a set drops a write for that set taken in the same cycle, so every head sees the record as if the write
had landed at once. The head behind a dropped last completion reads its bit in the cycle after that drop, so without
the bypass it would find the bit of the read before it still set.

A read ends in the tracker when its last completion is queued, not when it leaves, so its first entry can be taken by
a later read of the same requester while that completion still waits for the requester's credits. Both reads then use
one bit. No wrong answer follows, for these reasons:

* Both reads ask the same completer for the same requester, so all their completions, the CAs of tracker ``x``
  included, pass through one completion queue of buffer ``x`` in the order they were linked. The later read is
  allocated only after every completion of the earlier one was linked, so every completion of the earlier read
  reaches the head first.
* The earlier read sets the bit only with a marked completion that does not finish it, and the completion that
  finishes it follows in the queue and clears the bit as it is dropped. The later read therefore finds the bit clear
  at its first completion, also when that completion comes straight behind the earlier read's last.
* A completion of the earlier read leaves the queue in another way only when every completion toward the requester
  is freed (a purge or block of the requester), or when the stale drop frees every completion of its epoch. The
  completions of the later read then go too, because they wait toward the same requester in the same epoch. No read
  allocated after the fence of ``x`` uses the set, because ``x`` gets no request while it is contained, and its
  release starts the other epoch.
* A set is armed once per epoch. The containment sequencer fences ``x`` again only after a release from the fence,
  which toggles the epoch, so no second purge clears a set while completions of its epoch still wait.

``egress_unit`` drives four such pairs on one entry, the later read queued straight behind the earlier one, and checks
that each read gets one answer and that an unmarked completion of the later read leaves as data.

Both sets of ``x`` are disarmed when ``x`` is available again and, from then on, its completion class is seen empty in
the prefetch and in the queue hint. A completion queued before the release of ``x`` has then left as its CA or been
dropped, and one that reaches the queue later is checked as above without its set. The set of the older epoch is
also disarmed when a completion head of ``x`` carries the current epoch of ``x``, because the completion queue of
``x`` holds the epochs in arrival order, and when the completion class of ``x`` is seen empty while ``x`` is still
contained. A completion that ``x`` queues after its release while the marks are still kept can
carry a stamp inside the latched window (the latched enqueue count itself until ``x`` queues its next posted write
toward this port, and the same count again after every 1,024 posted writes). It carries the epoch that started at the
release, whose set is not armed, so it is never marked.

A second fence of ``x`` can come while completions queued before the first release still wait for completion credits
of this port. The second purge arms the set of the new epoch and leaves the set of the first one armed with its
answered record, so the waiting completions are still marked and later completions of a read already answered are
still dropped. The two sets cost one window, one flag and 256 answered bits per peer.

The epoch is one bit, so the set of the older epoch is the one that the next release of ``x`` would start again. The
egress shows it on ``egr_ctn_marks_held[x]``, registered, also while a head of the older epoch waits after its set
was disarmed, and the containment unit holds a release of ``x`` from a fence while any egress shows it. The set of
the older epoch is therefore always disarmed before ``x`` queues a completion of the same epoch value again, and every completion is checked only against the marks of its own
containment, whatever the number of releases.

Transmit stop
~~~~~~~~~~~~~

While ``ctn_egr_fenced`` is set the scheduler grants nothing, from the second cycle after it rises. Pieces granted
before then are stopped at the transmit port. The egress follows the TLP boundaries of the beats leaving the data side
(``ceil(length / 8)`` beat halves, or one half without data) and removes from a beat every TLP that starts in it while
the stop is set, taking an empty beat without sending it and finishing the TLP in progress. The kept beat is
registered before the transmit port, which holds it while ``ctl_ntb_tx_ready`` is low, so a beat that waits for
ready is never changed. The stop is read in the cycle a beat enters that register, and no TLP starts later than the
third cycle after ``ctn_egr_fenced`` rises at the egress. A block stops nothing.

A TLP removed for the stop took its header and data credits from the scheduler at its grant, and the controller
never sees it. The stop gives those credits back, registered, in the cycle after the beat is taken, as one more
increment per class that the scheduler adds to the controller's own. Discarded pieces were granted without credits
and give nothing back. Without the refund every containment would lose the credits of the TLPs it removed, and a
port contained often enough would stop sending completions for good.

A link reset clears the credits instead, and a refund of a piece granted before it would add credits that the
controller no longer counts. Each ring entry therefore carries a charged bit. It is set when the piece is loaded,
unless the restart bit is set in that cycle, and every charged bit is cleared in each cycle in which the restart
bit is set. Only a removed TLP whose entry holds the bit gives its credits back, and no refund leaves the stop in a cycle with
the restart bit set. After a function-level reset alone every removed TLP still gives its credits back.

Every piece that enters the issue stage carries a discard bit, a register-read mark (``local_egr_read``) and an
interrupt-write mark (every TLP taken by ``egr_msix_pop``) in a ring of 32 entries, read when the piece leaves the
issue stage and when its TLP starts. Every marked TLP removed from a beat gives one bit on ``egr_regs_read_drop`` or
``egr_regs_msix_drop`` (one per slot) from a flop in the next cycle.

Tracker cancel
~~~~~~~~~~~~~~

A pulse of ``trk_egr_cancel_valid`` names a source and the entry of a read's first sub-request. When the non-posted
head of that source is still that read, with sub-requests left, it is masked and freed without an answer in the next
cycle in which the data side frees nothing to that source. Other cancels are ignored. Sub-requests granted before the
cancel still leave, and the tracker drops their completions.

Egress data side
----------------

The data side of each egress port (``kntb_egress_xmit``) takes the pieces granted by the scheduler, reads their cells
from the source buffers, stages them with the payload aligned to DW 0 and packs them into transmit beats. Pieces leave
in exactly the order they were accepted.

Piece queue and staging
~~~~~~~~~~~~~~~~~~~~~~~

Accepted pieces enter a 16-entry piece queue. Each piece reserves its cells in a running cell sequence, and a cell
with sequence number *n* is read into staging slot *n* mod 16 of a staging buffer of 16 cells, held in flops as two
arrays of 16 x 256 bits with a write enable per DW. ``xmit_sched_ready`` comes from registers. It is asserted when the
piece queue has a free entry, no reader job queue is full and no more than 24 cells are reserved and not yet sent,
which always leaves room for a piece of eight cells. The oldest two pieces are also held in registers, from which the
packer starts.

Cell reads
~~~~~~~~~~

Every peer buffer has its own reader (``kntb_egress_xmit_reader``) with an eight-entry job queue. A piece is handed to
the reader of its source when it has cells, when it is the last piece of a peer descriptor, or when it frees a joined
tail. The reader issues one request per cycle for the head job, in cell order, with the staging slot as tag, only once
that slot has been released by the packer and only while it holds one of the eight read slots of the buffer, which
cover the four-cycle loop from a request to its credit. Returned data is registered on entry, then rotated and written
in the next cycle, and an uncorrectable flag marks the piece for poisoning.

DW realignment
~~~~~~~~~~~~~~

The payload of a piece starts at DW ``first_dw`` of its first cell. A piece that joins a tail holds that tail in its
first ``join_cells`` cells, as ``join_dws`` DWs from ``first_dw`` on, and the rest of its payload from DW 0 of the
next cell. Posted writes and internal pieces have ``first_dw`` and ``join_cells`` zero. The number of cells must be
exactly what the payload needs, and a piece never holds more than eight cells or 512 bytes. Payload DW *i* is staged
in DW *i* mod 16 of slot base + *i* / 16, and a returned cell is rotated toward higher DW positions and written into
at most two adjacent slots of its own piece.

.. table:: Placement of cell *k* of a piece, with slot *s* = base + *k*

   ====================================  ==========  ==============================  ==============================
   Cell                                  Rotation    Upper DWs of the rotated cell   Lower DWs
   ====================================  ==========  ==============================  ==============================
   Leading cell, ``first_dw`` = 0        0           slot *s*, all 16 DWs            none
   Leading cell, ``first_dw`` = *f* > 0  16 − *f*    slot *s* − 1 from DW 16 − *f*   slot *s*, DWs 0 to 15 − *f*
                                                     on (dropped for *k* = 0)
   After a joined tail of *J* DWs        *J* mod 16  slot *s* − ``join_cells`` +     the slot after it, below DW
                                                     *J* / 16, from DW *J* mod 16    *J* mod 16
                                                     on
   ====================================  ==========  ==============================  ==============================

A leading cell is one with *k* < ``join_cells``, or any cell of a piece without a join. The rotation is two levels of
4:1 selection in the cycle after the return register. The DWs that follow a joined tail in its last cell are
overwritten by the next cell, which always returns later because every buffer answers in order.

Shared cells
~~~~~~~~~~~~

The pieces of a cut completion do not end on cell boundaries, and a piece that ends inside a cell shares it with the
next piece of its descriptor. A 512-byte completion at lower address 0x20 cut at 128 bytes, for example, gives a first
piece of DWs 0 to 23 in cells 0 and 1 and a second piece that starts at DW 8 of cell 1. The reader sets
``egr_cbuf_rd_keep`` on the read of the last cell of a piece when all of the following hold:

* ``last_piece`` is low;
* the piece has payload and a cell of its own descriptor (``num_cells`` greater than ``join_cells``);
* the payload ends inside a cell, that is (``first_dw`` + length) mod 16 ≠ 0 without a join, and (length −
  ``join_dws``) mod 16 ≠ 0 with one.

The next piece reads the cell again, and that read frees it. A piece also reads its first ``keep_cells`` cells with
keep, which the egress sets for the pieces of a completion that leaves a tail and for the tail cells of the piece that
joins it. The rule relies on the pieces of one descriptor being accepted in order.

Descriptor free
~~~~~~~~~~~~~~~

A piece with ``last_piece`` set frees its descriptor, and a piece with ``join_free`` set frees the tail descriptor
``join_desc_idx`` first, with ``egr_cbuf_free_cells`` when ``join_free_cells`` is set. The frees enter an eight-entry
queue with the number of reads requested so far, and each leaves once the buffer has given back the slots of that many
reads, one per cycle in job order, and the buffer never sees a free ahead of a read of the same descriptor. Internal
pieces free nothing.

A job can carry two frees, a joined tail and its own descriptor, or a joined tail and a partial free. The reader takes
a new job only while the frees owed by its queued jobs and its free queue stay within ``PIECE_DEPTH`` − 2, so the
frees a source owes never exceed ``PIECE_DEPTH`` (16), which the checker asserts. The count rises with the frees of
each pushed job and falls with each free released. A job's frees move to the free queue only when it pops, so the
count never waits for the read of the head job. Partial frees are counted apart from descriptor frees, and the
checker asserts that each comes from a piece that names leading cells and is not the last piece of its descriptor, and
that none goes to the own port.

Transmit packer
~~~~~~~~~~~~~~~

The packer (``kntb_txpack``) builds one beat per cycle from two 32-byte halves. A TLP occupies one half per 32 bytes
of payload, or one half without payload, and an internal piece carries its inline data in the first eight bytes of its
half. The lower half continues the current TLP, or starts the oldest piece with ``sop[0]`` when all its cells are
present. When the TLP in the lower half ends there, the next piece starts in the upper half with ``sop[1]`` if it is
ready. Every byte outside a payload is sent as zero, and the output registers hold the beat until the transmit stop
takes it. The header of a piece with an uncorrectable cell is sent with ``poisoned`` set, and ``xmit_regs_err`` reports
``ERR_ECC_UNCORR`` with that header. Two poisoned TLPs never start in one beat, which gives every poisoned piece
exactly one error event.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

A piece without cells reaches the packer's output registers two cycles after it is accepted, and a piece with cells
three cycles after its last cell returned. The transmit stop adds one more register before the port. For 512-byte pieces read at one cell per cycle the packer sends one beat per
cycle for a cell return latency of up to four cycles, and the cell buffer answers two cycles after the grant. The unit
test (``xmit_unit``, grants and ready always high) measured a utilisation of 1.000 for 128 writes of 512 bytes and for
128 completions of eight cells with offsets or joined tails at a latency of 4, and 0.942 and 0.890 for writes at 5 and
6.

Non-posted tracker
------------------

Each egress port has one tracker (``kntb_tracker``) that holds the reads sent out of that port, matches the
completions its ingress receives for them, and decides for each completion whether it is queued toward the requester,
held until the earlier part of its read has been queued, or dropped. Its 256 entries hold one read or sub-request
each. The static fields of an entry (``kntb_trk_static_t``) are written once, two cycles after allocation, into a 256
x 59 one-read one-write register file, and the dynamic state is held in flops, which a lookup reads without a search.
The free FIFO, open chains and counts are in ``kntb_tracker_alloc``, the match and decision in
``kntb_tracker_lookup``, the entry state with the lookup's copy of it and the status counts in
``kntb_tracker_entries``, the lists of held completions in ``kntb_tracker_park``, the cap on reads that can leave a
completion tail in ``kntb_tracker_tail_cap``, and the engine that links, frees, ends reads and ages entries in
``kntb_tracker_engine``, with its timeout tick and error log in ``kntb_tracker_timeout`` and its purge scopes and walk
position in ``kntb_tracker_scope``. The engine sits in ``kntb_tracker_control`` together with its job queue, the
registered held reports of the ingress, the purge requests, the lookup's ready and the split-read returns.

Entry state
~~~~~~~~~~~

================  =====  ===========================================================================================
Field             Width  Use
================  =====  ===========================================================================================
``state``         2      free, active, quarantine or retained
``generation``    2      generation of the issued tag (01, 10 or 11)
``source``        2      peer port of the original read
``remaining``     13     bytes of this sub-request still expected
``age``           2      timeout age, advanced by the sweep
``head``          1      the oldest unfinished sub-request of its read
``chain_last``    1      the last sub-request of its read
``errored``       1      an error completion is held at the end of the entry's list
``crossed``       1      the bytes queued so far reach a boundary of the requester (set from allocation on later
                         sub-requests)
``successor``     1 + 8  next sub-request of the same read, with ``has_successor``
``held``          7      completions held for this entry and not yet linked or freed
``reserve_left``  7      split-read pool cells taken for this sub-request and not used by held completions
================  =====  ===========================================================================================

The static fields are the original requester ID and tag, attributes and traffic class, ``bytes_after`` (the bytes of
the read after this sub-request), ``start_lower_addr``, ``end_lower_addr`` (the low seven bits of the address after
the last byte of the read) and ``first`` (the entry of the first sub-request). ``first`` is kept in 256 x 8 flops
beside the register file, because one more byte in the 59-bit word would take the register file from two macros to
sixteen.

Allocation
~~~~~~~~~~

Free entries wait in a free FIFO of 256 tags in flops, each with the generation it will be issued with. After reset
it holds every index with generation 01. The egress allocates with ``egr_trk_alloc_valid`` and ``kntb_trk_entry_t``, once per
sub-request in address order, and the tracker links the sub-requests through one open-chain register per source. The
first sub-request of a read is its head, a later one becomes the head when all before it have finished, and one
allocated after that starts as the head.

The egress registers the tracker's offer, and the allocation leaves a flop of the egress, so it reaches the tracker
one cycle after its grant. The FIFO is popped in the cycle the allocation arrives, and the entry, the link and the
counts are written in the next cycle. A grant therefore sees an offer that misses the egress's allocations of the two
cycles before. With none, one or two of them it takes ``trk_egr_free_tag``, ``trk_egr_second_tag`` or
``trk_egr_third_tag`` (the first three FIFO entries) and checks ``trk_egr_avail``, ``trk_egr_avail_second`` or
``trk_egr_avail_third``, so a source can be granted a sub-request in every cycle. A later sub-request reserves pool
cells unless ``trk_egr_head_next`` of its source was set two cycles before its allocation arrives and no allocation
of the source arrived in the two cycles before. The tracker takes this decision from two registered copies of the
flag, so it always agrees with the take of the egress.

Each peer source owns 32 entries (``TRK_RESERVED_PER_SOURCE``), and the other 160 are shared. A source is charged for
its active entries, its entries in quarantine and the retained first entries of its split reads. An entry is charged
from its allocation, also when it is put in quarantine at once, until it is free again or, as a retained first entry,
returned to the free FIFO. ``trk_egr_avail[s]`` is high when ``s`` is a peer, the FIFO is not empty, and ``s`` is
charged for fewer than 32 entries or fewer than 160 shared entries are in use. In the cycle after an allocation it
requires fewer than 31 or fewer than 159. Both forms are registered and the pending allocation only selects.
``trk_egr_avail_second`` and ``trk_egr_avail_third`` are built the same way with room for one and two more
allocations and at least two and three entries in the FIFO. Every entry that is not free is charged, so a source
that is charged for fewer than 32 entries can always allocate, whatever the other sources hold and whatever sits in
quarantine. A released entry is offered again, and its charge
is given back, two cycles later than it would be without the registers of "Completion lookup", but never early.
``trk_egr_avail`` is low during reset and in the first cycle after it.

When ``rcb_128`` of the tracker's own port is clear, the sources with ``rcb_128`` set are capped together at N
entries, the tail cap of "Cells held by tails" worked out from the registered ``SPLIT_POOL``, ``CELL_RESERVE`` and
``DESC_RESERVE`` of the own port in two registered stages. ``trk_egr_avail`` of such a source also requires their
charged entries to be fewer than N, or fewer than N − 1 in the cycle after an allocation (one and two less in the
second and third forms), and a lowered cap applies to new allocations only. Entries of such sources in quarantine
count against the cap until they leave it.

Completion lookup
~~~~~~~~~~~~~~~~~

The tracker accepts at most one lookup (``ing_trk_lookup_valid``) per cycle and answers each, in order, two cycles
after acceptance, reading the static fields and the entry state in cycle 0 and deciding in cycle 1. Every write to the
entry in cycle 0 is also applied to the registered copy. ``trk_ing_lookup_ready`` is registered and low in the first
cycle after reset, while the engine queue is nearly full (except while the own fence waits, see "Containment"), and
while the engine waits for a free cycle or a purge walk
is open. A completion matches when all of the following hold:

* the tag's index bits select an entry that is active or in quarantine;
* the tag's generation bits are 00 (an 8-bit tag) or equal the entry's generation;
* the completion is a CplD, or a Cpl with a status other than SC;
* its byte count equals the entry's ``remaining``, which is not zero;
* no fence purge of the own port is running;
* the entry was not allocated in the acceptance cycle or the two cycles before.

A matched completion delivers min(byte count, length x 4 − lower address[1:0]) bytes, a length of 0 standing for 1,024
DWs. It is the last of its sub-request when it delivers the whole byte count or its status is not SC. Poisoned
completions are matched like any other.

A CplD with status SC that is not the last of its sub-request, and whose lower address plus the bytes it delivers is
not a multiple of the completer's own boundary (``ctl_trk_rcb_128`` of the tracker's port), is malformed. It is
decided as a Cpl with status CA, uses no split-pool cells, and its result carries ``malformed``. The completer goes on
sending the rest of the sub-request. The entry goes to quarantine with ``remaining`` lowered (at once when the
completion is queued, after the splice when it is held), and the later completions of the sub-request are dropped.

===========================================================  ================
Entry and completion                                         Action
===========================================================  ================
active, head, nothing held, not being spliced, not purged    ``TRK_DO_QUEUE``
active, not purged, any other case                           ``TRK_DO_HOLD``
in quarantine, active with ``errored`` or purged, no match   ``TRK_DO_DROP``
===========================================================  ================

An entry is purged while it lies in the scope of a purge of another port, and while a stall block of the own port
holds it to end its read. A matched completion that is dropped lowers ``remaining`` as late bytes, and
releases an entry in quarantine when it is the last of its sub-request.

A queued or held completion carries the original requester ID and tag, ``first``, and the byte count ``byte count +
bytes_after``. Its lower address passes unchanged, because a translated address keeps the low 12 bits and every
sub-request starts where the one before it ended. When the last completion of the head is queued, the entry is
released, its generation advances (01, 10, 11, 01) and its tag goes to the tail of the free FIFO. Its successor
becomes the head, with a splice job when it holds completions. The tag reaches the FIFO two cycles after the release. An error completion (UR or CA) of the head is queued at
once with the byte count of every byte not yet queued, the head is released and an end job quarantines the rest of the
read. An error completion of a later sub-request is held like data, marks its entry ``errored``, and is linked when
that sub-request becomes the head, after the data before it. Nothing of the read follows it.

The first entry of a split read is not written to the free FIFO while the read is alive, because the egress marks name
a read by that entry (``trk_first``) and a second read must not take it while a later sub-request can still queue a
completion. A read is alive while one of its entries is active or the egress is still issuing it. When the first
entry would be released while its read is alive, it is retained instead. A retained entry matches no completion, is
not aged out and holds nothing. It stays charged to its source, and to the tail cap when its source is capped, until
it is returned to the free FIFO, so split reads answered only in their first sub-requests cannot take the entries
that other sources have reserved. A first entry released from quarantine is retained charged in the same way. The
uncharge of a returned entry is owed to its source. While any source is owed one, an owed uncharge is applied in
every cycle, the sources taken in turn, and an uncharge of another entry that arrives meanwhile is added to what its
own source is owed. An owed uncharge is therefore applied within three cycles for every uncharge that its source is
owed when it joins, its own included, so within 576 cycles for a source charged for 192 entries. Availability is
late, never early.

``kntb_tracker_first`` keeps, per entry, the first entry of its read (written at allocation) and, per first entry, a
count of the active entries of its read. The count is raised by every allocation that is not quarantined at once and
lowered whenever an entry stops being active. A read ends when its count reaches zero with the chain closed, or when
its chain is cancelled with a count of zero. Only a cancel of a chain still open can end a read.

Allocations, releases, uncharges, leaves and cancels are registered on entry to ``kntb_tracker_first``, and the
decisions on them are taken in the next cycle from the counts and chains as they stand, so nothing indexes the 256
counts behind the lookup's decision. A cancel decided by the lookup in the cycle of an allocation decides whether the
new entry is active, which is why the allocation also waits a cycle before it reaches the count. Every decision adds
the allocation and takes off the leave still in their registers. A read with an allocation pending is alive, whatever
leaves in the same cycle, because the leaving entry was already counted. This covers the last sub-request of a read
allocated in the cycle its chain closes, when neither the count nor the open chain shows it yet, and the checker takes
the pending allocation as keeping a retained entry's read alive. A released first entry whose read is alive then is retained, and every other released entry is
registered once more and written to the free FIFO from that register. A read that ends in the cycle of the decision
sends its own end event, so a first entry retained for it is still returned. A retained entry is marked retained from
the second register, and until then it is free in the entry state but in neither the FIFO nor the queue. Its uncharge
is dropped, and the uncharges of other entries reach the counts one cycle later than the release. The retained first entries of the reads that end in a cycle are written to
a return queue of ``TRK_RETURN_DEPTH`` (8) indexes in flops, and the queue writes its head to the free FIFO once per
cycle, beside the registered release. The ends are registered before they reach the queue, and when the queue is
empty the first of them goes to the free FIFO from that register, in the cycle a direct write would have given. The FIFO thus takes at most two writes per cycle. An entry stays in the retained
state until it leaves the queue, and one that is in the queue is not taken as ended a second time, so an entry is never
returned twice.

In one cycle, the lookup or the engine can end one read, by the last entry of the read stopping or by a cancel of its
chain, and both events of one cycle then belong to the same read. The lookup and the engine never act together, except
that a pass of a purge over the open chains cancels the chain of one source per cycle without taking the engine's
cycle. So at most two reads end in a cycle, and the queue grows by one entry only in a cycle of such a pass. A pass
visits each source once, and only the three peer sources have open chains, so one pass adds at most three entries to
what the queue held. A chain cancelled by a pass is opened again only by a new read, whose first sub-request must be
answered before a later pass can end it, while the queue drains one entry per cycle. The depth of eight is twice the
four that one pass can leave, and the checker asserts that it is never exceeded.

A read therefore keeps its first entry from its allocation until at least two cycles after its last completion or its
error completion has been queued, or until the purge of its requester has ended it. This costs the split read one entry
of the free FIFO between the end of its first sub-request and the end of the read. Progress is kept, because only the
read that a source is issuing can have sub-requests still to allocate, and every other retained entry belongs to a read
whose sub-requests are all issued and end by their completions or their timeout. The checker asserts that every entry is
exactly once free, active, in quarantine, retained, in the registered release or being allocated, that the first entry
of the read of every active entry is not free, that a retained entry holds no completion and belongs to a read that is
alive or waits in the return queue, that the queue never holds more than its depth, and that the count of a read never
reaches its upper bound.

Held completions and operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress turns ``TRK_DO_HOLD`` into an ``ENQ_HOLD`` and reports the descriptor index one cycle after the buffer
accepts it (``ing_trk_held_valid``, ``ing_trk_held_entry``, ``ing_trk_held_desc``), and ``kntb_tracker_park`` appends
it to the entry's list, a linked list over descriptor indexes in flops. ``held`` counts a completion from its lookup.
A held completion that the ingress dropped is reported with ``ing_trk_held_dropped`` and ``ing_trk_held_cells``, and
its cells go back to the pool at once. The engine emits its operations on the result port with ``lookup`` low, in
cycles without a lookup result, against four operation credits returned by ``ing_trk_op_credit``.

================  ===========================================================  =====================================
Operation         Fields                                                       Buffer operation
================  ===========================================================  =====================================
``TRK_DO_LINK``   ``source``, ``desc_idx``                                     ``ENQ_LINK`` into queue [source][CPL]
``TRK_DO_FREE``   ``source``, ``desc_idx``                                     ``ENQ_FREE``
``TRK_DO_SYNTH``  ``source``, requester ID, tag, ``first``, byte count, lower  ``ENQ_SYNTH`` of a Cpl without data
                  address, status, attributes, traffic class
================  ===========================================================  =====================================

A splice job links the held completions of a new head one per cycle, oldest first, while later completions of that
entry are held behind them. An end job walks the rest of a read, putting each entry in quarantine (age 0) with its
held completions freed, or releasing it when it expects no more bytes. Every entry it puts in quarantine gives its
split-pool cells back, and the egress would issue the next sub-request with them, so a read that is still being issued
is cancelled no later than the cycle in which the first of its entries goes to quarantine or is released. The egress is
then told to stop the read (``trk_egr_cancel_valid``, ``_source``, ``_index``), and a sub-request allocated after the
cancel is put in quarantine at allocation. The lookup ends a read at its head, and cancels it when that head is the
head of its source's open chain, which the allocation keeps in flops and moves with every promotion. The splice of an
errored entry, an end job, a timeout and a purge walk cancel the read of the entry they put in quarantine when the
first entry of that read (``entry_first_q``) is the first entry of its source's open chain, compared from flops. An end
job checks this at every entry, whether or not an earlier step cancelled the read, so an error held behind a head that
ended with data also stops the egress before any cells go back. The engine decides from a registered copy of its
entry, usable from its second cycle on the entry and not in the cycle after another write to it. Late bytes of the
entry are the one write of the lookup that can be taken into the copy, as "Containment" describes. The engine itself
writes only the ``state``, ``head``, ``age`` and ``held`` fields of an entry, never ``remaining``.
``kntb_tracker_engine_checker`` asserts that a copy the engine acts on equals its entry as the engine is shown it.
That is the entry itself, except for the head that a stall block holds, which is shown with the ``remaining`` it had
before its first late completion. A job starts two cycles after it is taken at the earliest.

Built completions
~~~~~~~~~~~~~~~~~

Every CA that the engine builds (for a timeout, a fence or block walk, or the pass over the reads being issued) takes
one of the sixteen descriptors that buffer ``x`` keeps for built completions until the egress of its requester has
taken it. ``kntb_tracker_room`` counts these descriptors per requester. Each peer requester owns two of them
(``TRK_SYNTH_OWN``) and the other ten are shared. A requester has room while it holds fewer than its own two, or
while the three requesters together hold fewer than ten beyond their own. The count of requester ``r`` rises with
every ``TRK_DO_SYNTH`` toward ``r`` and falls with every descriptor given back, reported from flops of the slice:

=============================  ==============================================================================
Signal                         Pulse
=============================  ==============================================================================
``cbuf_trk_synth_release[f]``  a built-completion descriptor is freed through free source ``f`` (each egress,
                               and the buffer itself), toward ``cbuf_trk_synth_dest[f]``
``cbuf_trk_synth_discard[r]``  an ``ENQ_SYNTH`` toward unavailable ``r`` is discarded at the enqueue port
``ing_trk_synth_skip[r]``      the ingress skips a built completion toward unavailable ``r``
=============================  ==============================================================================

The release pulses come from the flops that release the charge of the freed descriptor, one cycle before the
buffer lowers its own count, so the tracker never counts fewer descriptors in use than the buffer. The room flags
(``room_q``) are registered from the counts of the next cycle. The engine emits a CA only with room for it, so
``cbuf_ing_synth_ready`` is always set when a CA reaches the head of the operation stream of the ingress, and a
requester that withholds completion credits can hold at most twelve descriptors while the others keep their own
two. ``kntb_port_slice_checker`` asserts that a CA at the head of that stream never waits for
``cbuf_ing_synth_ready``, and ``kntb_tracker_checker`` that a CA is emitted only with room and that the counts never
exceed sixteen.

The engine checks the room of a requester before it takes on a read. A walk checks it at the head of each read
(``ENG_PURGE``), before it links any held completion, so a read is answered whole or left whole. The fence walk of
the own port never waits for room. It appends a read whose requester has no room to a list of that requester and
steps on at once. This is safe only under a fence, because the fenced ingress looks nothing up and no other unit
changes a listed head. The lists are kept in flops as a next index per entry and a head, a tail and a count per
requester. Whenever a requester with a listed read has room, has been given up or is purged, the engine takes the
read at the head of its list between two walk steps or when idle, and answers it as the walk would. A list whose
requester has no room holds up no other list. The walk steps over a listed entry, a job of a listed entry is dropped
(the list links its held completions), and the sweep does not time out a listed head.

A block walk, whose entries the lookups still change, waits instead for a requester without room until that
requester has gone ``TRK_ROOM_WAIT`` (1,024) cycles in a row without room, and from then on leaves every read of it
that finds no room, for the rest of the round of the own port's purge. The pass over the reads being issued checks
the room at each source and never waits. A sweep checks it before it
times out a head and waits for it in the same way as a walk, and passes over the head of a requester that has gone
``TRK_ROOM_WAIT`` cycles without room. The head keeps its age, and a new sweep starts as soon as a requester passed
over has room again or has been given up. A read whose requester has no room is left as it is, and the engine goes
on (see "Containment" for the walks). Lookups go on as usual.

A requester that has had no room for 65,536 cycles (``TRK_ROOM_HOLD``, the limit of a held release) is given up
until it has room again. A walk then ends each of its reads as after an error, without a CA, as it does for the reads
of a purged source, and the pass over the reads being issued cancels its read without an answer. A timeout still
raises its error event but emits no CA. Each read so ended pulses ``trk_regs_unanswered`` and counts in
``TRK_UNANSWERED`` of the register manual.

The shares and the wait were chosen from the round trip of a CA, from its emission to the release pulse, measured
in the top-level tests with a monitor outside the repository.

=======================================================  ========  =======  =========
Test                                                     Minimum   Mean     Maximum
=======================================================  ========  =======  =========
``reset_containment`` (three events under random load)   15        23-25    82
``contain_ca_order`` (CAs stamped behind 32 writes)      44        124      897
=======================================================  ========  =======  =========

A walk takes at least six cycles per read that gets a CA, so a requester that takes its CAs at once needs about
four descriptors, and one whose CAs wait behind posted writes needs all that the buffer keeps. The twelve that one
requester can hold keep the walk of ``contain_ca_order`` at its earlier pace (worst CA 1,842 cycles after the event
before and after the change). Under a fence a requester that withholds its CAs costs the other requesters nothing
but the steps over its listed reads, and their two own descriptors then carry their CAs at one per half round trip.
Under a block it costs them one wait of 1,024 cycles per round.

Split-read pool
~~~~~~~~~~~~~~~

The egress takes one pool cell per 64 bytes for every sub-request after the first. ``reserve_left`` starts at that
count and falls by the cells of every completion held for the entry. When the entry stops being active it is given
back on ``trk_cbuf_split_return_valid`` and ``trk_cbuf_split_return_cells`` two cycles later. ``trk_egr_head_next[s]``
(from flops) is set while the read that source ``s`` is issuing has sub-requests left, none in flight and has not
ended, and a sub-request allocated then starts as the head and reserves nothing.

Every later sub-request keeps its cells for a whole completion latency. With ``L`` cycles of latency and a pool of
``C`` cells, 4 KB reads split at 512 bytes reach about ``C x 8 / (7 x L)`` beats per cycle. At 1.5 µs (863 cycles) a
pool of 128 cells gives about 0.17, and 90% would need about 680 cells, more than the buffer holds.

Timeouts
~~~~~~~~

A tick comes every ``timeout_cycles >> 2`` cycles from a counter cleared by reset. Each tick starts a sweep that
visits one entry per cycle in index order and advances the age of every active or quarantined entry up to 3. An active
head with bytes outstanding, nothing held and age 3 times out, and an entry in quarantine with age 3 is released. A
tick during a sweep starts the next sweep when it ends, engine jobs take priority over the sweep, and the sweep waits
a cycle at an entry whose lookup is accepted. A read therefore times out three to four ticks after its head was
allocated plus the sweep latency, between 0.75 and about 1.0 times the programmed timeout. Only heads time out.

A timeout emits ``TRK_DO_SYNTH`` with status CA, byte count ``remaining + bytes_after`` and lower address
``end_lower_addr`` minus that byte count, raises ``trk_regs_err`` with ``ERR_TIMEOUT`` one cycle later, puts the head
in quarantine, cancels the read if it is still being issued, and walks the rest of the read as an end job does. The
error event carries a memory read header with the original requester ID, tag, attributes and traffic class, and the
byte count and lower address of the error completion that the requester receives. Because the egress still holds the
queued bytes after the requester's last boundary ``R`` and sends them in that completion, the logged lower address is
the last multiple of ``R`` at or below the end of the queued bytes (``start_lower_addr`` while ``crossed`` is clear),
and the logged byte count runs from there to the end of the read. For a 512-byte read at 0x00 toward a requester with
``R`` of 128, after one 64-byte completion, the operation carries 448 bytes at 0x40 and the log 512 bytes at 0x00.

An entry enters quarantine when its read times out, when its requester is contained or blocked, or when a completion
of it is malformed. It leaves when the bytes it expected have arrived (late completions are matched by index,
generation and byte count, and dropped) or at the sweep after its age reaches 3. The bytes of a completion that
arrives while the purge of the entry's requester is open count in the same way, whether the walk has reached the
entry or not, and so do those of an entry that a block holds, so an entry whose bytes all arrive leaves quarantine
without waiting for the sweep. A late completion
never matches a reused entry whose generation has come round again, nor, with 8-bit tags, a reused entry with the
same index. An entry in quarantine stays charged to its source until it leaves (see "Allocation"), so quarantine
uses the source's own reservation and the shared pool and never the entries reserved for the other sources.

Status counts
~~~~~~~~~~~~~

``trk_regs_allocated`` and ``trk_regs_quarantined`` (9 bits each) count the entries that are active or retained and the
entries in quarantine, from flops loaded every cycle, one cycle late. They never count one entry twice, and the free
entries are 256 minus their sum, less an allocation taken from the FIFO and not yet written.

Containment
~~~~~~~~~~~

The tracker answers every pulse of ``ctn_purge[x]`` with exactly one pulse of ``trk_ctn_purge_done[x]``, and the
engine takes purges before any job. A fence pulse of the own port is held until ``ing_trk_lookup_idle`` shows that
the ingress has passed on every completion it received before the fence, because those completions are forwarded.
Until then they are matched as usual, and the walk answers only the bytes that are still missing. The ingress takes
nothing new while fenced, so the wait lasts until the last completion in its header queue has had its lookup.

No lookup makes an engine job while the own fence waits, because the jobs already queued do not run while a walk is
open, and a block walk of the own port can be open for most of the containment limit. The lookup is therefore
accepted whatever the number of jobs queued, in every other cycle while a walk is open. Two decisions change for this:

* The last completion of a head whose successor would need a splice (it holds completions, has no bytes left or is
  ended by an error completion) is queued, but the head is neither released nor promoted and is left with no bytes
  expected, as at a block walk (below). The fence walk links what the successor holds.
* An error completion of a head with a successor is held like one of a later sub-request and marks the head
  ``errored``. The fence walk links it, which answers the rest of the read, and releases the chain.

From the pulse until the answer no completion of an entry in the scope of ``x``
(the entries whose source is ``x``, or every entry for a fence purge of the own port) is queued or held. For another
port ``x``, a completion that matches its entry is taken as late bytes: its bytes are taken from ``remaining`` and it
is dropped. When that entry is the one the engine holds, the new ``remaining`` is also written into the engine's copy,
and a completion that matches nothing changes nothing, so the walk keeps its copy through a stream of such
completions. Only a late completion that releases the held entry from quarantine makes the engine read it again, which
happens at most once per entry and costs one cycle. A stall block of the own port is the exception (below). For a
fence purge of the own port every completion is dropped unmatched, because every entry is released. The walk sees a
fixed set of reads.

There is one walk, which visits the entries in index order, wrapping at the last, and takes each read at its head,
following the successors. A purge joins the walk between two entries, or starts it where the last walk stopped, and
records that index. A port leaves the walk after exactly one full pass and is answered after a pass over the reads
being issued (four steps, one per source), shared by the ports that leave at the same step. The walk of a block
answers a read being issued when it takes the read's head, so after a block the pass answers only a read being
issued with no sub-request in flight, as after a fence, and cancels any other chain still open. When a fence or a block of the own port is in the walk, every entry gets the own-port treatment of that purge,
except the reads of a source whose own purge is open as well.

A pulse of a port that is still pending or in the walk joins that purge. A port in the walk is given a new start index
at the next step, so its pass goes round until it comes back to the point where the second pulse joined. Its two
answers come one cycle apart once the port has left the walk and its pass over the reads being issued. A pulse that
arrives while the port is only in that last pass starts a purge of its own. The fence flag of a pending pulse is kept
apart from the flag of the purge being worked on and is taken over only when the pulse leaves the pending set, because
the fence of the own port can arrive while a block walk of the own port is still open. A fence
that joins a pending block of the own port turns it into a fence walk. A port is purged again only after its purge has been
answered, or once with the fence while its block purge is open.

========================================================  ==========================================================
Purge                                                     Work
========================================================  ==========================================================
Another port ``x``                                        Every read of source ``x`` is ended as after an error,
                                                          without an error completion. Its entries go to quarantine,
                                                          their held completions are freed, and the read that ``x``
                                                          is issuing is cancelled.
The own port, fence                                       Every read gets its answer. The head's held completions
                                                          are linked, and so are those of each later sub-request
                                                          whose predecessor the linked data has finished, as a
                                                          splice would do. One CA then covers the bytes not yet
                                                          queued, unless a linked error completion has answered
                                                          them. Other held completions are freed, and every entry is
                                                          released with its generation advanced, without quarantine,
                                                          because the ingress drops everything until the release. A
                                                          read being issued with none in flight is answered from the
                                                          fields of its last sub-request, kept per source, and every
                                                          read being issued is cancelled.
The own port, fence, read of a source with an open purge  No answer, because that source's queues are detached. Held
                                                          completions are freed and entries released.
The own port, block                                       Every read gets one CA for the bytes not yet queued, after
                                                          the head's held completions are linked, unless an error
                                                          completion has already ended it. A read still being issued
                                                          is cancelled first. The head and later entries go to
                                                          quarantine, because the blocked host may still answer
                                                          them.
========================================================  ==========================================================

A block freezes no lookup, so a completion of a read that the walk has not reached is delivered as usual and the
walk later answers only the bytes still missing. The walk takes a head only in a cycle without a lookup result, so
that no completion finishes the head as it is selected. While it ends that read, every completion of the entry the
engine holds is dropped as late bytes, so that no error completion is held behind the CA. The lookup lowers
``remaining`` in the entry, but such a completion is not forwarded into the engine's copy. The engine reads the entry
again in the next cycle instead, and for the head it is shown the ``remaining`` from before the first such completion
of the block. The CA is built from that count, so it still covers the dropped bytes, which were never queued. The
entry keeps the lowered count, and a head whose bytes have all arrived by the time the engine would put it in
quarantine is released instead.

Because the lookup still promotes successors during a block walk, a read could move its head onto an entry that the
walk has already passed and so miss its CA. The last completion of a head whose successor lies between the walk's
start and its current index is therefore queued, but the head is neither released nor promoted and is left with no
bytes expected. The walk reaches that head later in the same pass and answers the rest of the read. The pass over the
reads being issued follows the walk, as for the other purges, and a fence that joins the block turns the rest of the
walk into a fence walk, which releases the entries that the block put in quarantine. Management cannot release the
block before its purge has been answered.

The egress of the own port registers the block pulse of ``ctn_purge`` and grants nothing from the second cycle after
it, so its last read toward the blocked host is granted in the cycle after the pulse. That read reaches the tracker
two cycles after the pulse and is written three cycles after it. The tracker registers the pulse and an idle engine
takes it a cycle later, so the walk can act on its start entry in the third cycle after the pulse, the cycle in which
that allocation is written there. The engine therefore takes an entry as changed from the cycle it leaves the free
FIFO and reads it again once it is written. The walk reaches every other entry later, so no read that the egress
grants before it stops can lie behind the walk.

A fence of the own port lists the reads of requesters without room (section "Built completions"). Its purge is
answered once the pass is done, every list is empty and no read was left. Until then it waits off the walk with
lookups frozen. A block of the own port waits for room for a CA only as long as section "Built completions" allows.
A read whose requester has no room after that is left whole. Under a fence or a block, so is a read being issued of
that requester in the pass over the reads being issued, which also leaves its chain open. When the pass ends with
any read left, the purge of the own port is not answered. It leaves the walk and waits, freezing lookups as before for a fence, until one of the requesters it
left has room or has been given up. It then joins the walk again like a new pulse, with a new start index, and the
next pass takes what it left. The requesters it did not leave have been answered by then. A pulse of the own port
during the wait joins as usual. A requester that withholds its credits therefore delays only its own answers
under a fence, and under a block delays the answers of the others by at most the 1,024-cycle wait of each round.
Its own answers and the done pulse of the purge wait at most the 65,536 cycles after which it is given up, and one
more pass for a read that was left.

While a walk is open the lookup is accepted in at most every other cycle, and a sweep yields to a purge. Apart from
waits for operation credits, a pass takes at most 3 cycles per entry outside the scope, 6 per head and 7 per later
entry of a read in the scope, and 2 per held or error completion. For another port holding 192 entries (its
reservation and the whole shared pool) in single-entry reads, 64 other entries and 256 held completions, a pass takes
at most 1,856 cycles. If those 192 entries are later entries of long reads the bound is 2,048 cycles before the pass
over the reads being issued, so that load is not covered with margin. The held completions that the walk frees reach
the buffer as ``ENQ_FREE``, which shares the read port and the release with the walk of the buffer for the same purge
(section Cell buffer, Descriptors and queues). A buffer walk of descriptors without cells holds the first
``ENQ_FREE`` until its lists are walked, at most ``2 x D + 32`` cycles, and a one-cell ``ENQ_FREE`` takes up to four
cycles while the ingress also drops at full rate, twice what the tracker walk spends on it. These waits for operation
credits are not in the figures above.

Counted from the engine's states, a block walk of the own port takes up to 8 cycles per head of a read with nothing
held (6 without the waits for a lookup-free cycle and for the static-field read), 5 per later sub-request in the end
job and 3 more when the walk index passes it, 3 per entry that is not a head, and 2 per held completion, apart from
waits for operation credits. 192 single-entry reads toward a silent host, with 64 free entries, then take up to 1,728
cycles before the pass over the reads being issued. A tracker full of such reads can take 2,048 cycles, so that load
is not covered with margin. The largest load measured is 15 reads in 21 entries, whose block purge took under 600
cycles.

The fence walk of the own port runs without lookups, because the ingress is idle by then. Apart from waits for
operation credits it takes at most 2 cycles for every entry that the walk index passes and that is not a head, 5 for a
head, 4 for each later sub-request that the walk moves on to from the one before it, and 1 for each held completion
that it links or frees. A later sub-request therefore costs 6 cycles in all, counting the step of the walk index over
it.

Local unit
----------

Each port has a local unit (``kntb_local``) that serves the local queue of its own cell buffer. The queue holds BAR0
accesses and rejected non-posted requests of the own host, in arrival order. The unit pops it in order, sends BAR0
accesses to the register file and builds the completions that the egress of the same port sends as internal TLPs.

Flow
~~~~

The unit pops the local queue while its registered hint says the queue is not empty, it holds a pop slot and fewer
than eight descriptors are in flight. A descriptor is in flight from its pop request until its free has left the unit,
or until the buffer answers the pop as empty. Every queue inside the unit has eight entries. None can overflow,
including the queue of register responses, which has no ready.

The queues hold the returned descriptors (request), the BAR0 reads and rejects awaiting their completion (pending),
the register read responses (response), the built internal TLPs with their descriptor index and purge mark (internal),
the built stand-in CAs (stand-in), and the descriptor indexes to free, answered requests apart from writes (free).

A BAR0 descriptor becomes a ``kntb_bar0_req_t`` (write for a MWr, offset from address bits 15:2, two DWs for a length
of 2, the byte enables, and data from the low 64 bits of the cell list). It is sent from a flop while the unit holds
one of the ``REGS_BAR0_SLOTS`` (4) slots of the register file. A write is done when it is sent. A read waits in the
pending queue for its response, and a reject enters the pending queue directly.

The head of the pending queue is built into an internal TLP when it is a reject, or when it is a read whose response
has arrived. A read answered without error gets a CplD with the response data. A read answered with an error and a
``LOCAL_REJECT_CA`` get a Cpl with status CA, and a ``LOCAL_REJECT_UR`` a Cpl with status UR, all three of length 0.
The completion carries the requester ID, tag, attributes and traffic class of the request and
``ctl_local_port_cfg.bdf`` as completer ID. For a memory read (MRd or MRdLk) the byte count and lower address are
those of a completion carrying the whole request, and for any other request they are 4 and 0. Every internal TLP is
stamped, in the cycle it is built, with ``ing_local_posted_enq_seq`` of every port, except a ``LOCAL_REJECT_CA`` whose
descriptor has ``peer_valid`` set. The ingress sets ``peer_valid`` and ``peer_port`` on every request that passes its
checks toward a peer, so such a CA answers a read toward an unavailable peer, refused at the ingress or answered by a
purge of its queue. It takes ``ing_local_posted_enq_seq`` of ``peer_port`` and ``egr_local_retired_seq`` of every other
port. A CA for a BAR0 read of another length has ``peer_valid`` clear. A BAR0 write descriptor is freed after the
write has been sent, and a read or reject descriptor after the egress pops its internal TLP. Answered requests are
freed ahead of writes.

A CA built with ``peer_valid`` set (a stand-in CA) enters the stand-in queue, which holds the index, the completion
fields and the stamp, and every other built completion enters the internal queue. A register flag
(``offer_stand_in_q``) selects which head is offered on ``local_egr_*``. The stand-in head is selected when its stamp
is met against ``egr_local_retired_seq`` and ``ing_local_posted_enq_seq`` and the internal queue is empty, its head is
unmet or an MSI-X write waits (``msix_local_waiting``, the ``msix_egr_valid`` of the port), and the internal head
otherwise. Stamps for the own port are ignored, as in the egress. The flag changes only in a cycle in which the offered
head is popped or dropped, is absent, or is unmet, and an internal head counts as unmet while an MSI-X write waits. The
egress evaluates the same window check on the offered TLP and registers it, and it does not offer an internal head
while ``msix_egr_valid`` is set, so an offer that was held in the cycle before it changed is never granted, and the
egress sees the new head one cycle later. ``local_egr_stand_in`` is set while the stand-in head is offered. The
internal queue therefore keeps build order, and a stand-in CA leaves behind an earlier completion only while that
completion is met and no MSI-X write waits.

The internal queue is a ring with a valid and a mark bit per entry. The stand-in queue has no marks, because a CA
keeps its content at a purge. When a fence purge of port ``x`` arrives
(``ctn_local_purge`` with ``ctn_local_purge_fence``, registered), every queued completion, and the one built in that
cycle, whose stamp for ``x`` lies in the outstanding window of ``x`` against ``egr_local_retired_seq`` is marked, and
bit ``x`` of ``local_ctn_purge_done`` pulses in the next cycle. Purges of several ports in one cycle mark every
completion that any of them finds unmet. A block purge marks nothing and is answered in the same way. A marked
register-read completion with data is presented as a Cpl with status CA, length 0 and no data, keeping its byte count
and lower address, and error completions stay unchanged. The mark is set exactly when the egress holds the completion
unmet in the next cycle. A completion is never taken in the cycle its content changes.

While its own port is fenced (``ctn_local_fenced``, registered) the unit offers nothing to the egress and sends no
register access. Every internal TLP that reaches the head of its queue and every request leaving its request queue is
dropped and its descriptor freed once. The internal queue is dropped first and the stand-in queue after it, one TLP per
cycle. A purge of the own port while it is fenced is answered only once no descriptor
is in flight. It can be answered long after the purge when a register read is still outstanding. A block purge of the
own port granted in the cycle the fence rose waits in the same way, so the unit counts the purges of the own port that
wait for the drain and answers each of them, one per cycle. Every BAR0 request
dropped from the request queue gives one pulse on ``local_regs_bar0_drop``, and every register-read completion dropped
at the head of the internal queue one pulse on ``local_regs_read_drop``, both in the next cycle. Rejects give none.
``local_egr_read`` marks the offered internal TLP as a register-read completion, so that the egress can count one that
it stops at its transmit port.

A block of the own port drops the completions built for the earlier requests of its host. The unit registers
``ctn_local_unavail`` and sets a drop flag in the cycle after the registered block purge of the own port
(``ctn_local_purge`` without ``ctn_local_purge_fence``). The flag stays set until the registered level falls at the
release. While it is set the unit offers nothing to the egress and drops the head of either queue, the internal
queue first, whatever its stamp, as while fenced. Each dropped TLP frees its descriptor and gives one pulse on
``local_regs_read_drop``, a reject or stand-in CA included. Requests keep leaving the request queue and BAR0
accesses keep reaching the register file, because the blocked host can still send BAR0 writes, and a read that
returns during the block is built and then dropped. The egress holds its grants over the same cycles, from the cycle
after its registered purge pulse until the cycle after its registered ``ctn_egr_unavail`` falls, so a dropped head is
never granted. The block purge is still answered in the cycle after it arrives. A descriptor that
the unit pops after the release is answered as usual, also when its host sent it before the block.

Register file and partition manager
-----------------------------------

The register file (``kntb_regs``) holds every programmed value of the bridge and serves the management processor
through AXI4-Lite and each host through the BAR0 queue of its own port. The register map is given in the register
manual. Every scalar value leaves the unit as ``regs_cfg`` straight from its flops, and the firewall tables as
``regs_ing_fw_table``. BAR4 segment entries live in the translation RAM of each ingress and are written and read back
through ``regs_ing_seg_wr`` and ``regs_ing_seg_rd_*``.

The AXI4-Lite slave is ``kntb_regs_axil``. ``kntb_regs_engine`` holds the BAR0 request queues, the arbiter, the access
register, the decode, the responses and the lookup commit. ``kntb_regs_cfg`` holds the configuration, firewall, lock
and interrupt enable flops and the staging registers, ``kntb_regs_lookup`` the reads that wait for another unit
(segment words, pair counters), ``kntb_regs_contain`` and ``kntb_regs_status`` the containment and port status blocks
with their ``kntb_regs_drop_counter`` counters, ``kntb_regs_read`` the read multiplexer, ``kntb_regs_err`` the error
capture and ``ntb_mgmt_irq``, ``kntb_regs_doorbell`` BAR0 page 4, and ``kntb_regs_msix`` the MSI-X tables and pending
bits. Register kinds and the address decode are in ``kntb_regs_pkg``.

Slice boundary
~~~~~~~~~~~~~~

Every value that enters a slice passes a flop of the register file and a flop of ``kntb_regs_slice``, one per slice
outside the register file, which feeds the ingress, cell buffer, egress and tracker. Every report of a slice (errors,
segment read data, tracker counts, drop pulses, injection done) enters an input flop of ``kntb_regs``,
``kntb_regs_status`` or ``kntb_regs_contain``. The BAR0 requests of the local unit and the MSI-X requests toward
``kntb_msix`` are flow controlled by slots that the sender counts.

The copies in ``kntb_regs_slice`` have no reset. They load in every cycle, also while the reset is asserted. From the
first clock edge of the reset on they hold the reset values of the register file. Only the pulses (segment write
valid, segment read request and lookup commit) are reset.

A BAR0 request enters a queue of ``REGS_BAR0_SLOTS`` (4) entries per port. The local unit starts with four slots and
gets a slot back with each pulse of ``regs_local_req_credit``, which the register file registers in the cycle it
grants the request.

Access engine
~~~~~~~~~~~~~

Five requesters (hosts 0 to 3 and management) are arbitrated round robin, the hosts through the heads of their BAR0
request queues. A grant loads the access register, which holds one access of one or two DWs, pops the queue and
returns a slot. A new access is granted in the cycle the previous one finishes. Single-DW accesses run at one per
cycle and a two-DW access takes two cycles.

The engine has three stages. The DW about to execute sits in a register of its own. In the execute stage its offset is
decoded into a register kind, a port and an index, and a write updates its flops at the end of the cycle. The decoded
selection of a read is registered, and in the second stage ``kntb_regs_read``, ``kntb_regs_doorbell`` and
``kntb_regs_msix`` each select their data into a register of their own. The third stage picks one of the three and
builds the response. A read therefore sees every write of earlier accesses and none of later ones. Read responses to
host ``p`` leave on ``regs_local_rsp`` three cycles after the last DW executed, in execution order. The register file
never sets ``regs_local_rsp.error``.

Management uses one AXI4-Lite front end that holds an address and data pair for writes and an address for reads. When
both a write and a read wait they alternate. The ready signals are held low in reset and in the first cycle after it.

The registered fence of port ``p`` also reaches the arbiter. A host access granted while its port is fenced writes
nothing, logs nothing and reads nothing remote, and for a write ``engine_bar0_drop[p]`` pulses once. A read still
returns a response of zero, because the local unit pairs every response with a read it sent, and the local unit drops
that completion and counts it. A dropped write into the lookup page still pulses ``regs_ing_lookup_commit``. The fence
reaches the arbiter and the local unit in the same cycle.

Commit of lookup state
~~~~~~~~~~~~~~~~~~~~~~

A write to a segment high word builds the 64-bit ``kntb_segment_t`` from the staging register of its requester and
registers it on ``regs_ing_seg_wr`` of the view port. Writes to BAR2 bases, apertures, window enables, sizes, the
firewall enable and firewall entries update flops. The new value leaves the register file in the cycle after the
execute stage and reaches the slice one cycle later. When the access is a host write into the lookup page,
``regs_ing_lookup_commit`` of that host pulses with the new value through the same flop, once for a two-DW access
after its second DW, also for a write that a lock bit discarded and for an unmapped offset of the page. The AXI4-Lite
write response is raised at least one cycle after the new value has reached the slices.

A segment read holds the access until ``ing_regs_seg_rd_valid`` has passed the input flop and proceeds in the
following cycle, about six cycles plus the latency of the ingress. A management read of a pair counter is held in the
same way. ``kntb_regs_lookup`` sends one request on ``regs_stats_rd_valid`` with reader 4 (management), and the access
proceeds in the cycle after ``stats_regs_rd_valid``.

Doorbells and messages
~~~~~~~~~~~~~~~~~~~~~~

The doorbell state is written only by register accesses. It changes at most once per cycle, in the execute stage.
Doorbells, masks and vector maps are kept per ordered pair, messages and their full flags per ordered pair, and
scratchpads per unordered pair (six blocks of eight). The decode gives the view port and the peer, and the block of
the view port itself is unmapped. An access that raises an interrupt registers one raise (host and vector) at the end
of the execute stage.

MSI-X
~~~~~

``kntb_regs_msix`` keeps the tables (address, data, mask) and pending bits of all four hosts in flops. A raise sets
its pending bit in the next cycle while ``msix_enable`` of the host is set. In every cycle, each host whose MSI-X is
enabled and not function masked and that holds a free slot sends one pending vector that is not masked. A mask of the
vectors above the last one sent makes the choice round robin. The send clears the pending bit (a raise of the same
vector in the same cycle keeps it set), reads the entry and registers it on ``regs_msix_req``. The register file holds
``MSIX_SLOTS`` (4) slots per port and gets one back per ``msix_regs_credit``, which comes about six cycles after the
send when the egress takes the write at once.

Each slice has a ``kntb_msix`` unit between the register file and the internal source of its egress. It registers the
request, builds the internal TLP (MWr of one DW, requester ID ``bdf`` of the port), stamps it with
``ing_local_posted_enq_seq`` of every peer in that cycle, and queues it. Stamping after the raising access has
executed is safe, because the posted writes that must go first were enqueued before that access left the BAR0 queue.
The head is offered on ``msix_egr_valid`` and ``msix_egr_tlp`` and taken by ``egr_msix_pop``. While the own port is
fenced (``ctn_msix_fenced``) nothing is offered and the head is dropped in every cycle.

The queue is a ring of ``MSIX_SLOTS`` entries with a valid and a mark bit each, marked at a fence purge of port ``x``
(``ctn_msix_purge`` with ``ctn_msix_purge_fence``) like the internal queue of the local unit, against
``egr_msix_retired_seq``. A block purge of the own port (``ctn_msix_purge[PORT]`` with ``ctn_msix_purge_fence[PORT]``
clear) marks every queued write, and the one registered in that cycle, whose stamp for any peer lies in its outstanding
window. The unit then keeps marking in this way, in every cycle, every write queued or registered until
``ctn_msix_unavail`` (registered) falls at the release. The egress frees every posted write toward the blocked port,
also one that reaches its queue after the purge began, so each marked write would otherwise leave after the release
without the writes it was ordered behind. A block purge of a peer marks nothing. A marked write is never offered. It is popped at the head in the cycle it gets there and its
slot is given back. The unit sends no done pulse to containment. Every write dropped at the head, fenced or marked,
gives one pulse on ``msix_regs_write_drop`` in the next cycle.

Statistics and containment
~~~~~~~~~~~~~~~~~~~~~~~~~~

``kntb_regs_contain`` registers ``ctn_regs_status``, ``ctn_regs_event``, ``ing_regs_drops`` and
``egr_regs_stale_drop`` on entry. ``FENCE_DROPS`` of port ``p`` adds the ``fenced`` count of ``ing_regs_drops[p]`` and
bit ``p`` of ``egr_regs_stale_drop`` of the other egresses, up to six in one cycle. A write of 1
to ``CONTAIN_RELEASE`` of port ``p`` leaves on ``regs_ctn_release[p]`` from a flop in the next cycle. A containment
event sets interrupt class 7 of its port in ``kntb_regs_err``.

Each drop counter is a ``kntb_regs_drop_counter``. It registers the clear after the decode and adds the drops of the
clearing cycle to zero, saturating at ``0xFFFF``. A fenced BAR0 request is counted by the one unit that drops it.

``PURGE_DROPS.MSIX`` adds ``msix_regs_write_drop`` and the two bits of ``egr_regs_msix_drop``,
``PURGE_DROPS.READ_CPL`` adds ``local_regs_read_drop`` and the two bits of ``egr_regs_read_drop``, and ``BAR0_DROPS``
adds the ``bar0`` bit of ``ing_regs_drops``, ``local_regs_bar0_drop``, ``cbuf_regs_bar0_drop`` and
``engine_bar0_drop``. Each can add up to three or four in one cycle.

A write to ``ECC_INJECT`` that sets ``ARM`` while it is clear loads the fields and sends one request on
``regs_cbuf_ecc_inject[p]`` from a flop. ``ARM`` clears on ``cbuf_regs_ecc_inject_done[p]``, and writes while it is
set are ignored.

Errors
~~~~~~

Each port has five error sources, the ingress, cell buffer, egress, tracker and the register file itself, which
reports ``ERR_BAR0_ACCESS`` for unmapped and locked host accesses. Three more sources carry the corrected cells that
egress ``p`` read from each peer buffer (``cbuf_regs_cell_corrected[q][p]``, lowest in the capture order), each as
``ERR_ECC_CORR`` with a zero header. Every source may report once per cycle. Counters add the number of reports of
their code in that cycle and saturate. The first-error capture takes the lowest source of the first cycle with a
report. Clears are registered after the decode and reach ``kntb_regs_err`` one cycle after their write executes.
``ntb_mgmt_irq`` is registered from the enabled status bits.

Timing
~~~~~~

Writes of the MSI-X tables, messages and firewall entries go by byte lane, and no write path reads the entry it
changes. The MSI-X send path is a 32-bit priority encoder followed by a 32:1 selection of the 94-bit table entry, both
from flops, and no adder is wider than the 17-bit saturating counters.

Statistics
----------

The statistics unit (``kntb_stats``) keeps the pair counters of the register manual (section Per-port management
registers). Every input is registered on entry and every output leaves a flop. Each egress drives ``egr_stats_valid``,
``egr_stats_source``, ``egr_stats_bytes`` and ``egr_stats_stall`` from a flop of its slice, and reports a TLP once
the controller has taken its first beat (section "Stall score and statistics"). A report is counted two cycles later. A counter is kept as two 24-bit halves, and the upper half adds the registered carry of the
lower half one cycle later. The unit takes one read request per cycle without a ready signal and answers it exactly
``STATS_RD_LATENCY`` (3) cycles later. The request names the reader (hosts 0 to 3, management 4), the pair, the
counter and the word. In the second cycle the counter is selected and registered with its pending carry, and in the
third the carry is added. A read of the low word returns bits 31:0 and latches bits 47:32 for its reader, and a read
of the high word returns that reader's latch in bits 15:0. A read sees every increment registered before its second
cycle.

Containment
-----------

Link down, hot reset or function-level reset of port ``x`` fences ingress ``x`` and marks ``x`` unavailable in every
slice. Every queue is then purged of the TLPs of ``x`` by the cell buffers, egresses, trackers and local units, each
as described under Purge or Containment in its own section, and each answers with its own done bit. A host that
withholds credits is blocked by the same machinery from the stall score of its egress, and a blocked port is purged
without the fence. The outcomes at the ports, and those of overlapping events, are those of the interface
specification, sections Reset and Containment.

Containment unit
~~~~~~~~~~~~~~~~

``kntb_contain`` is one shared unit with a sequencer per port (``kntb_contain_seq``) and a purge arbiter. It registers
every input (the port event pins, ``egr_ctn_stall``, ``regs_ctn_release`` and the done vectors of the sixteen units)
and drives every output from a flop. Each receiving unit registers the ``ctn_*`` signals again, and a change reaches
the logic of a slice two cycles after the sequencer decides it.

A falling edge of ``ctl_ntb_link_up``, a rising edge of ``ctl_ntb_hot_reset`` or a pulse of ``ctl_ntb_flr`` is an
event. The edges are taken between two registered samples, and both samples reset to the inactive level, so that a
level already present when ``rst_n`` is released is not an event.

=========  ===================================================  ===================================================
State      Outputs of port x                                    Leaves when
=========  ===================================================  ===================================================
Idle       none                                                 an event (fenced) or ``egr_ctn_stall[x]`` (blocked)
                                                                arrives
Settle     ``ctn_unavail[x]`` and ``ctn_fenced[x]`` or          16 cycles have passed and every lookup in flight
           ``ctn_blocked[x]``                                   has seen ``ctn_unavail[x]``
Request    as above                                             the arbiter grants the purge, in the next cycle
Purge      ``ctn_purge[x]`` for one cycle with                  every unit has returned its done bit for ``x``
           ``ctn_purge_fence[x]``, then as above
Contained  as above, ``purge_done`` in the status, one          ``regs_ctn_release[x]``, or a held release
           ``ctn_regs_event[x]`` pulse,
           ``ntb_ctl_flr_done[x]`` when an FLR is part of the
           cause
=========  ===================================================  ===================================================

Purges of different ports run at the same time. The arbiter grants a port in the cycle after its sequencer asks,
whatever purges are open, so several bits of ``ctn_purge`` can be set in one cycle and a bit can be set while other
ports are still being purged. ``ctn_purge_fence[x]`` is set at the grant of ``x`` (1 for a fence purge, 0 for a block
purge) and keeps its value until the next grant of ``x``.

Every unit answers the purge of ``x`` on bit ``x`` of its done vector (``cbuf_ctn_purge_done``,
``egr_ctn_purge_done``, ``trk_ctn_purge_done``, ``local_ctn_purge_done``), exactly once per pulse of
``ctn_purge[x]``, also when it has nothing to free. Bits for several ports can pulse in one cycle. A sequencer asks
again before its open purge is complete only for the fence purge that follows a block purge of the same port, so a
unit owes at most two answers for a port. A unit that is still working on the block purge of ``x`` when the fence
pulse arrives covers the fence from where it stands and answers both pulses once it has finished, the second in a
later cycle than the first. The arbiter keeps a two-bit count of the answers owed by each of the sixteen units for
each port, raised at every grant and lowered at every done bit, and tells the sequencer of ``x`` that its purge is
complete when every count of ``x`` is zero. Each unit answers the purge of ``x`` within the time that a purge of ``x``
alone takes, and a unit that is already walking for other ports covers ``x`` by one full pass from the point where
``x`` joined.

The sequencer decides the overlapping events of the interface specification. An event on a blocked port fences it at
once and clears ``ctn_blocked``. The settle time starts again and a purge with the fence follows it. If the block purge
has already been granted, the fence purge is granted while the block purge may still be open, so the walks of the
fence join those of the block instead of following them, and the port reports contained once every unit has answered
both purges. A stall that is still present when a blocked
port is released blocks it again, which is why the egress holds its stall score at zero while its host is unavailable.
A release is taken only in the contained state.

``egr_ctn_marks_held`` (one bit per peer from every egress, indexed [egress][peer]) is registered on entry and ORed
per peer. A sequencer that is contained with its fence up takes a release only while the bit of its port is low.
Otherwise it keeps the release as held (``CONTAIN_STATUS.RELEASE_HELD``) and takes it, with no further write, in the
first cycle in which the bit is low.

A fence release is held in the same way while anything of the port is still on its way into its own buffer. The
ingress stamps ``contain_epoch`` and ``behind_fence_drop`` as a TLP leaves lookup stage 4, and a tracker operation
as it is taken, and the buffer links the TLP two stages after its enqueue port. A flagged completion, or the CA of
the fence walk of tracker ``x``, can wait there behind ``ENQ_FREE`` operations that wait for a purge walk.
Released past such a wait, it would take the epoch that the release starts,
and across two releases the one-bit epoch would come round and the completion would be taken for one of the current
epoch. ``ing_ctn_enq_busy`` (header queue, stages 2 to 4, tracker results and operations, enqueue port) and
``cbuf_ctn_enq_busy`` (enqueue port and both stages) come from flops of the slice and are registered and ORed on
entry. The release waits until both have been low for ``QUIET_CYCLES`` (8) cycles, so that the queue hint of the
last link has reached every egress before ``ctn_unavail[x]`` falls there and the set of marks of that epoch cannot be
disarmed with the completion still in the queue. Every completion of a containment is therefore queued before the
release that ends it. It then holds the marks of its epoch armed until it has left, and those marks hold the next
release. The wait ends with the purge walks that the path yields to, and ``HOLD_CYCLES`` does not end it. A CA never
waits in the path, because the tracker emits one only with a descriptor for it, so the path empties within a bounded
time whatever a requester does. An event on the port clears a held release. A block is released at once, because
its release does not change the epoch. A held release waits until the completions of the older epoch have left or
have been dropped by a block or containment of their requester. A requester with ``STALL_THRESHOLD`` at ``0xFFFF``
is never blocked, so the sequencer counts the cycles of a held release (``HOLD_CYCLES``, 65,536) and then sets
``ctn_stale_drop[x]`` from a flop until the release is taken or an event on x clears it. Every egress registers it
and drops the completion heads of x whose ``contain_epoch`` differs from the epoch of x as the egress registered it,
through the purge drain, from the second cycle of each head as a marked head is dropped. The completion queue of x holds the epochs
in arrival order, so the marks of the older epoch then end at the first head of the current epoch or when the queue
is seen empty, and the release follows. Each dropped completion pulses ``egr_regs_stale_drop[source]`` from a flop,
and ``kntb_regs_contain`` adds these pulses of the three other egresses to the fence drops of the source.

``kntb_contain_checker`` keeps its own count, per port and unit, of the answers owed. It asserts that a port reports
contained only when no answer is owed and, if it is fenced, only after a fence purge, that a block purge pulses
exactly 17 cycles after the port became unavailable and a fence purge exactly 17 cycles after the port was fenced (19
cycles after the event on the pins, also when the port was blocked before), that a port is purged again before every
unit has answered only with the fence after a block, that no unit answers a purge it does not owe and none owes three,
that ``ctn_purge_fence[x]`` changes only at a purge pulse of ``x``, that fenced and blocked are exclusive and imply
unavailable, that ``ntb_ctl_flr_done`` and ``ctn_regs_event`` come only with ``purge_done``, and that a port becomes
available again only after a release. It also asserts that a fence falls only when no egress showed marks for the port
two cycles before, that a held release is shown only while the port is fenced and contained, that a port becomes
available again two cycles after a release pulse or one cycle after its held release, and that ``ctn_stale_drop`` is
set exactly while a release has been held for ``HOLD_CYCLES`` cycles or more, and that a fence falls only when
neither enqueue flag of its port was set in the last ``QUIET_CYCLES`` + 2 cycles (``fence_ends_enq_quiet``). ``kntb_egress_stale_checker`` asserts
that an egress drops only completions of the older epoch of a peer under ``ctn_egr_stale_drop``, never of its own
port, and counts only those.

Containment budget
~~~~~~~~~~~~~~~~~~

The containment limit is 2,048 cycles from the event to the last answer and to purge done, for each port, whatever the
other ports do. The walks of one purge run side by side in the buffers and the trackers, and the trackers take
longest.

.. list-table:: Bounds of the purge of one port
   :header-rows: 1

   * - Step
     - Bound
   * - Event on the pins to the purge pulse (registered event, 16-cycle settle time, request, grant)
     - 19 cycles
   * - Buffer walk of ``D`` descriptors holding ``C`` cells
     - ``2 x max(D, C) + 32`` cycles, and for the own port one more per cell the fenced ingress drops
   * - Tracker walk, another port with 192 single-entry reads, 64 other entries and 256 held completions
     - 1,856 cycles
   * - Egress tail store of one source, 192 tails
     - at least 384 cycles
   * - Egress transmit stop after ``ctn_egr_fenced``
     - no TLP starts after the third cycle

The fence purge of tracker ``x`` by its own port takes longer than these, because it first waits for the ingress. The
receive stage is fenced from cycle 3 after the event and takes no beat after that, whatever the host sends, so the
wait covers only the headers that the ingress holds at that point, and it ends with the lookup of the last completion
among them. Each header leaves stage 1 within two cycles, because the tracker accepts a lookup in at least every
other cycle while the own fence waits, whatever its job queue holds, but a header that the fence drops with cells
holds the drop port for one cycle per cell, because the drops take every cycle of the cell release while the port is
fenced. These headers
arrived on credits granted before the fence, which are at most 64 headers with the 256 cells that the credit limits
of the three classes can bring (register manual, section Per-port management registers). Completions are counted as
dropped as well, because their requesters can be unavailable, and the last completion is taken to follow every drop.
The 256 cells fill at least 32 headers, so the other 32 take two cycles each. Drops that follow the last completion
shorten the wait by their cells and can delay the operations of the walk at stage 5 by no more than that, so they
leave the sum unchanged. The split-read pool holds at most 172 cells, and a held completion with data takes at least
one, so at most 172 of them are held.

The walk sends the held completions to buffer ``x`` as ``ENQ_LINK`` and ``ENQ_FREE``. While ``x`` is fenced an
``ENQ_FREE`` waits in the release only for the drops, which the drain already counts, and on the read port for one
step of the fence walk of buffer ``x`` (section Cell buffer, Descriptors and queues). The buffer then takes one
``ENQ_FREE`` every ``max(2, cells) + 2`` cycles. A later sub-request of 128 bytes holds at most two completions in its
two reserved cells, which the buffer frees in at most 8 cycles while the walk spends 8 on the entry (6, and 1 for each
held completion), so the walk does not wait for operation credits at this load. The walk
of buffer ``x`` can hold an ``ENQ_FREE`` for longer only while it walks descriptors without cells, two cycles each.
With the split-read pool at 172 cells the classes can be charged at most 68 descriptors, so this adds at most 136
cycles, and only when the buffer walk reaches such descriptors after the tracker walk has started. The sum below
does not include it.

.. table:: Fence purge of tracker x by its own port, all 256 entries in scope as 4 KB reads split at 128 bytes

   ==============================================================================  ==========================
   Step                                                                            Cycles
   ==============================================================================  ==========================
   Event on the pins to the fence of the receive stage                             3
   Ingress drain of 64 headers with 256 dropped cells (256 + 2 x 32)               320
   Idle flag, its register in the tracker, the held pulse and the first walk step  5
   Walk of 8 reads of 32 sub-requests (8 x 5 + 248 x 6) with 172 held completions  1,700
   Pass over the reads being issued and the answer                                 5
   Event to the answer of tracker x                                                2,033
   ==============================================================================  ==========================

The sum meets the containment limit with 15 cycles to spare. The load of the table cannot be fully reached, because
the split-read pool keeps at most 86 later sub-requests of 128 bytes active at a time. The walk is then at most
86 x 6 + 170 x 5 + 172 = 1,538 cycles, and the sum 1,871 cycles. A backlog larger than the credits, built up while the
lookup was held before the fence, adds one cycle to the wait for each further dropped cell, so more than 15 such
cells at the worst load would miss the limit. The figures also hold when a walk of another port or a block walk of
``x`` is open in tracker ``x`` during the wait, because the lookups pass the job limit while the own fence waits. An
open block walk of ``x`` is joined by the fence, whose walk covers every entry in one pass from the joining point.

A fence purge that follows a block purge of the same port pulses 19 cycles after the event, as every purge does,
whether or not the block purge has been answered, so the fence walks of every buffer and tracker start while the block
walks are still open. The trackers take longest. In a tracker ``q != x`` the fence joins the walk of the block and is
answered after one pass from its joining point, which is no longer than a purge of ``x`` alone. The figures below
assume 256 one-cell TLPs in each buffer and a completion lookup offered to every tracker in every cycle, with the
tracker figures of "Non-posted tracker".

.. table:: Walks of a blocked port reset after its block purge was granted

   ==============================================================================  ==========================
   Step                                                                            Cycles
   ==============================================================================  ==========================
   Event to the fence purge pulse (registered event, settle time, request, grant)  19
   Fence walk of buffer x and joined walks of the other buffers, from the pulse    544, in buffer x up to 800
   Joined walks of the other trackers, from the fence pulse                        768 to 1,856
   Wait for the ingress and fence walk of tracker x                                as in the table above
   Event to purge done, against the containment limit of 2,048 cycles              set by tracker x
   ==============================================================================  ==========================

``contain_block_fence_trackers`` builds this case with tracker ``x`` nearly full and host ``x`` holding 256 reads at
hosts 0 and 1.

.. table:: Measured walks of a blocked port reset after its block purge (simulator, seed 313)

   ==========================================================================  =====================================
   Step                                                                        Cycles
   ==========================================================================  =====================================
   Event at the inputs of the containment unit to the fence purge pulse        19
   Block purge pulse to the answers of tracker 0 to both purges (205 entries)  1,004 and 1,005
   Fence purge pulse to the answer of tracker x (222 entries)                  1,181
   Event to purge done, as the reset containment target measures it            1,213 (1,216 in the second simulator)
   ==========================================================================  =====================================

Verification
------------

Assertions are placed in checker modules bound to every unit (``kntb_<unit>_checker``), and the top-level checkers in
``dv/checkers`` hold the invariants across units. The cell buffer has four, bound side by side:
``kntb_cellbuf_checker`` (cells, free lists, credits and bank use), ``kntb_cellbuf_queue_checker`` (purge answers,
held descriptors, purged queues and the client link), ``kntb_cellbuf_conserve_checker`` (cell conservation and
partial frees) and ``kntb_cellbuf_owner_checker`` (ownership of every cell and descriptor). Besides the rules stated in the unit sections, they assert that
every cell and descriptor of a buffer is owned once and conserved (512 cells and 256 descriptors in every cycle), that
the oldest pop of a client is answered within 24 cycles in which the store serves pops, that every eligible head is
served within ``SERVICE_BOUND`` cycles (32,768, the full-size worst case of 4-byte heads at weight 15), that every
unit answers each purge once and within 2,048 cycles, and that eight cycles after the done pulse of a purge of ``x``
nothing toward ``x`` is charged in any buffer (``kntb_containment_checker``). The same checker accepts a link toward
``x`` after the purge of ``x`` only for an enqueue operation that its ingress decided while ``x`` was available, that
is one first presented no later than the cycle after ``ctn_unavail[x]`` rose and waiting at the enqueue port since,
and asserts that no queue toward ``x`` shows a descriptor from the third cycle after the purge pulse while ``x`` is
unavailable. A request of a fenced port is judged against ``ctn_fenced`` in the same way.

Every property of the proofs below is also written as a concurrent assertion of a bound checker and runs in
simulation.

.. table:: Formal proofs (``make formal``, each stopped and failed after 900 s)

   =================  =================================================================  ========================
   Proof              Configuration                                                      Engine
   =================  =================================================================  ========================
   ``order_window``   ``SEQ_W`` 3, one pair, one read head                               abc pdr, unbounded
   ``sched_service``  weights 1, heads of 256 or 512 bytes, infinite credits             abc pdr, unbounded
   ``sched_split``    one read piece register, any read inside a 4 KB page, any byte     abc pdr, unbounded
                      enables and Max Read Request Size
   ``cellbuf_cells``  ``kntb_cellbuf_alloc`` with ``ROWS`` 2                             abc pdr, unbounded
   ``cellbuf_descs``  ``kntb_cellbuf_desc_free`` with ``DESCS`` 4, five free sources     abc pdr, unbounded
   ``cellbuf_owner``  ``kntb_cellbuf`` with ``ROWS`` 2 and ``DESCS`` 2 (8 cells and 2    abc bmc3, depth 11,
                      descriptors), four clients, purges of any ports                    and smtbmc cover to
                                                                                         depth 11
   ``tracker``        4 entries with one reserved per peer (``entries4``), 2 entries     abc bmc3, depth 14 and
                      with none (``entries2``), age limit 1, timeout 4 to 15 cycles,     17, and smtbmc cover to
                      any overlapping purges                                             depth 18
   =================  =================================================================  ========================

The proofs show the following:

* ``order_window``: no read or completion is granted while an earlier posted write of its pair is not retired, any
  stamp is met once nothing is outstanding, and a stamp whose writes have retired stays met while fewer than
  2^``SEQ_W`` writes follow it;
* ``sched_service``: a head eligible for 24 consecutive cycles has been granted, only eligible heads are granted, and
  a grant is made in every cycle with an eligible head;
* ``sched_split``: sub-requests follow each other without gap or overlap, none exceeds the size, a read above the size
  is never sent whole and one at or below it always is, every sub-request but the last is aligned, only the first has
  ``chain_first``, and every later one reserves ``ceil(length / 16)`` cells (the byte counts are checked in simulation
  only);
* ``cellbuf_cells`` and ``cellbuf_descs``: an offered pointer never names a held cell, the two offered pointers
  differ, free, held and freed cells add up to the bank, a taken index is never taken again, and free, taken and
  returned indexes add up to the list;
* ``cellbuf_owner``: every cell is free, written and not yet enqueued, owned by one descriptor, being read or in the
  release, and every descriptor is free, on its way into a queue, held, in one live queue or one list of the purge
  walk, with one client, walked, answered or on its way back to the free list. An offered pointer names a free cell, a
  granted read names a cell of a descriptor that its client was given, a read without keep and the release free only
  cells in those states, a released list holds exactly the cells that its descriptor still owns in their places, a pop
  and a walk step take the oldest descriptor of their list, a link takes a descriptor on its way into that queue or an
  answered one into the local queue, every answer to a pop goes once to the client that was granted it, an index goes
  back to the free list once, from the source that freed it, owning no cell, every live queue's flag, head and tail
  agree with the shadow, and free and used cells and descriptors add up in every cycle. With enqueues and purges alone
  (``reach``) the cover run reaches the walk of both descriptors of a live queue that a purge detached by step 10,
  and with every input free (``events``) a pop answered to its client and a walked descriptor freed;
* ``tracker``: the entry, generation, reservation, tail cap, chain, credit, job, malformed-completion and first-entry
  properties of ``kntb_tracker_props`` to the depths above (the first entry of an active entry's read is not free, and
  a retained entry holds no completion), and every cover point by step 13 (among them a cancelled chain, a purge done
  while another is open, a late completion that ends a quarantine, reuse of that entry, a sweep release, a splice, a
  timeout, and a retained entry and its return).

The cell buffer proof (``formal/cellbuf_owner_harness.sv``) drives ``kntb_cellbuf`` itself, with its free lists cut
to their smallest sizes from the harness and every input free except for what the other units promise: cell writes on
offered pointers, enqueues that name the cells written for them, drops of written cells only, peer queues that hold
only the TLP types the ingress forwards, links and frees of held descriptors only, clients that keep within their
slots and read, free and partly free only what they were given (section Client link), and purges as the containment
unit sends them. Header fields that the buffer only carries are held at zero, and each descriptor store macro is
modeled by the four words that the indexes of the proof reach. Its properties are the ``a_owner_*`` assertions of
``kntb_cellbuf_owner_checker``, which keep the same shadow at full size with the order of each list kept as links. The
proof is bounded, and no unbounded engine was tried. With abc bmc3 the time per step about doubles past the eighth
step. Depth 11 takes the steps 0 to 10, which include the covered walk. A client free with cells or a partial free releases its list in the fourth cycle after the free at the
earliest, and the free follows the answer to a pop, so neither lies within the depth. Those paths, and the frees that
follow cell reads, are checked by the same properties in simulation only. The tracker proof is bounded, because
neither abc pdr nor k-induction closed it.

The ingress, cell buffer, egress (with ``kntb_reseg_tb`` for the piece registers alone), data side, tracker, local
unit, MSI-X queue, register file, statistics, containment unit and RAM wrappers also have unit testbenches of their
own (``dv/unit``), which run as the ``*_unit`` tests of the test list.

Memories
--------

=====================  ======================================  ===========================================
Array                  Size                                    Macros
=====================  ======================================  ===========================================
Cell data              4 banks of 128 x 576 bits, per port     nine single-port ``fakeram7_128x64`` a bank
Descriptors            256 x 256 bits, per port                eight ``fakeregfile_128x64``
Header queue           2 x 32 entries, per port                one-read one-write register files
BAR4 segments          256 x 64 bits, per port                 two ``fakeregfile_128x64``
Tracker static fields  256 x 59 bits, per port                 two ``fakeregfile_128x64``
Prefetch rings         32 x 250 bits, per peer source          six ``fakeregfile_32x46``
Tail store fields      256 x 109 bits, per peer source         four ``fakeregfile_128x64``
=====================  ======================================  ===========================================

Arrays of 4,096 bits or less are flops. The RAM wrappers (``kntb_ram_sp`` and ``kntb_ram_1r1w``) pick the macros,
which have no write mask, so every write is a whole word. A read of the address written in the same cycle is undefined
in the one-read one-write macros, and every user bypasses or avoids it.

Layout
------

The full design is too large for one layout run. Every unit is synthesized, placed and routed on its own at 575 MHz
from one configuration (``syn/config.mk``), one set of constraints (``syn/kntb.sdc``) and the list of units and their
parameters in ``syn/units.mk``. A port slice unit is laid out at ``PORT`` 0, because the slices differ only in that
parameter, and the tracker at 64 entries with 8 reserved per source, because at 256 entries it is over 110,000 cells.
Every unit has the same port budget of 30% of the period as maximum delay and 20 ps as minimum delay, with 20 ps of
clock uncertainty, which holds because every path across a unit boundary starts or ends at a flop. Every data port
carries, for setup, the load of a route to a neighbouring slice, 530 um of M4 at 0.189 fF/um and four flop D pins of
0.52 fF (102 fF in all), and for hold the four pins alone (2.1 fF). The 530 um is half the side of the assembled
core, about 452,000 um2 of cells at 40% utilization. Every data input is driven by a BUFx8, which keeps the slew of
that load within the library's 320 ps limit at the slow corner. The port delays
refer to a virtual clock and are moved after clock-tree synthesis to the clock arrival nearest the mean insertion
delay of the unit's tree, because a port stands for a flop of a neighbouring unit on the same balanced tree. The reset
input is a false path only until clock-tree synthesis. Recovery and removal are repaired and reported at both corners.
The macros have one timing model, used at both corners. Because every port enters or leaves a flop, most paths of a
small unit need hold buffers, more than the one buffer in five cells that the repair after global routing may add,
so the hold paths are padded once more before global routing without that limit.

A register-file macro has all its signal pins on one edge, on M4 at every third track, next to M4 supply pins that
end 0.048 um inside that edge. Where another macro stands within about 6 um of the pin edge, the router runs out of
room to leave it and leaves spacing faults there, so the cell buffer keeps 15 um clear of every pin edge. M5 is
kept off the signal-pin column of every register file before global routing (``syn/pin_column.tcl``), because the
router otherwise drops M5-to-M4 vias onto those pins, whose M4 ends then break spacing to the supply pins.

=====================  =============================================================================================
Setting                Value
=====================  =============================================================================================
Slow and fast corners  ASAP7 RVT, SS at 0.63 V and 100 C (``WC``), FF at 0.77 V and 25 C (``BC``)
Floorplan              core utilization 40% (30% for the ingress), aspect ratio 1, placement density 0.60, macro
                       halo 5 um (15 um for the cell buffer)
Clock tree             at most 40 ps of skew
Port load and drive    102 fF on every data port for setup and 2.1 fF for hold, inputs driven by a BUFx8
Hold repair            40 ps of margin at both corners, once before global routing with no limit on the
                       buffers added and once after it
Signoff timing         setup and hold at both corners after extraction
=====================  =============================================================================================

A unit passes when every signal net is routed, the router reports no DRC violation, no slack is negative at either
corner, the routed netlist is proved equal to the unit's RTL, and a GDS is written. The containment unit's testbench
also runs on its routed netlist from unknown values, with a checker that every control output is known after reset.
The full design is synthesized at the slow corner but not laid out. Its netlist runs the top-level testbench from
unknown values, with a checker that the credit returns, transmit valids and starts, function-level reset done outputs,
AXI4-Lite handshakes and responses and the interrupt are known on every clock after reset. No register whose power-up
value can reach a decision is left without a reset. Synthesis checks this for the whole design, and a place where such
a value is harmless must be named with its reason in a waiver list, which is empty.

The check follows the RTL, in which a valid bit that is low masks the unknown fields of its stage. The netlist does not
always keep that mask, because synthesis may share the field compare of a same-entry bypass between the terms that the
valid bit selects. A pipeline stage whose index or source field feeds such a compare is therefore reset with its valid
bit, although the valid bit qualifies every use. In the tracker this covers the lookup stage (``lookup_hdr_l1``,
``lookup_malformed_l1``, ``lookup_usable_l1`` and ``status_l1``), the held report, and the allocation, static write
and cancel stages of ``kntb_tracker_alloc``. Payload registers that no compare or select reads stay without a reset.
