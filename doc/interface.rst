Kaveh-NTB interface specification
=================================

Kaveh-NTB joins four hosts. Each host sits behind a PCIe 5.0 x8 endpoint controller whose transaction-layer user
interface connects to one port of the bridge. A memory request that host ``s`` sends into BAR2 or BAR4 of its
bridge function is translated, checked and sent out of port ``d`` to host ``d`` with the bridge as requester.
Completions that host ``d`` returns are sent back to host ``s`` with the original requester ID and tag. BAR0 of
every port holds that host's registers. A management processor programs the bridge through an AXI4-Lite port.

Everything runs on one clock, ``clk``, at 575 MHz. Types and widths are those of the package ``kntb_pkg``.

Ports
-----

Every per-port signal is an array indexed by port number 0 to 3. Directions are seen from the bridge.

.. list-table:: Clock, reset and management
   :header-rows: 1

   * - Signal
     - Dir
     - Width or type
     - Meaning
   * - ``clk``
     - in
     - 1
     - 575 MHz clock of all logic and of every interface
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset, released synchronously inside the bridge
   * - ``mgmt_ntb_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     - 
     - AXI4-Lite, 20-bit address, 32-bit data
     - Management port. ``awprot`` and ``arprot`` are ignored.
   * - ``ntb_mgmt_irq``
     - out
     - 1
     - Management interrupt, level, OR of the enabled interrupt status bits

.. list-table:: Receive side of port p (controller to bridge)
   :header-rows: 1

   * - Signal
     - Dir
     - Width or type
     - Meaning
   * - ``ctl_ntb_rx_valid[p]``
     - in
     - 1
     - The beat carries payload or a TLP start
   * - ``ctl_ntb_rx_data[p]``
     - in
     - 512
     - Beat, byte i in bits 8i+7 to 8i
   * - ``ctl_ntb_rx_sop[p]``
     - in
     - 2
     - Bit 0: a TLP starts at byte 0. Bit 1: a TLP starts at byte 32.
   * - ``ctl_ntb_rx_hdr[p]``
     - in
     - 2 x ``kntb_tlp_hdr_t``
     - Decoded header of the TLP starting in slot 0 and slot 1
   * - ``ctl_ntb_rx_bar_hit[p]``
     - in
     - 2 x ``kntb_bar_hit_t``
     - BAR0, BAR2 or BAR4 hit of a memory request in that slot, none for other TLPs
   * - ``ntb_ctl_rx_credit[p]``
     - out
     - 3 x ``kntb_credit_inc_t``
     - Header and data credits returned for posted, non-posted and completion TLPs

.. list-table:: Transmit side of port p (bridge to controller)
   :header-rows: 1

   * - Signal
     - Dir
     - Width or type
     - Meaning
   * - ``ntb_ctl_tx_valid[p]``
     - out
     - 1
     - Beat valid
   * - ``ntb_ctl_tx_data[p]``, ``ntb_ctl_tx_sop[p]``, ``ntb_ctl_tx_hdr[p]``
     - out
     - as on receive
     - Beat, starts and headers in the receive format
   * - ``ctl_ntb_tx_ready[p]``
     - in
     - 1
     - The controller takes the beat when valid and ready are both high
   * - ``ctl_ntb_tx_credit[p]``
     - in
     - 3 x ``kntb_credit_inc_t``
     - Credits the controller grants, as increments
   * - ``ctl_ntb_tx_credit_infinite[p]``
     - in
     - 3 x ``kntb_credit_infinite_t``
     - Header or data credits of that class are infinite. Static while out of reset.

.. list-table:: Configuration and port events of port p
   :header-rows: 1

   * - Signal
     - Dir
     - Width or type
     - Meaning
   * - ``ctl_ntb_port_cfg[p]``
     - in
     - ``kntb_port_cfg_t``
     - Configuration header state of the bridge function on port p
   * - ``ctl_ntb_link_up[p]``
     - in
     - 1
     - Data link up. A falling edge is a link-down event.
   * - ``ctl_ntb_hot_reset[p]``
     - in
     - 1
     - Hot reset in progress. A rising edge is a hot-reset event.
   * - ``ctl_ntb_flr[p]``
     - in
     - 1
     - One-cycle pulse, function-level reset of the bridge function on port p
   * - ``ntb_ctl_flr_done[p]``
     - out
     - 1
     - One-cycle pulse when the function-level reset is complete

Beats
-----

A TLP with data carries ``length`` x 4 payload bytes (``length`` 0 means 1,024 DWs) contiguously from its start
byte, over as many beats as it needs. Its first payload byte belongs to address ``addr`` with the two low bits
cleared, and the byte enables say which bytes of the first and last DW count. A TLP without data occupies the
32-byte half of its start beat and nothing else. A TLP starts at byte 32 only when no payload of an earlier TLP
lies at or above byte 32 of that beat, so at most two TLPs start per beat, slot 0 first. A beat with ``valid`` low
carries nothing and its other fields are ignored.

The receive side has no ready signal. The controller sends a TLP only when it holds the header credit and the data
credits of its class, and the bridge accepts every beat it is given. The transmit side uses ``ctl_ntb_tx_ready``
and the same format. The bridge never lets payload of a TLP run past its length, and fills unused bytes with zero.

The header struct carries the TLP type (``kntb_tlp_type_e``), a 64-bit address (a 32-bit address has its upper
half zero), requester ID, 10-bit tag, length, byte enables, attributes (relaxed ordering, ID-based ordering, no
snoop), traffic class, poisoned bit, completer ID, completion status, byte count and lower address. Fields that
PCIe does not define for a type are ignored on receive and are zero on transmit.

Credits
-------

A header credit covers one TLP and a data credit 16 payload bytes. Credit signals carry increments: in every cycle
the receiving side adds ``hdr`` and ``data`` of each class to what it may send. Both sides start at zero after
reset. The bridge returns its initial receive credits within 1,024 cycles after ``rst_n`` is released and never
before, and the controller model grants the bridge its transmit credits the same way. Receive credits come back as
the bridge frees descriptors and cells, so a destination that stops taking TLPs eventually stops the credits of its
source's class (per-destination caps, see the architecture). The bridge never sends a TLP without the credits for
it unless the credit type is infinite. A TLP that the bridge removes at the transmit port when the port is fenced
(section Containment) uses no credit, so the controller must not count it.

A link-down event (falling edge of ``ctl_ntb_link_up[p]``) or a hot-reset event (rising edge of
``ctl_ntb_hot_reset[p]``) restarts the flow control of the transmit side of port p. Counting the cycle in which the
event appears on the pins as cycle 0, the following applies:

* the controller discards every TLP of the bridge that it holds and has not sent, and every TLP that starts on the
  transmit port of p from cycle 0 to cycle 8, and counts no credit for them. The transmit port of p starts no TLP
  after cycle 8 until management releases p;
* the bridge ignores every increment of ``ctl_ntb_tx_credit[p]`` from cycle 0 up to and including the first cycle
  in which ``ctl_ntb_link_up[p]`` is high and ``ctl_ntb_hot_reset[p]`` is low again, and its transmit credits of
  every class that is not infinite are zero from cycle 2 until it takes increments again;
* the controller grants its initial transmit credits again, as increments, in the cycles after that first cycle
  and not before cycle 9.

A function-level reset leaves the transmit credits as they are. The infinite flags are static.

Port configuration
------------------

``kntb_port_cfg_t`` comes from the configuration header model of the controller:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``bdf``
     - ID of the bridge function on this port. Requests that the bridge sends to this host carry it as requester
       ID. Completions that the bridge sends to this host carry it as completer ID.
   * - ``max_payload``
     - 0, 1, 2 for 128, 256, 512 bytes. Larger codes act as 512.
   * - ``max_read_request``
     - 0 to 5 for 128 to 4,096 bytes
   * - ``rcb_128``
     - Read completion boundary of this host, 128 bytes when set and 64 bytes when clear
   * - ``ro_enable``, ``ido_enable``
     - The bridge may set relaxed ordering or ID-based ordering on requests to this host. Attributes of forwarded
       TLPs are passed unchanged.
   * - ``tag10_enable``
     - This host accepts 10-bit tags from the bridge. When clear, the bridge sends 8-bit tags.
   * - ``msix_enable``, ``msix_function_mask``
     - MSI-X control of this function

Address windows
---------------

Each port's BAR0 is 64 KB and holds the registers of ``doc/registers.rst`` as seen by that host. Only bits 15:0 of
the address select a register.

BAR2 is divided into four slots of 2^``bar2_slot_log2`` bytes (1 MB to 64 GB). The offset within BAR2 is the
address modulo four slots. Slot ``k`` leads to host ``k`` when ``k`` is not the port itself and window ``k`` is
enabled, and the translated address is the slot's window base, with its bits below the slot size cleared, ORed with
the offset within the slot.

BAR4 is divided into 256 segments of 2^``bar4_segment_log2`` bytes (4 KB to 256 MB). Segment ``i`` of port ``s``
uses entry ``i`` of port ``s``'s segment table. A valid entry names a peer other than ``s`` and a base, and the
translated address is the base, with its bits below the segment size cleared, ORed with the offset within the
segment. An entry that names ``s`` itself is a translation miss. Entries are invalid after reset.

A request whose last byte lies in another slot or segment than its first byte is a translation miss. A translated
request is then checked, in this order: the partition matrix must allow source ``s`` to reach destination ``d``;
the whole request must lie inside ``d``'s aperture (``aperture_base`` <= address bits 63:12 of its first and last
byte <= ``aperture_limit``); and when ``s``'s firewall is enabled its requester ID must match an entry of ``s``'s
firewall table (an ID entry matches one requester ID, a bus entry matches every ID whose bus number lies between
the entry's bus and ``bus_last``). The first failing check names the error.

A translation, window or firewall entry rewrite applies to every TLP whose header reaches the bridge after the
write has completed: after the AXI4-Lite write response, or for a host's own BAR0 write, after that write TLP. A
TLP received before that may see the old or the new entry, and the order is free. A TLP is translated once, at its
header, so no TLP is split between two entries.

Outcome of every received TLP
-----------------------------

.. list-table::
   :header-rows: 1

   * - TLP received at port s
     - Outcome
   * - MRd or MWr hitting BAR0, length 1 or 2 DWs
     - Register access. A read is answered with a CplD of the register data, or a Cpl with status CA if the
       register file returns an error.
   * - MRd hitting BAR0 with another length
     - Cpl with status CA. Logged as a BAR0 access error.
   * - MWr hitting BAR0 with another length
     - Dropped. Logged as a BAR0 access error.
   * - MRd or MWr hitting BAR2 or BAR4 that passes translation and every check
     - Sent to host d at the translated address (see below)
   * - MRd or MWr hitting BAR2 or BAR4 that fails
     - MRd: Cpl with status UR. MWr: dropped. Logged with the failing check.
   * - Memory request with no BAR hit, I/O, configuration, locked read or atomic request
     - Non-posted: Cpl with status UR. Posted: dropped. Logged as unsupported.
   * - Message
     - Dropped and counted as unsupported
   * - Cpl or CplD whose tag matches a read the bridge sent to host s, with the byte count still expected
     - Sent to the original requester (see below)
   * - CplD with status SC that matches as above, carries fewer bytes than its byte count and does not end on
       host s's own read completion boundary
     - Malformed. Its data is dropped and it is logged as ``ERR_MALFORMED``. The read ends as if host s had
       returned a Cpl with status CA in its place (see below).
   * - Any other Cpl or CplD
     - Dropped. Logged as an unexpected completion.
   * - MRd that passes every check toward a host d that is contained or blocked
     - Cpl with status CA. Logged as ``ERR_UNAVAILABLE``.
   * - MWr that passes every check toward a host d that is contained or blocked, or a Cpl or CplD whose
       original requester is contained or blocked
     - Dropped. Logged as ``ERR_UNAVAILABLE``, or ``ERR_UNEXPECTED`` once the purge of the requester has ended its
       read. A dropped write does not count toward the ordering of later TLPs of the pair.
   * - Non-posted request from host s while s is blocked
     - Dropped without a completion and without an error, counted. One whose header arrives up to 64 cycles before
       the write response of ``CONTAIN_RELEASE`` may be forwarded instead.
   * - Any TLP that starts while port s is contained, and every TLP other than a completion still waiting in
       the bridge when the containment starts
     - Dropped without an error. A TLP that starts while port s is contained, or that ingress s drops, is counted in
       ``FENCE_DROPS``, and one that the purge frees from a queue is not. Completions received before the
       containment are forwarded, but one received after a posted write of s toward its requester that is dropped
       here is handled as one queued behind a purged write (section Reset).

Completions that the bridge itself builds (register reads, UR and CA) carry the request's requester ID, tag and
traffic class, completer ID = ``bdf`` of port s, and the byte count and lower address of the request as the PCIe
base specification defines them for a memory read, and byte count 4 and lower address 0 for I/O, configuration and
atomic requests.

Forwarded TLPs
--------------

A posted write from host s leaves port d as one or more MWr TLPs with requester ID ``bdf`` of port d, tag 0, the
translated address, the traffic class, attributes and poisoned bit of the original, and the same payload. A write
larger than host d's Max Payload Size is split at payload offsets that are multiples of it, each piece with its
own address, the first piece keeping the first byte enable, the last the last byte enable and the others all ones.

A read from host s leaves port d with requester ID ``bdf`` of port d and a tag chosen by the bridge
(``{generation, index}`` with a generation of 01, 10 or 11, or the 8-bit index when ``tag10_enable`` of port d is
clear), the translated address and the original traffic class and attributes. A read no larger than host d's Max
Read Request Size leaves as one MRd with the original length and byte enables. A larger read leaves as
sub-requests, each with its own tag: every sub-request but the last ends at an address aligned to the Max Read
Request Size, the first keeps the first byte enable, the last keeps the last byte enable, and the others use all
ones. A later sub-request may leave before the earlier ones are answered. The index of the first sub-request's tag
is not given to another read until every sub-request of the read has been answered or the read has ended with an
error, a timeout or a containment, so a split read holds one index more than its sub-requests in flight once its
first sub-request is answered.

Each other host has 32 of the 256 tags of port d reserved, and the other 160 are shared. A tag counts against host s
from the issue of its sub-request until it is given out again, also while it is withheld after an error, a timeout or
a containment of s. Apart from the cap below, a read of host s therefore waits for a tag only while s holds 32 tags
or more and the shared tags are all in use, whatever the other hosts hold.

When ``rcb_128`` of port d is clear, the reads of every host s with ``rcb_128`` set are capped together at port d,
because their completions can leave tails that the bridge holds. At most N of their reads and sub-requests are
outstanding at host d at a time, counted over all such hosts and by their tags as above, so one that has ended with
an error, a timeout or a containment counts until its tag is given out again. Further ones wait in the bridge until
a tag of such a host is free again. N is
min(floor((C − 32) / 3), D − 1) and at least 1, with C = 512 − ``SPLIT_POOL`` − max(``CELL_RESERVE(0)``, 120) −
max(``CELL_RESERVE(1)``, 12) and D = 240 − ``SPLIT_POOL`` − max(``DESC_RESERVE(0)``, 24) − max(``DESC_RESERVE(1)``,
8), all of port d, where a reserve field of zero counts as its reset value. It is 109 at the reset values. The
figures 120, 12, 24 and 8 are the cells and descriptors that host d's own posted and non-posted credits can claim in
an idle buffer, 32 cells are what one more completion can need while 28 completion headers are outstanding, and 3
cells are the most that a held tail keeps once the pieces before it have left. The cap leaves the completion room
of port d one full completion however many answers host d holds back, so host d can always return one more
completion. It also
bounds the read throughput of such a host toward host d to about N reads per completion latency. Reads of hosts
with ``rcb_128`` clear, and every read when ``rcb_128`` of port d is set, are not capped. Because tails already held are
not given back, ``rcb_128`` of a host and ``SPLIT_POOL``, ``CELL_RESERVE`` and ``DESC_RESERVE`` of port d must be
changed only while port d is contained or holds none of these reads.

Completions returned by host d leave port s with the original requester ID and tag, completer ID ``bdf`` of port s,
and the status, poisoned bit and payload host d sent. Their byte count and lower address are those of the
original read, counted over all its sub-requests. A completion larger than host s's Max Payload Size is split so
that every piece but the last of the read ends on host s's read completion boundary, and a completion tail that
ends off that boundary is joined to the next completion of the same read. Completions of one read leave in address order. An error status or a timeout on any sub-request ends the read with
exactly one completion with that error status (CA for a timeout), covering every byte not yet sent, and nothing of
that read follows it. Data of earlier sub-requests still leaves ahead of that completion, also when it arrives after
the error status. A read times out when its oldest unfinished sub-request has been outstanding for between three
quarters of and the whole programmed timeout of port d (``TIMEOUT``), give or take one pass over the tracker (256 cycles and the link work
queued ahead of it). The timeout raises an error event with a memory read header that holds the original requester
ID, tag, attributes, traffic class, and the byte count and lower address of the error completion. A completion whose data
arrived with an uncorrectable memory error inside the bridge leaves with the poisoned bit set, and so does a posted
write.

Host d must end every completion but the last of a sub-request on its own read completion boundary (64 bytes, or
128 bytes when ``rcb_128`` of port d is set). A CplD with status SC whose byte count is larger than the bytes it
carries, and whose last byte is not the last byte of such a boundary block, is malformed. This is checked against
host d's boundary alone, whatever the boundary of host s, and also applies to a poisoned completion and to a
completion of a later sub-request that arrives before the earlier ones are answered. A malformed completion is
handled as follows:

* its data is dropped and ``ERR_MALFORMED`` is logged under port d with the header as received;
* the read ends as for a completion with status CA in its place. Host s receives, in address order, the bytes
  that host d returned for the read in well-formed completions before it (with the data of earlier sub-requests,
  also when that arrives later) up to the last boundary of host s that they reach, then exactly one Cpl with
  status CA and no data, and nothing more of the read;
* the byte count of that CA is the number of bytes from the first byte that host s has not received to the end of
  the read, and its lower address is the low seven bits of that byte's address;
* later completions of the same sub-request are dropped and logged as ``ERR_UNEXPECTED``. The tag of the
  sub-request is not given out again until the bytes its byte count still announced have arrived or one more
  timeout period has passed, so they are dropped also when host d has 10-bit tags disabled. Completions of later
  sub-requests are dropped as well, with or without ``ERR_UNEXPECTED`` depending on whether they arrive before or
  after the read has ended inside the bridge, and either count is correct;
* no timeout is logged for the read.

As a result every piece but the last of a read leaves on host s's read completion boundary, whatever host d sends.

Ordering
--------

For one source and destination pair the bridge keeps the PCIe ordering rules:

* posted writes leave in the order they arrived;
* a read or a completion never passes a posted write that arrived before it, unless the completion has relaxed
  ordering set, or ID-based ordering is set and the write came from another requester (for a completion, the
  completer ID is compared);
* a posted write may pass reads and completions, and never waits for them;
* reads and completions of different requests may pass each other;
* completions of one request leave in the order they arrived, which is address order.

Between different sources the order at a destination is free. Two hosts writing the same address of host d see
their writes applied in any order, and the scheduler's weights decide the share, not the order.

A completion that the bridge builds for host s is sent only after the posted writes toward host s that the table
names and that were already queued in the cell buffer of their source port when the completion was built.

.. list-table::
   :header-rows: 1

   * - Completion built for host s
     - Posted writes it follows
   * - Register-read completion, UR completion, CA for a BAR0 read of another length
     - those of every other host
   * - CA for a read toward an unavailable host x, refused at the ingress or freed from its queue by a purge of x
     - those of host x alone

A CA of the second row stands in for the answer of host x, which would follow only the writes of x, so the traffic
of other hosts toward s never delays it. A write that has reached the bridge but is still in the ingress of its port
may be sent before or after a built completion (section Containment gives how long that wait can last during a
purge). Completions of the first row built for host s leave in the order they were built. A CA of the second row
leaves in build order among the CAs of that row, and ahead of every completion of the first row built before it that
still waits for its posted writes, so it is sent once the writes of x that it follows have been sent and the
destination's credits allow. It never waits behind a completion of the first row that is itself waiting for posted
writes. An interrupt write toward s is a posted write of the bridge and not of x, so a CA of the second row may pass
it. A completion of the first row is sent only after every interrupt write toward s that was queued before it was
built. A peer's writes pass through its ingress in order ahead of its own register
write, so a host that reads a doorbell or scratchpad register still sees, in its memory, all data that peers wrote
before they wrote that register.

Register accesses execute one per cycle in round-robin order among management and the four hosts. Two writers of
one register at the same time leave the value of whichever executes last, and the order is free. A host's own
register accesses execute in the order it sent them. Inside the bridge each port's BAR0 accesses wait in a queue of
four entries in the register file, which the local unit fills only while it holds a free slot, so a stalled
register file never loses a request. Up to four MSI-X writes per host wait in the same way between the register
file and the egress.

Doorbells, messages and interrupts
----------------------------------

Doorbells, messages and scratchpads are registers of BAR0 page 4 (see the register manual), so every access to
them is one of the register accesses above, executed one at a time. A two-DW access executes its DWs in
consecutive cycles with no other access between them. A management write has executed when its AXI4-Lite write
response arrives. A host write is posted and has no completion, so it is known to have executed only once a later
read of the same host has returned, because a host's accesses execute in the order it sent them. Until then, an
access of another requester may execute before it. The outcomes when two requesters reach one of these registers
at the same time are the following.

.. list-table::
   :header-rows: 1

   * - Requests at the same time
     - Outcome
   * - Sender sets doorbell bits, receiver clears doorbell bits of the same doorbell
     - The order is free. A bit written by one side only takes that side's value. A bit written by both reads
       as clear if the set executed first and as set if the clear executed first. The set raises the
       receiver's vector in both orders (unless the receiver masked every bit it sets).
   * - Two senders set bits of their doorbells toward one receiver
     - Both take effect, because each pair has its own doorbell. Each raises its own vector.
   * - Sender writes a full message, receiver acknowledges it
     - The order is free. Acknowledge first: the message becomes empty, then the write stores the new data and
       the message is full again. The writer's ``EMPTY`` vector and the reader's ``MESSAGE`` vector are
       raised. Write first: the write is ignored, the acknowledge empties the old message, and only the
       writer's ``EMPTY`` vector is raised. The writer then reads ``OUT_FULL`` set in the first case and clear
       in the second, and the reader reads the new data in the first case and the old data in the second.
   * - Sender writes an empty message, receiver acknowledges it
     - The order is free. Acknowledge first: it has no effect, then the write stores the message. Write first:
       the message is stored and then acknowledged, so both vectors are raised and the message is empty.
   * - Both hosts of a pair, or a host and management through a BAR0 copy, write one scratchpad
     - The write that executes last stays. The order is free, and every later read by either host returns the
       same value.
   * - Host writes an MSI-X table entry while that vector is being sent
     - A write that is sent carries the entry as it stood in the cycle it was sent. A table write that executed
       earlier is seen and a later one is not. A write that masks a vector stops sends of it from the next
       cycle.

The inputs ``msix_enable`` and ``msix_function_mask`` of ``kntb_port_cfg_t`` are sampled every cycle and act two
cycles after they change.

An MSI-X write to host h leaves port h as an MWr with requester ID ``bdf`` of port h, tag 0, traffic class 0, no
attributes, length 1, first byte enable ``1111``, last byte enable ``0000``, the message address and the message
data. It is sent only after every posted write toward host h that the ringing host sent before the register write
that raised it, and after every posted write of another host that the bridge had enqueued when that register write
executed. A write of another host still in the ingress at that moment may be sent before or after the MSI-X write,
and the order is free. A host that reads its doorbell or message in its interrupt handler therefore finds the data
that the peer wrote before ringing. A raise whose posted writes have not all been sent when the vector's write
leaves is served by a later write of the vector. Up to four MSI-X writes per host wait in the bridge at a time. Further
interrupts stay in the pending bits until one leaves.

Errors and logging
------------------

Every error named above is reported with its code and the whole received header. The register file keeps, per
port, the first error since it was last cleared with its header, a counter per error code, and an interrupt
status bit per error class. ``ntb_mgmt_irq`` is high while any enabled status bit is set.

Every cell of a cell buffer is stored with SECDED and checked when an egress reads it. The outcome depends on
the TLP the cell belongs to and is reported under the port ``e`` of the egress that read the cell, which is the
port the TLP leaves by.

.. list-table:: Outcome of a cell error
   :header-rows: 1

   * - TLP
     - Corrected cell
     - Uncorrectable cell
   * - MWr forwarded to host ``e``
     - Leaves unchanged. ``ERR_ECC_CORR`` is counted under port ``e``.
     - Every piece of the write that carries bytes of the cell leaves port ``e`` with the poisoned bit (EP) set.
       ``ERR_ECC_UNCORR`` is reported under port ``e`` with the header that piece leaves with, so it is captured
       in the header log of port ``e`` and sets interrupt class 5 of port ``e``.
   * - CplD forwarded to requester ``e``, also one that waited for earlier sub-requests
     - As for MWr
     - As for MWr
   * - MWr hitting BAR0 of host ``p``
     - No effect
     - No effect. The write data travels in the TLP's descriptor and the cell is released unread, so the write is
       applied and nothing is reported.

MRd, Cpl and BAR0 reads carry no payload cells. ``ERR_ECC_CORR`` counts once for every read of a corrected cell,
so a cell whose bytes two completion pieces share counts twice. It is captured with an all-zero header when no
error of port ``e`` is captured yet, and has no interrupt class. ``ERR_ECC_UNCORR`` counts once for every piece
that carries one or more uncorrectable cells. An error in the descriptor store of buffer ``s`` is reported under
port ``s``: a corrected one as ``ERR_ECC_CORR``, and an uncorrectable one as ``ERR_ECC_UNCORR``, after which buffer
``s`` returns no more receive credits until the global reset.

A BAR0 request of host ``p`` that has not executed when port ``p`` becomes fenced is dropped. A write is not
applied, a read gets no completion, and nothing is logged. This holds for a request still queued in the bridge,
including one freed by the purge of port ``p``, and for one on its way to the register file. Every dropped write
counts once in ``BAR0_DROPS`` of port ``p``, and so does every dropped read that had not reached the register
file. A read that reaches the register file after the fence is not executed either, but the bridge still builds
an empty completion for it and drops that, so it counts in ``PURGE_DROPS.READ_CPL`` of port ``p`` instead. A
request that executed before the fence reached the register file is applied, and the completion of such a read
is dropped like every completion built for host ``p`` once port ``p`` is fenced and counted in
``PURGE_DROPS.READ_CPL``. Every BAR0 read of host ``p`` therefore ends in exactly one of: a completion delivered
before port ``p`` stopped, one count in ``BAR0_DROPS``, or one count in ``PURGE_DROPS.READ_CPL``.

Reset
-----

The release of ``rst_n`` reaches the logic through a two-flop synchronizer, so the logic leaves reset on the
second rising edge of ``clk`` after ``rst_n`` rises. Until then, and until the bridge has initialized its free
lists, the bridge returns no receive credits, holds ``ntb_ctl_tx_valid`` low and holds every AXI4-Lite ready low.
Every input presented before the logic leaves reset is ignored: transmit credit increments given then are lost and
must be given again, and an AXI4-Lite transfer simply waits for its ready. Every register returns to its reset
value. The first receive credits appear within 1,024 cycles after release, and from then on every port accepts
TLPs.

Link down, hot reset and function-level reset of port x are functional events that start the containment of port
x. No other port stops. The containment sequence (fence, purge, error completions, tag reclaim, management
release) is given in the architecture section on containment, with the rules below:

* every request that targets x and has not been answered gets exactly one completion with status CA, within 2,048
  cycles while the requesters return completion credits. A requester that withholds its completion credits delays
  the CAs of its own requests and the report of contained (below), and every other requester still gets its CAs
  within the 2,048 cycles;
* a completion or internal interrupt write that host x had queued behind a posted write that the purge removed is
  not delivered as a success, also when it is still queued after x is released and when x is contained again
  while it is still queued. The same holds for a completion without relaxed ordering that x sent after a posted
  write toward the same requester that the fence dropped, with or without ID-based ordering. Both rules hold also
  for a completion that the bridge queues only after x is released. The first such
  completion of a read, named by its requester ID and tag, becomes one CA completion without data that carries the
  byte count and lower address of the first byte not yet delivered, or is delivered unchanged when it is an error
  completion.
  Every later completion of that read that host x sent before the release is dropped, also when it was not
  itself queued behind such a write and when the bridge split the read toward x and it answers another part of
  it. So is the CA that the bridge builds at the containment for the bytes of that read still expected. An
  interrupt write is cancelled. A completion that host x sends after the release is delivered as usual;
* every cell and tag belonging to x is free within 2,048 cycles while the requesters return completion credits;
* a completion for a request of host x, whether another host returned it or the bridge builds it, or an
  interrupt write toward host x, that has not started when port x stops transmitting is dropped and never
  reaches host x, also not after the release;
* counting the cycle in which the event appears on the pins as cycle 0, port x ignores every receive beat from
  cycle 3 and returns no credits from cycle 4 until management releases it.

Containment
-----------

An event on port x that appears on the pins in cycle 0 is seen by the bridge in cycle 2. From cycle 3 on, port x
ignores every receive beat, and a TLP that it had partly received is discarded. Port x is then unavailable to the
other ports, with the outcomes given in the table of received TLPs. Nineteen cycles after the event appears on the
pins the bridge starts to purge x's TLPs from every queue. A TLP toward x that a port accepted before x became
unavailable, and that reaches its queue only after the purge has begun, is purged in the same way as the TLPs
already queued, so it never reaches x, also not after the release. When every unit has finished its purge, port x
reports contained: ``CONTAIN_STATUS.PURGE_DONE`` of port x is set, interrupt class 7 of port x is raised, and, when
the cause includes a function-level reset, ``ntb_ctl_flr_done[x]`` pulses once. Port x stays contained until
management writes ``CONTAIN_RELEASE``. The first TLP that starts after the release is taken, and the rest of a TLP
whose first beats arrived before the release is ignored. Toward the other hosts, x is available again for every
request whose header arrives after the write response of ``CONTAIN_RELEASE``, and such a request is forwarded to x.
A request whose header arrived up to 64 cycles before that response may be forwarded or answered with CA, because
the release reaches the lookup stages a few cycles after the register write executes. A held release (below) takes
effect when ``RELEASE_HELD`` falls instead of at the write, with the same window of 64 cycles around that cycle.

A completion that host x queued before a release keeps the outcome of the containment before that release when
x is contained again, also when its read has already been answered, and whatever the number of later releases.
The answer given before the release still counts as the one completion of the read. A completion that x sends
after a release is delivered as usual. To keep these outcomes apart, a release of x from a fence is held while
any completion that x queued before its previous release from a fence is still waiting in the bridge. Such a
held release sets ``CONTAIN_STATUS.RELEASE_HELD`` of port x and takes effect without another write, at most 16
cycles after the last of those completions has left its queue (sent, converted to CA or dropped). Until then x
stays contained with ``PURGE_DONE`` set. A release of x from a fence is held in the same way while a TLP that x
sent before the fence, or a CA that the containment built for a request toward x, is still on its way into the
buffer of x, so that every completion is queued before the release that ends its containment. That hold takes
effect at most 16 cycles after the last of them has been queued or dropped. An event on x while its release is held
cancels the release, so management must write ``CONTAIN_RELEASE`` again. The release of a block is never held.

The wait is bounded. Every completion of x that the release waits for was queued before the previous release,
so it waits only for the ordering stamps and credits of its requester r. A requester that keeps withholding
those credits is blocked by its stall score, and the block drops every completion queued toward it, as does a
containment of r. A requester with ``STALL_THRESHOLD`` at ``0xFFFF`` is never blocked, so the hold itself is
limited. Once a release has been held for 65,536 cycles, the bridge drops every completion that x queued
before its previous release from a fence and that still waits, counts each once in ``FENCE_DROPS`` of x, and
takes the release at most 16 cycles after the last of them has been dropped. The limit is the longest hold that
a requester with the largest finite threshold (``0xFFFE``) can cause before its own block ends it. It is also
far longer than the 2,048 cycles within which the containment before the previous release delivered its
answers to every requester that returned credits, so only completions that r kept waiting by withholding its
credits are dropped. Requester r receives nothing more for the reads whose completions were dropped, and the
part of each such read not yet delivered ends by r's own completion timeout. The wait for TLPs on their way into
the buffer of x lasts while they yield to the purge walks of that buffer, and the limit of 65,536 cycles does not
end it.

The CAs that the bridge builds for the requests toward x wait in the buffer of x until their requester takes them.
Each requester has two of the sixteen places for such CAs to itself and shares the other ten with the other
requesters, so a requester that withholds its completion credits holds at most twelve and every other requester
keeps at least two. A CA toward a requester whose places are all taken is built once that requester has taken one.
The bridge sets such a request aside at once and answers it as soon as that requester has a free place, so the
requests of the other requesters never wait for it.
Port x reports contained only after every request toward it has been answered or ended. A requester whose places
have all been taken for 65,536 cycles in a row gets no further CA until it takes one: each of its requests toward x that is then still unanswered is ended without a
completion and counts once in ``TRK_UNANSWERED`` of port x, and the part not yet delivered ends by the
requester's own completion timeout. Port x therefore reports contained within 65,536 + 2,048 cycles of the event,
whatever a requester does. The same holds for the CAs of completion timeouts (section Forwarded TLPs): a timeout
toward a requester without a free place waits at most until that requester has gone 1,024 cycles in a row
without one, and is then answered by a new pass over the tracker that starts as soon as the requester has a free
place again. A timeout toward a requester that has been given up is logged as usual, gets no completion and counts
in ``TRK_UNANSWERED``.

Containments of different ports are independent. The limits of 2,048 cycles in the rules above hold for
every port x, measured from the event on x, whatever happens on the other ports meanwhile: events, stalls,
purges and releases of other ports in the same cycle as the event on x, during its settle time or during its
purge. Any number of ports can be purged at the same time.

A completion that the bridge builds toward host s follows the posted writes that section Ordering names. A write
that has reached the bridge but is still in the ingress of its port when the completion is built may be sent before
or after it, as for an interrupt write. While a port is being purged this wait can be long: an ingress drops
every TLP toward an unavailable port and frees its cells, those frees share the cell release of the buffer with
the purge walk, and the TLPs behind them wait in arrival order until the walk of that buffer has ended. The
order between a host's own writes and its own register accesses is kept, because both pass through its ingress
in arrival order, so a register read still returns only after every write that a peer sent before it wrote
that register has been queued.

Every register-read completion toward host x that is built but never sent because x is fenced counts once in
``PURGE_DROPS.READ_CPL`` of port x. This includes the empty completion of a read that reached the register file
after the fence, and a completion that egress x had already taken but not started when it stopped. A BAR0 read
dropped before it reached the register file builds no completion and counts in ``BAR0_DROPS`` instead (section
Errors and logging). Every
interrupt write toward host x that is dropped, because x is fenced or because a fence purge of a peer or a block of x
cancelled it, counts once in ``PURGE_DROPS.MSIX`` of port x. This includes an interrupt write that egress x had already taken but
not started when it stopped. A register-read completion that is sent as CA in place of its data
counts nothing. Every completion that port x built for a request of x and that a block of x drops counts once in
``PURGE_DROPS.READ_CPL`` of port x, UR and CA completions as well as register-read completions.

A host whose egress reports a stall is blocked. A blocked port keeps receiving, but its own non-posted requests
are dropped, it is unavailable to the other ports, and it is purged as above without the fence. It reports
contained and waits for the release in the same way. A read toward x that was sent before the block ends with x's
answer or with exactly one CA within 2,048 cycles of the block, whether or not all its sub-requests had been sent.
The CA covers every byte not yet queued toward the requester and follows the data that x returned before it. A
completion of x that arrives before the block purge reaches its read is delivered as usual, so a read can end with
x's whole answer, or with part of it and then the CA. Completions that x sends for a read after its CA are dropped.

The block also ends the requests that host x sent before it. A read of x that is still waiting in the bridge when x
becomes unavailable is dropped without a completion and without an error, and a split read of x sends no further
sub-request. Every completion of another host toward x that port x has not started to send when the block purge
reaches it is dropped, and so is every completion for a read of x that reaches the bridge later, also after the
release. The completions that port x builds itself for requests of x are dropped in the same way: register-read
completions, UR completions, and CA completions, including those that stand in for an unavailable peer. Each one
that port x has not started to send when the block purge reaches it, or that port x builds later while x is still
blocked, is dropped, and its descriptor and cells are freed as it is dropped. A completion that port x builds within
16 cycles before the release takes effect may be sent after the release instead. A register read of x still
executes in the register file. Host x therefore receives nothing more of any request it sent before the block,
and a read of which it has received no completion by then gets none. Such reads end by the completion timeout of
host x.

A request that x sends after the release is answered as usual, and so is a non-posted request of x that is forwarded
because its header arrived within 64 cycles of the write response of ``CONTAIN_RELEASE``. A BAR0 read or rejected
request of x that port x has not yet taken from its own buffer when the release takes effect is also answered after
the release, although x sent it before the block. This can happen only while BAR0 requests of x are still queued at
the release.

Interrupt writes toward x wait while x is blocked and are sent after the release, with one exception. An interrupt
write toward x that still waits, at any cycle from the start of the block purge of x until the release, for a
posted write toward x that the block frees is cancelled and never sent. This includes a write that reached its queue after the purge began and an
interrupt write raised during the block. An interrupt write whose posted writes had all been sent to x before the
block purge began is sent after the release.

.. list-table:: Overlapping events
   :header-rows: 1

   * - Case
     - Outcome
   * - A second event on x while x is contained or being contained by an event
     - Its cause is added to ``CONTAIN_STATUS``. There is no second purge, interrupt or release.
   * - Function-level resets of x while x is being contained
     - One ``ntb_ctl_flr_done[x]`` pulse when the containment completes, however many arrived
   * - A function-level reset of x after x reports contained
     - ``ntb_ctl_flr_done[x]`` pulses two cycles later
   * - An event on x while x is blocked
     - x is fenced at once and is no longer blocked. If the block purge had already begun, a second purge
       with the fence begins 19 cycles after the event, also while the block purge is still running, and
       x reports contained once, when both purges have ended. The 2,048-cycle limits are measured from
       the event.
   * - A stall of x while x is unavailable
     - Ignored
   * - Events on two ports at once
     - Both are fenced in the same cycle and purged at the same time. Each reports contained when its own
       purge ends, within the limits of a containment of that port alone.
   * - An event on y while x is being contained
     - y is purged after its own settle time, without waiting for the purge of x. Each port reports contained
       when its own purge ends.
   * - An event on x while x is blocked and another port is being purged
     - As for an event on a blocked port. The fence purge of x waits for no other purge.
   * - ``CONTAIN_RELEASE`` of x before x reports contained
     - Ignored. Management must write it again once ``PURGE_DONE`` is set.
   * - ``CONTAIN_RELEASE`` of a fenced x while completions that x queued before its previous release from a
       fence still wait
     - Held, with ``RELEASE_HELD`` set, until the last of them has left or has been dropped at the end of the
       hold. An event on x cancels it.
   * - ``CONTAIN_RELEASE`` of a fenced x while a TLP of x, or a CA built by its containment, is still on its way
       into the buffer of x
     - Held, with ``RELEASE_HELD`` set, until the last of them has been queued or dropped. An event on x cancels
       it.
   * - An event on x in the cycle in which the release of x takes effect
     - The release is ignored and the event is handled as an event on a contained port
   * - An event on x in any later cycle
     - A new containment of x
   * - A stall of x still reported when x is released from a block
     - x is blocked again

The containment registers (``CONTAIN_STATUS``, ``CONTAIN_RELEASE``, ``FENCE_DROPS`` and ``BLOCK_DROPS``) are in the
per-port management block of the register manual. Interrupt class 7 of port p is set when p reports contained.
``ERR_UNAVAILABLE`` is error code 13, with no interrupt class, and is counted in ``ERR_COUNT(p, 13)`` of the port
that received the TLP.
