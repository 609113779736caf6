Kaveh-NTB registers
===================

The register file has two faces. Each host sees a 64 KB BAR0 of its own port. The management processor sees a
1 MB AXI4-Lite space that holds the global registers and a copy of every port's BAR0. All registers are 32 bits
wide and little endian. Reserved bits read as 0 and ignore writes. Names and offsets are those of the C header
``include/kntb_regs.h``.

Register accesses execute one per cycle, in round-robin order among management and the four hosts. A host access
of two DWs covers the register at its offset and the one at offset + 4, in that order, as two consecutive register
accesses of the same requester. Writes honour byte enables (AXI4-Lite ``wstrb``) on every register. Reads return
whole DWs whatever their byte enables, and no read has a side effect.

Address map
-----------

.. list-table:: Management AXI4-Lite space
   :header-rows: 1

   * - Address
     - Contents
   * - ``0x00000``-``0x0FFFF``
     - Global management registers
   * - ``0x10000 * (p + 1)``, p = 0..3
     - BAR0 of port p, with exactly the layout a host sees, not subject to lock bits
   * - ``0x50000``-``0xFFFFF``
     - Unmapped

Address bits 1:0 are ignored. An AXI4-Lite read or write of an unmapped address, including every gap inside the
global registers and inside a BAR0 copy, returns SLVERR. A write with SLVERR changes nothing. ``awprot`` and
``arprot`` are ignored.

.. list-table:: BAR0 of one port
   :header-rows: 1

   * - Offset
     - Page
     - Access
   * - ``0x0000``-``0x0FFF``
     - Port identity and status
     - read only
   * - ``0x1000``-``0x1FFF``
     - Lookup page: BAR4 segment table, BAR2 windows, firewall
     - read and write, locked by ``LOCK.LOOKUP``
   * - ``0x2000``-``0x2FFF``
     - Scheduling of the traffic toward this host
     - read and write, locked by ``LOCK.SCHED``
   * - ``0x3000``-``0x3FFF``
     - MSI-X table and pending bits of this host
     - read and write, not locked
   * - ``0x4000``-``0x4FFF``
     - Doorbells, scratchpads and messages shared with the peers
     - read and write, not locked
   * - ``0x5000``-``0xFFFF``
     - Unmapped
     - reads return 0, writes are ignored, logged

A host never receives an error for a BAR0 access. A host read of an unmapped offset, including a gap inside pages
0 to 4, returns 0, and a host write there is ignored. Both log ``ERR_BAR0_ACCESS`` (code 11) for the host's own
port. A write to a read-only register of any page is ignored and not logged. A host write into a page whose lock
bit is set is ignored and logged as ``ERR_BAR0_ACCESS``. A two-DW access that hits an unmapped or locked DW logs
one error for the access, and its other DW executes normally.

The logged header of a BAR0 access error is built by the register file: type MRd or MWr, address = BAR0 offset of
the first DW, length 1 or 2, and the first and last byte enables of the access. Every other header field is 0.

BAR0 page 0: identity and status
--------------------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Description
   * - ``0x0000``
     - ``BAR0_ID``
     - 31:0
     - ``0x4B4E5442``
     - Identity
   * - ``0x0004``
     - ``BAR0_PORT_INFO``
     - 3:0 ``PORT``, 7:4 ``NUM_PORTS``, 15:8 ``FW_ENTRIES``, 31:16 ``SEGMENTS``
     - port number, 4, 32, 256
     - Own port number and capabilities
   * - ``0x0008``
     - ``BAR0_PORT_STATUS``
     - 0 ``LOOKUP_LOCKED``, 1 ``SCHED_LOCKED``, 8 ``ERR_VALID``, 15:12 ``ERR_CODE``
     - 0
     - Lock bits and first-error status of the port (copies of ``LOCK`` and ``ERR_STATUS``)
   * - ``0x000C``
     - ``BAR0_ERR_ID``
     - 15:0 ``REQUESTER_ID``, 25:16 ``TAG``
     - 0
     - Requester ID and tag of the captured first error

BAR0 page 1: lookup page
------------------------

Every register the ingress lookup of the port reads is placed in this page. A write here by the port's own host
holds that port's lookup stage until the new value is visible to it, so the host's next TLP is translated and
checked with the new value.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Description
   * - ``0x1000 + 8*i``, i = 0..255
     - ``SEG_LO(i)``
     - 0 ``VALID``, 5:4 ``PEER``, 31:12 ``BASE[31:12]``
     - 0
     - BAR4 segment entry i, low word (staged)
   * - ``0x1004 + 8*i``
     - ``SEG_HI(i)``
     - 31:0 ``BASE[63:32]``
     - 0
     - BAR4 segment entry i, high word (commits the entry)
   * - ``0x1800 + 8*k``, k = 0..3
     - ``BAR2_BASE_LO(k)``
     - 31:20 ``BASE[31:20]``
     - 0
     - BAR2 window base of slot k, low word (staged)
   * - ``0x1804 + 8*k``
     - ``BAR2_BASE_HI(k)``
     - 31:0 ``BASE[63:32]``
     - 0
     - BAR2 window base of slot k, high word (commits the base)
   * - ``0x1820``
     - ``BAR2_SLOT_LOG2``
     - 5:0
     - 20
     - log2 of the BAR2 slot size, 20 to 36
   * - ``0x1824``
     - ``BAR2_WINDOW_ENABLE``
     - 3:0, bit k for slot k
     - 0
     - BAR2 window enables. The bit of the own port is stored and has no effect.
   * - ``0x1828``
     - ``BAR4_SEG_LOG2``
     - 4:0
     - 12
     - log2 of the BAR4 segment size, 12 to 28
   * - ``0x1830``
     - ``FW_ENABLE``
     - 0
     - 0
     - Requester-ID firewall enable of the port
   * - ``0x1900 + 4*i``, i = 0..31
     - ``FW_ENTRY(i)``
     - 15:0 ``ID``, 23:16 ``BUS_LAST``, 25:24 ``MODE``
     - 0
     - Firewall entry i. ``MODE`` 0 off, 1 matches requester ID ``ID``, 2 matches every ID whose bus lies
       between ``ID[15:8]`` and ``BUS_LAST``, 3 is treated as off.

A value of ``BAR2_SLOT_LOG2`` below 20 is stored as 20 and one above 36 as 36. Likewise ``BAR4_SEG_LOG2`` is held
between 12 and 28. Reads return the stored value.

Segment entries and BAR2 bases are 64 bits wide and change as a whole. Each requester (each host and management)
has its own 64-bit staging register. A write of a low word merges into the low half of the requester's staging
register. A write of a high word merges into its high half and then commits the whole staging register to the
entry addressed by the high word, whichever entry the low word was written for. Software must therefore write the
low word of an entry and then its high word, or both as one two-DW write at the low offset. Byte enables merge
into the staging register, not into the entry. Management has one staging register for all four BAR0 copies and
the aperture registers.
Reads return the committed entry, never the staging register. The staging registers are reset to 0 and are not
readable.

Segment entries live in the ingress translation RAM. A read of a segment word takes a few cycles longer than other
reads, and the register file holds every later access until it has the data.

A committed entry applies to every TLP whose header reaches the port after the commit. For management this means
every TLP whose header arrives after the AXI4-Lite write response of the high word (or of ``FW_ENTRY``,
``FW_ENABLE``, ``BAR2_SLOT_LOG2``, ``BAR2_WINDOW_ENABLE``, ``BAR4_SEG_LOG2``). For a host it means every TLP
that follows its BAR0 write.

BAR0 page 2: scheduling
-----------------------

These registers shape the traffic that egress p sends toward host p. Source s is the port whose buffer holds
the TLP. The entry for s = p has no effect.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Description
   * - ``0x2000 + 4*s``, s = 0..3
     - ``SCHED_WEIGHT(s)``
     - 3:0
     - 1
     - Weighted deficit round robin weight of source s, 1 to 15. Quantum = weight * 512 bytes. A write of 0 is
       stored as 1.
   * - ``0x2010 + 4*s``
     - ``SCHED_RATE(s)``
     - 7:0
     - 0
     - Token bucket rate of source s in quarter bytes per cycle. 0 disables the cap.
   * - ``0x2020 + 4*s``
     - ``SCHED_DEPTH(s)``
     - 15:0
     - 4,096
     - Token bucket depth of source s in bytes

BAR0 page 3: MSI-X
------------------

Each host has 32 MSI-X vectors. The table and the pending-bit array have the layout of the PCIe base
specification. The MSI-X capability in the configuration header model names BAR0 with table offset ``0x3000``
and pending-bit array offset ``0x3800``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Description
   * - ``0x3000 + 16*v``, v = 0..31
     - ``MSIX_ADDR_LO(v)``
     - 31:2 address bits 31:2, 1:0 read as 0
     - 0
     - Message address of vector v, low word
   * - ``0x3004 + 16*v``
     - ``MSIX_ADDR_HI(v)``
     - 31:0 address bits 63:32
     - 0
     - Message address, high word
   * - ``0x3008 + 16*v``
     - ``MSIX_DATA(v)``
     - 31:0
     - 0
     - Message data
   * - ``0x300C + 16*v``
     - ``MSIX_CONTROL(v)``
     - 0 ``MASK``
     - 1
     - Vector control. Every vector is masked after reset.
   * - ``0x3800``
     - ``MSIX_PBA_LO``
     - bit v for vector v
     - 0
     - Pending bits, read only
   * - ``0x3804``
     - ``MSIX_PBA_HI``
     - 31:0 read as 0
     - 0
     - Upper half of the first pending-bit QWORD, read only

An interrupt raised at a vector sets its pending bit. While ``msix_enable`` of the host's port configuration is
set, ``msix_function_mask`` is clear and ``MASK`` of the vector is clear, the bridge sends the vector's write and
clears the pending bit. A vector that is masked therefore keeps its pending bit until it is unmasked, and then
its write is sent. Interrupts raised at one vector while its pending bit is set are merged into one write. The
pending bit of an unmasked vector can read as set for a few cycles after the interrupt, and for longer while the
host's four interrupt writes in flight (see the interface specification) have not left. While ``msix_enable``
is clear, interrupts are discarded and set no pending bit. Pending bits that were set before stay set and are
sent once MSI-X is enabled and the vector is unmasked.

The write is an MWr of one DW to the message address (``MSIX_ADDR_HI``:``MSIX_ADDR_LO``) with the message data.
Address, data and mask are read when the write is sent, so a table entry rewritten while its vector is pending
sends the new values. When several vectors of one host can be sent, they are served round robin: the
first sent is the lowest vector above the one sent last, wrapping to vector 0.

BAR0 page 4: doorbells, scratchpads and messages
------------------------------------------------

Page 4 holds one block of registers for every peer of the host. The block of peer k starts at ``0x4000 + 0x80*k``.
The block whose k is the host's own port is unmapped. Below, h is the host that owns the BAR0 and k the peer.

For each ordered pair there is one doorbell, written by the sender and cleared and masked by the receiver, and
four message registers, written by the sender and acknowledged by the receiver. Each unordered pair shares eight
scratchpads, which both hosts see at the same offsets of their blocks for each other.

.. list-table::
   :header-rows: 1

   * - Offset in block k
     - Name
     - Bits
     - Reset
     - Description
   * - ``0x00``
     - ``DB_OUT(k)``
     - 31:0
     - 0
     - Doorbell from h to k. A write of 1 sets that bit. Writes of 0 have no effect. Reads return the doorbell
       as k sees it in ``DB_IN(h)``.
   * - ``0x04``
     - ``DB_IN(k)``
     - 31:0
     - 0
     - Doorbell from k to h. A write of 1 clears that bit.
   * - ``0x08``
     - ``DB_MASK(k)``
     - 31:0
     - 0
     - Mask of the doorbell from k to h. A set bit raises no interrupt.
   * - ``0x0C``
     - ``DB_VECTOR(k)``
     - 4:0 ``BELL``, 12:8 ``MESSAGE``, 20:16 ``EMPTY``
     - k, 4 + k, 8 + k
     - MSI-X vectors of h that the events of peer k raise
   * - ``0x10``
     - ``MSG_STATUS(k)``
     - 3:0 ``OUT_FULL``, 11:8 ``IN_FULL``
     - 0
     - Bit j of ``OUT_FULL`` is set while message j from h to k is full. Bit j of ``IN_FULL`` is set while
       message j from k to h is full. A write of 1 to an ``IN_FULL`` bit acknowledges that message and makes it
       empty. ``OUT_FULL`` is read only.
   * - ``0x20 + 4*j``, j = 0..3
     - ``MSG_OUT(k, j)``
     - 31:0
     - 0
     - Message j from h to k. A write while the message is empty stores the data and makes it full. A write
       while it is full is ignored. Reads return the stored message.
   * - ``0x30 + 4*j``
     - ``MSG_IN(k, j)``
     - 31:0
     - 0
     - Message j from k to h, read only
   * - ``0x40 + 4*i``, i = 0..7
     - ``SPAD(k, i)``
     - 31:0
     - 0
     - Scratchpad i shared by h and k

Offsets ``0x14``-``0x1C`` and ``0x60``-``0x7F`` of a block and ``0x4200``-``0x4FFF`` are unmapped.

Interrupts of page 4
~~~~~~~~~~~~~~~~~~~~

Every event below raises one MSI-X vector of one host, given by that host's ``DB_VECTOR`` of the other host.

.. list-table::
   :header-rows: 1

   * - Event
     - Raises at
     - Vector
   * - Write of ``DB_OUT(k)`` by h that sets at least one bit that k has not masked in ``DB_MASK(h)``. Bits that
       were already set count as well.
     - k
     - ``BELL`` of k's ``DB_VECTOR(h)``
   * - Write of ``DB_MASK(k)`` by h that clears a mask bit whose doorbell bit in ``DB_IN(k)`` is set
     - h
     - ``BELL`` of h's ``DB_VECTOR(k)``
   * - Write of ``MSG_OUT(k, j)`` by h while the message is empty
     - k
     - ``MESSAGE`` of k's ``DB_VECTOR(h)``
   * - Write of ``MSG_STATUS(k)`` by h that acknowledges at least one full message from k
     - k
     - ``EMPTY`` of k's ``DB_VECTOR(h)``

One write raises at most one vector, whatever the number of bits or messages it touches. Clearing a doorbell bit
and reading any register raise nothing.

Management reaches page 4 of port p through its BAR0 copy and then acts exactly as host p. A doorbell set or a
message written there raises the peer's vector as if host p had written it.

Global management registers
---------------------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Reset
     - Description
   * - ``0x00000``
     - ``MGMT_ID``
     - 31:0
     - ``0x4B4E5442``
     - Identity
   * - ``0x00004``
     - ``MGMT_VERSION``
     - 15:0 minor, 31:16 major
     - ``0x00010000``
     - Register map version 1.0
   * - ``0x00008``
     - ``MGMT_CAPS``
     - 3:0 ``NUM_PORTS``, 15:8 ``FW_ENTRIES``, 31:16 ``SEGMENTS``
     - 4, 32, 256
     - Capabilities
   * - ``0x00010 + 4*s``, s = 0..3
     - ``PARTITION(s)``
     - 3:0, bit d
     - 0
     - Source s may reach destination d when bit d is set. Nothing is allowed after reset.
   * - ``0x00020``
     - ``IRQ_STATUS``
     - bit 8*p + k
     - 0
     - Interrupt status of port p, class k (table below). Write 1 to clear.
   * - ``0x00024``
     - ``IRQ_ENABLE``
     - bit 8*p + k
     - 0
     - Interrupt enable mask. ``ntb_mgmt_irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``.

Per-port management registers
-----------------------------

The block of port p starts at ``0x00100 + 0x80*p``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Description
   * - ``0x00``
     - ``APERTURE_BASE_LO``
     - 31:12 address bits 31:12
     - 0
     - Lowest address that peers may reach in host p (staged)
   * - ``0x04``
     - ``APERTURE_BASE_HI``
     - 31:0 address bits 63:32
     - 0
     - High word, commits the base
   * - ``0x08``
     - ``APERTURE_LIMIT_LO``
     - 31:12 address bits 31:12, 11:0 read as ``0xFFF``
     - ``0xFFFFFFFF``
     - Highest address that peers may reach in host p (last byte of the last 4 KB page, staged)
   * - ``0x0C``
     - ``APERTURE_LIMIT_HI``
     - 31:0 address bits 63:32
     - ``0xFFFFFFFF``
     - High word, commits the limit
   * - ``0x10 + 4*d``, d = 0..3
     - ``DEST_CAP(d)``
     - 9:0
     - 256
     - Cells that TLPs toward destination d may hold in buffer p
   * - ``0x20 + 4*c``, c = 0..2
     - ``CELL_RESERVE(c)``
     - 9:0
     - 32
     - Cells of buffer p reserved for class c (0 posted, 1 non-posted, 2 completion)
   * - ``0x2C``
     - ``SPLIT_POOL``
     - 9:0
     - 0
     - Cells of buffer p set apart for completions of later sub-requests, 0 to 172. A larger value is stored
       as 172.
   * - ``0x30 + 4*c``, c = 0..2
     - ``DESC_RESERVE(c)``
     - 8:0
     - 16
     - Descriptors of buffer p reserved for class c
   * - ``0x3C``
     - ``STALL_WEIGHT``
     - 7:0
     - 8
     - Amount by which the stall score of host p falls per beat sent
   * - ``0x40``
     - ``STALL_THRESHOLD``
     - 15:0
     - 4,096
     - Stall score above which host p is blocked
   * - ``0x44``
     - ``TIMEOUT``
     - 25:0
     - 28,750,000
     - Completion timeout of tracker p in cycles of ``clk``. The range is 28,750 (50 us) to 36,800,000 (64 ms).
   * - ``0x48``
     - ``LOCK``
     - 0 ``LOOKUP``, 1 ``SCHED``
     - 0
     - When set, host p cannot write BAR0 page 1 or page 2 of port p
   * - ``0x50``
     - ``ERR_STATUS``
     - 0 ``VALID``, 7:4 ``CODE``
     - 0
     - First error of port p since the last clear. Write 1 to ``VALID`` to clear it and rearm the capture. A
       clear sets ``VALID`` to 0, and ``CODE`` and the header log keep their values until the next capture.
   * - ``0x54``
     - ``ERR_HDR0``
     - 3:0 type, 13:4 length, 17:14 first BE, 21:18 last BE, 24:22 TC, 25 NS, 26 RO, 27 IDO, 28 poisoned,
       31:29 completion status
     - 0
     - Header log of the first error
   * - ``0x58``
     - ``ERR_HDR1``
     - 15:0 requester ID, 25:16 tag
     - 0
     -
   * - ``0x5C``
     - ``ERR_HDR2``
     - 31:0 address bits 31:0
     - 0
     -
   * - ``0x60``
     - ``ERR_HDR3``
     - 31:0 address bits 63:32
     - 0
     -
   * - ``0x64``
     - ``ERR_HDR4``
     - 15:0 completer ID
     - 0
     -
   * - ``0x68``
     - ``ERR_HDR5``
     - 12:0 byte count, 22:16 lower address
     - 0
     -
   * - ``0x70``
     - ``CONTAIN_STATUS``
     - 0 ``FENCED``, 1 ``BLOCKED``, 2 ``PURGE_DONE``, 3 ``RELEASE_HELD``, 8 ``LINK_DOWN``, 9 ``HOT_RESET``,
       10 ``FLR``, 11 ``STALL``
     - 0
     - Read only. Containment state of port p and every cause seen since the containment began.
   * - ``0x74``
     - ``CONTAIN_RELEASE``
     - 0 ``RELEASE``
     - 0
     - Write 1 to readmit port p. Reads return 0.
   * - ``0x78``
     - ``FENCE_DROPS``
     - 15:0
     - 0
     - TLP starts that ingress p ignores and headers that it drops while port p is fenced, and completions dropped
       at the end of a held release, saturating. TLPs that the purge frees from the queues are not counted. Any
       write clears it, also one with no byte enable set.
   * - ``0x7C``
     - ``BLOCK_DROPS``
     - 15:0
     - 0
     - Non-posted requests that host p sent while it was blocked, dropped, saturating. Reads that p sent
       before the block and that the block purge drops are not counted. Any write clears it, also one with no
       byte enable set.

The split-read pool keeps one descriptor out of the receive credits for each of its cells, because every held
completion carries at least one cell. ``SPLIT_POOL`` is clamped to at most 172 (``SPLIT_POOL_MAX``, ``KNTB_SPLIT_POOL_MAX`` in the C header), the largest pool
that buffer p can back while idle with its host still holding every credit it may have been granted. Granted
credits are never taken back, and each class is charged the larger of its use and its reserve. With the reserves
at their reset values an idle buffer can be charged as follows.

.. table:: Charges of an idle buffer

   ==========  ================================  ======================================================
   Class       Descriptors                       Cells
   ==========  ================================  ======================================================
   Posted      24, the outstanding header limit  120, the worst case of 24 headers and 384 data credits
   Non-posted  16, the reserve                   32, the reserve
   Completion  28, the outstanding header limit  124, the worst case of 28 headers and 384 data credits
   Total       68                                276
   ==========  ================================  ======================================================

Of the 256 descriptors, 16 are kept for built completions and 68 can be charged as above, which leaves 172 for
the pool. The cells do not limit it, because 512 cells less 172 leave 340 for the 276. Management must keep
``SPLIT_POOL`` plus, for each class, the larger of its ``DESC_RESERVE`` and its header credit limit (24 posted, 8
non-posted, 28 completion) at or below 240. In the same way ``SPLIT_POOL`` plus, for each class, the larger of its
``CELL_RESERVE`` and the cells its credit limits can bring (120 posted, 12 non-posted, 124 completion) must stay
at or below 512. ``SPLIT_POOL`` must be raised only while buffer p queues no TLP, because credits that the buffer
has granted are not taken back. Otherwise the buffer cannot honour every reserve and stops returning the credits
of every class.

Aperture bases and limits are staged and committed like segment entries (see the lookup page): a write of a low
word merges into the low half of the management staging register, and a write of a high word commits the whole
staging register, so a TLP never sees half of a new aperture. Software writes the low word and then the high word.
Reads return the committed value.

Type codes and completion status codes are those of ``kntb_tlp_type_e`` and ``kntb_cpl_status_e``.

``CONTAIN_STATUS`` follows the containment unit with a delay of one cycle. A write of 1 to ``CONTAIN_RELEASE``
reaches the containment unit as one release of port p two cycles after the write executes, and the containment
specification (interface specification, section Containment) says when it is taken. ``RELEASE_HELD`` is set
while a release of a fenced port p waits for completions that p queued before its previous release from a fence.
The release then takes effect by itself when they have left, or when the bridge has dropped them at the end of
the hold that the interface specification allows, and ``FENCED``, ``PURGE_DONE`` and ``RELEASE_HELD`` fall
together. Completions dropped at the end of the hold count in ``FENCE_DROPS`` of port p. Software that needs port p back polls ``CONTAIN_STATUS`` until ``FENCED`` is
clear.

.. list-table:: Pair counters
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Reset
     - Description
   * - ``0x02000 + 0x80*s + 0x20*d + 8*c``, s, d = 0..3, c = 0..2
     - ``STATS_LO(s, d, c)``
     - 31:0
     - 0
     - Bits 31:0 of counter c of source s toward destination d. The read also latches bits 47:32.
   * - ``0x02004 + 0x80*s + 0x20*d + 8*c``
     - ``STATS_HI(s, d, c)``
     - 15:0
     - 0
     - Bits 47:32 latched by the last ``STATS_LO`` read of management, whichever counter it was

Counter c is 0 for payload bytes, 1 for TLPs and 2 for cycles in which the head of source s waited for the
credits of d alone. Source d toward destination d counts the internal source of port d. A TLP that port d sends
and its payload bytes are counted when the controller takes its first beat, so a TLP that the transmit stop removes
at a containment of d is never counted, and each piece of a TLP that the bridge splits counts as one TLP. The count
reaches the counter at most 40 cycles after that beat. The counters are 48 bits
wide, count from reset and wrap. Software reads ``STATS_LO`` and then ``STATS_HI`` of the same counter and gets the
48-bit value of the moment of the low read, even if the counter moved on between the two reads. Writes are ignored.
Offsets with c = 3 are unmapped. Each read waits for the statistics unit, which takes a few cycles longer than a
register read.

.. list-table:: Error counters
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Reset
     - Description
   * - ``0x01000 + 0x40*p + 4*e``, e = 1..13
     - ``ERR_COUNT(p, e)``
     - 15:0
     - 0
     - Errors of code e reported for port p, saturating at ``0xFFFF``. Any write clears the counter, also one
       with no byte enable set.

Port status and test registers
------------------------------

The block of port p starts at ``0x03000 + 0x40*p``. Hosts cannot reach it.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Description
   * - ``0x00``
     - ``TRK_COUNT``
     - 8:0 ``ALLOCATED``, 24:16 ``QUARANTINE``
     - 0
     - Read only. Entries of tracker p (reads sent to host p) that are allocated, and entries that are in
       quarantine. The first entry of a split read counts as allocated until the whole read has ended.
   * - ``0x04``
     - ``PURGE_DROPS``
     - 15:0 ``MSIX``, 31:16 ``READ_CPL``
     - 0
     - Interrupt writes toward host p, and completions that port p built toward host p, dropped by a purge. Each
       saturates at ``0xFFFF``. Any write clears both, also one with no byte enable set.
   * - ``0x08``
     - ``BAR0_DROPS``
     - 15:0
     - 0
     - BAR0 requests of host p dropped because port p was fenced, saturating at ``0xFFFF``. Any write clears it,
       also one with no byte enable set.
   * - ``0x0C``
     - ``ECC_INJECT``
     - 9:0 ``BIT_A``, 25:16 ``BIT_B``, 30 ``TWO``, 31 ``ARM``
     - 0
     - Error injection into the next cell written into cell buffer p
   * - ``0x10``
     - ``TRK_UNANSWERED``
     - 15:0
     - 0
     - Reads sent to host p that tracker p ended without a completion because their requester had held every
       place for CAs in buffer p open to it for 65,536 cycles, saturating at ``0xFFFF``. Any write clears it, also
       one with no byte enable set.
   * - ``0x14``-``0x3F``
     - unmapped
     -
     -
     -

``TRK_COUNT`` follows tracker p with a delay of two cycles. The drop counters count the drops of the cycle in
which they are cleared, so no drop is lost to a clear.

``TRK_UNANSWERED`` counts a read once when tracker p ends it without a CA because its requester has been given up
(interface specification, section Containment), whether a walk or a timeout ends it, and also when all its bytes
had been queued by then.

``BAR0_DROPS`` counts the BAR0 requests of host p that are dropped unexecuted because port p is fenced, once each,
and ``PURGE_DROPS.READ_CPL`` counts the register-read completions toward host p that are dropped, and during a
block of p also the UR and CA completions that port p built for requests of p.
``PURGE_DROPS.MSIX`` counts every interrupt write toward host p that is dropped, once, whether the MSI-X queue
drops it or egress p has already taken it and removes it when port p stops transmitting. The interface
specification gives the rules in its sections Errors and logging, and Containment.

A write to ``ECC_INJECT`` while ``ARM`` reads 0 stores ``BIT_A``, ``BIT_B`` and ``TWO`` under their byte enables
and, when bit 31 is written with 1, arms the injection. A write while ``ARM`` reads 1 is ignored, so an armed
injection can be neither changed nor cancelled. The injection reaches buffer p three cycles after the write
executes. The first cell that ingress p writes from then on is stored with bit ``BIT_A`` of its stored word
inverted, and also bit ``BIT_B`` when ``TWO`` is set. A read of ``ECC_INJECT`` that executes two cycles or more
after that cell write returns ``ARM`` as 0. Every cell counts, whatever becomes of its TLP later. Of two cells
written in one cycle, the one received first is taken. Software arms the injection while host p sends nothing,
and then sends the TLP whose first cell is to be hit. The stored word is never rewritten, so the error stays in that
cell until the cell is freed.

Stored cell word
~~~~~~~~~~~~~~~~

A cell is stored as a 576-bit word of eight (72,64) SECDED codewords. Codeword k (k = 0..7) occupies bits
``72k+71``-``72k`` and protects payload bytes ``8k+7``-``8k`` of the cell. Inside a codeword, bit b is:

.. list-table::
   :header-rows: 1

   * - Bit b
     - Contents
   * - 0-63
     - data bit b, which is bit ``64k+b`` of the cell (byte ``8k + b/8``, bit ``b mod 8`` of that byte)
   * - 64-70
     - Hamming check bit j = b - 64
   * - 71
     - overall parity, the XOR of bits 0 to 70, so the XOR of the whole codeword is 0

Data bit i of a codeword has Hamming position ``pos(i)``, the (i+1)-th integer from 3 upward that is not a power
of two (``pos(0)`` = 3, ``pos(1)`` = 5, ``pos(3)`` = 7, ``pos(4)`` = 9, ``pos(63)`` = 71). Check bit j is the XOR
of every data bit i whose ``pos(i)`` has bit j set. A codeword with one bit inverted, data or check or parity, is
corrected. One with two bits inverted is uncorrectable. ``BIT_A`` and ``BIT_B`` are bit indexes ``72k + b`` into
the stored word, so two bits in one codeword make the cell uncorrectable and two bits in different codewords leave
it correctable. An index of 576 or above inverts nothing, and ``BIT_B`` equal to ``BIT_A`` leaves the codeword
intact.

Error codes and interrupts
--------------------------

Each unit reports at most one error per port per cycle, and so does the register file itself. Every report
increments the counter of its port and code. When ``ERR_STATUS.VALID`` of the port is clear, the first report is
captured with its header and ``VALID`` is set. Of reports arriving in the same cycle the ingress wins, then the
cell buffer, the egress, the tracker and the register file. A write to ``ERR_STATUS``, ``ERR_COUNT`` or
``IRQ_STATUS`` clears in the cycle after it executes. A clear and a report in that cycle leave the report
captured. A report whose code has an interrupt class sets its status bit. ECC errors in cells are reported under
the port of the egress that read the cell, as the interface specification (section Errors and logging) gives.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Interrupt class k
   * - 1
     - ``ERR_XLATE_MISS``
     - 0
   * - 2
     - ``ERR_PARTITION``
     - 1
   * - 3
     - ``ERR_APERTURE``
     - 2
   * - 4
     - ``ERR_FIREWALL``
     - 3
   * - 5
     - ``ERR_UNEXPECTED``
     - 4
   * - 6
     - ``ERR_UNSUPPORTED``
     - none
   * - 7
     - ``ERR_MALFORMED``
     - none
   * - 8
     - ``ERR_ECC_CORR``
     - none
   * - 9
     - ``ERR_ECC_UNCORR``
     - 5
   * - 10
     - ``ERR_TIMEOUT``
     - 6
   * - 11
     - ``ERR_BAR0_ACCESS``
     - none
   * - 12
     - ``ERR_RX_OVERFLOW``
     - none
   * - 13
     - ``ERR_UNAVAILABLE``
     - none

Interrupt class 7 of port p is not an error code. It is set when port p reports contained, after a link down, hot
reset, function-level reset or stall block. A status bit that is set in the same cycle as a write of 1 clears it
stays set.

Lock bits
---------

``LOCK.LOOKUP`` and ``LOCK.SCHED`` of port p protect BAR0 pages 1 and 2 of port p, the only host-visible pages
that management programs. Everything else that management owns (the global registers, port blocks, error
counters, containment registers and pair counters) lies in the management space, which no host can reach. Pages 3
and 4 belong to the host and its peers and have no lock bit. Management writes ignore every lock bit.

Programming after reset
-----------------------

The reset values let traffic run once management has written the partition matrix and the translation (BAR2
window bases and enables, or BAR4 segment entries). Every source has weight 1 and no rate cap, every destination
may hold 256 cells of each buffer, each class keeps 32 cells and 16 descriptors in reserve, the split-read pool is
empty, BAR2 slots are 1 MB, BAR4 segments are 4 KB and the firewall is off. Management must program the split-read
pool before reads larger than a host's Max Read Request Size can use more than their first sub-request. Every
MSI-X vector is masked after reset, so a host programs and unmasks its table before doorbells and messages
interrupt it.
