Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and again later
by a second reading of the plan. The registered boundary between the port slices was reviewed on its own by one
reviewer who had only the requirements and the changed sections (rows 18 to 25), and so were the tail store of one
slot per tracker entry (rows 32 to 35 and 50) and the concurrent purges of several ports (rows 38 to 46). Rows 26
to 31 and 44 are faults found by the unit tests and checkers while those changes were built, rows 51 and 52
were found while failures of overlapping containments were traced, row 53 was stated as a limitation of the
egress marks before it was fixed, and row 54 was found by a random containment test at the top level after the
fix of row 50. Rows 55 to 63 were found by one reviewer who had only the requirements and the changed sections of
the tail cap, the completion boundary rule, the egress marks and the purge walk. Row 64 was found by a top-level
test of a port reset during the purge of another port, and row 65 was stated as a limitation of the egress
marks before it was fixed. Rows 66 to 74 were found by one reviewer who had only the requirements and the changed
sections of the late links toward a purged port, the fence that joins a block purge, the held first entry and
held release, and the partial free. Rows 75 to 83 were found by one reviewer who had only the requirements and the
changed sections of the completion behind a write that the fence dropped, the block purge of a blocked host's reads,
the late bytes of purged entries, the quarantine charge and the cancel of a split read ended in error. Rows 75, 76, 82
and 83 and later 77 and 78 have since been fixed, and the others are in the known-issues list of the README. Row 84 was found by the
cell buffer unit test in the second simulator, and row 85 by two top-level sweeps of containment races that hung. Rows 86 to 95 were found by one
reviewer who had only the requirements and the changed sections of the fence that waits for the ingress, the
transmit-credit refund, the late bytes of a blocked head and of the walked entry, the marks of an older epoch, the
read that waits for a walked list, the fence-cut charge and the split-read pool limit. Rows 96 and 97 were found
by the tracker unit test while the walk that answers every read toward a blocked host was built. Rows 98 to 107
were found by one reviewer who had only the requirements and the changed sections of that walk, the release hold
for TLPs on their way into a buffer, the transmit credits at a link reset, the pair counters, the stand-in CA
queue, the completions and interrupt writes dropped at a block, the ingress flag of the fence walk and the
priority of fenced drops at the cell release. Rows 98 to 100 are fixed, and the others have no fix yet. Each row
below is a fault shown with a concrete case, the fix taken into the architecture, and the test or run that covers
it. A covering test
marked "fails" exists and fails for the reason
given. It stays in the suite and in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Two short TLPs in one beat, or a 96-byte write starting at byte 32, complete two cells in one beat. With
       one cell write per cycle and a receive side that cannot stall, payload is lost.
     - high
     - The ingress writes up to two cells per cycle into two banks, and cell reads yield to writes.
     - ``two_start_beats`` (top level)
   * - 2
     - BAR0 writes and reads, waiting behind peers' posted writes, hold no descriptor, so their credits return at
       once and the BAR0 and internal completion queues overflow.
     - high
     - Every BAR0 request and every rejected non-posted request holds a descriptor until it has been dealt with,
       so both queues are bounded by the receive credits.
     - ``bar0_flood`` (top level)
   * - 3
     - A host rewrites its own BAR4 segment and sends a TLP to that segment in the next beat. The TLP is looked up
       before the write commits and goes to the old peer.
     - high
     - A BAR0 write to lookup state holds its own port's lookup stage until the write has committed.
     - ``segment_rewrite`` (top level)
   * - 4
     - A stall timer of "no credit return for 4,096 cycles" blocks a healthy host whose reads wait for tags, and
       never fires on a host that returns one credit every 4,000 cycles.
     - high
     - A stall score rises only on cycles held by the destination's credits alone and falls by a weight per beat
       sent. The host is blocked above a threshold.
     - ``stall_isolation`` (full withholding, with the loss measured against the same traffic without the
       stall), ``stall_isolation_trickle`` (credits returned in a trickle), ``stall_slow_host`` (a host that
       answers after 2,500 cycles with the tracker toward it full is never blocked), ``stall_isolation_np``,
       ``stall_isolation_cpl``
   * - 5
     - Parked completions of later sub-requests count against the requester's cap, so the ingress withholds
       completion credits and the first sub-request's completion can never arrive.
     - high
     - Parked cells are charged to a split-read reservation pool, outside the cap and the credit pool.
     - ``split_read_park`` (six 4 KB reads split at 512 bytes, answered newest first, with a cap of 16 cells
       toward the requester). ``read_throughput_split`` fails, because every later sub-request holds its pool
       cells for a whole completion latency, so 4 KB reads split at 512 bytes reach 0.16 of the completion beat
       rate with 128 pool cells.
   * - 6
     - A split read with some sub-requests issued is answered twice at containment, or its parked data leaves
       around a timeout error completion.
     - high
     - Once the first sub-request is issued the tracker owns the answer. A timeout or containment gives one CA
       completion for every byte not yet queued and discards parked data.
     - ``containment_split_read``, ``timeout_middle`` (a lost middle sub-request gives one CA completion for
       every byte after the first sub-request, and its logged header), ``split_read_error``
   * - 7
     - A two-bit generation wraps (and 00 is not a legal 10-bit tag prefix). An entry released by a timeout is
       reused three times before the late completion arrives, which then delivers one host's data to another
       host's read.
     - high
     - Generations cycle 01, 10, 11. Entries released by a timeout or requester containment stay in quarantine.
     - Bounded check of tag allocation and release (``make formal``, ``tracker``), ``late_completion`` (a
       completion after its timeout while the tracker is busy), ``completion_log`` (completions for a
       quarantined and for a retired entry, each discarded and logged with its own header),
       ``late_completion_churn`` (8-bit tags, reads ignored and answered late inside their quarantine while
       two requesters turn the entries over)
   * - 8
     - Stamps compared as "retired has reached the stamp" hang a read when posted writes retire past the counter
       width while it waits.
     - high
     - A stamp is unmet only while it lies inside the outstanding window of the pair.
     - Formal proof of the ordering rule (``make formal``, ``order_window``), ordering model (``make model``),
       ``ordering_wrap`` (top level)
   * - 9
     - Single-port SRAM for descriptors and tracker tables caps reads at 0.5 to 0.89 of the beat rate.
     - high
     - One-read one-write register-file macros for descriptors, BAR4 segments and tracker fields.
     - ``read_throughput`` and ``read_throughput_64b`` (top level), synthesis with the macros mapped
       (``make synth``)
   * - 10
     - The scheduler loop had two adds in series, about 2,500 ps against 1,739 ps.
     - high
     - Comparisons are precomputed from registered values, the grant only selects, and credit returns and refills
       enter one cycle later.
     - ``two_start_beats`` (back-to-back one-beat TLPs), bounded-service proof ``sched_service``, and synthesis
       (``make synth``), whose remaining timing misses are in the README's known issues.
   * - 11
     - While a host is blocked for a stall, completions toward it still fill the other buffers up to its cap, so
       other hosts' reads hang.
     - high
     - While blocked, completions toward the host are discarded, its tracker entries elsewhere go to quarantine,
       and its new non-posted requests are dropped.
     - ``stall_isolation`` (the stalled host also reads from the others), ``stall_isolation_cpl`` (the stalled
       host withholds only completion credits while its own reads are outstanding)
   * - 12
     - An error completion for one sub-request of a split read does not end the read, so the later sub-request's
       data arrives under a tag the requester has already reused. A timeout leaves the same hole.
     - high
     - An error status or timeout on any sub-request ends the original read with one error completion, discards
       its parked data, quarantines its outstanding entries and cancels its unissued sub-requests.
     - ``split_read_error`` (a UR on the second of four sub-requests), ``split_read_errors`` and
       ``tag8_split_reads`` (UR or CA on the first, a middle or the last sub-request of reads answered out of
       order, with 10-bit and 8-bit tags), ``timeout_middle``, ``random_split_errors`` and ``split_backpressure``
       (UR, CA and poisoned data at random under random headers, the second under backpressure)
   * - 13
     - Containment frees host x's queued posted writes and counts them retired, which releases a completion from x
       stamped behind them. The requester reads stale memory with a success status. An interrupt write behind a
       purged doorbell's data is released the same way.
     - high
     - A completion stamped behind a purged posted write becomes one CA completion for its read. An internal
       interrupt write whose stamp covers a purged write is cancelled.
     - Ordering model (``make model``). ``contain_stale_register`` for the register-read completion.
       ``containment_stale_completion`` (a completion of the reset host stamped behind its purged writes leaves
       as one CA) and ``contain_stale_msix`` (the interrupt write behind the purged writes is dropped)
   * - 14
     - Cells are credited against the total free count, but each bank has its own free list. With three banks
       full and one bank free, two cells per beat need two banks, one bank takes one write per cycle, and
       credited data is lost.
     - high
     - See the cell buffer section of the architecture for the write queue and the credit rule that bounds it.
     - ``cellbuf_unit``, single-free-bank phase, which fails when the credit rule is removed
   * - 15
     - A host that withholds only non-posted (or only completion) credits while taking posted writes never raises
       the stall score, because posted beats keep lowering it. Reads toward it fill the source's non-posted
       reserve, and the source's reads to every other host stop.
     - high
     - The stall score is kept per class toward each host, lowered only by beats of that class. Any class above
       the threshold blocks the host.
     - ``stall_isolation_np`` (non-posted credits withheld), ``stall_isolation_cpl`` (completion credits
       withheld)
   * - 16
     - Blocking a stalled host frees a partly issued split read's descriptor, expecting the host's own tracker
       chain to answer, but that tracker is not walked for a blocked host. The first sub-request completes, the
       chain ends, and the remaining bytes are never answered.
     - high
     - Blocking host x also ends every read in tracker x that has unissued sub-requests with one CA completion,
       and quarantines its outstanding entries, because x can still answer.
     - ``stall_split_read`` (a split read toward a host that withholds its credits ends with one CA once the
       host is blocked), ``tracker_unit`` (the cancel of a read in flight comes before its CA)
   * - 17
     - Sub-requests cut by size alone end off the read completion boundary (a 1,024-byte read at 0x020 split at
       512 gives a sub-request ending at 0x220), and a completer with a 64-byte boundary may return 64 bytes first
       to a requester with a 128-byte boundary. Splitting alone cannot make every non-final piece end on the
       requester's boundary.
     - high
     - Every sub-request but the last ends at an address aligned to the Max Read Request Size, and an off-boundary
       completion tail is joined to the next completion of the same read.
     - ``completion_rcb`` (a 64-byte completer boundary toward a 128-byte requester boundary),
       ``split_read_enables`` (sub-requests at a Max Read Request Size of 128 with one-DW first and last
       pieces), ``read_sizes`` (every pair of Max Read Request Size and Max Payload Size), ``random_config``,
       ``poisoned_join``, ``join_error`` (a UR behind a held tail covers the tail), ``join_timeout`` (the log
       of a timeout behind a held tail has the header of the error completion), ``tracker_unit``
   * - 18
     - A completion cut at the requester's Max Payload Size starts its second piece inside a cell that the
       first piece has already read. A read frees its cell, so the second read sees a freed cell, which may
       already hold another TLP's data, and the cell is freed twice.
     - high
     - A cell read carries a keep flag. Every read of a shared cell but the last keeps it, and the last frees it.
     - ``cellbuf_unit`` keep phase, ``egress_shifted`` (top level)
   * - 19
     - The egress purge frees prefetched descriptors that it never reads, and a client free releases no cells,
       so their cells are lost.
     - high
     - A client free may ask the buffer to release the descriptor's cells as well.
     - ``cellbuf_unit`` unread-free phase
   * - 20
     - A purge walk of buffer 0 frees queue [1][P] one descriptor per cycle while egress 1 keeps popping it, so
       about half of the contained host's queued writes still reach host 1 and its reads are issued.
     - medium
     - The purge detaches every queue it will walk in one cycle, so later pops of those queues are answered
       empty.
     - ``cellbuf_unit`` purge phase with a client popping the walked queue
   * - 21
     - A host that withheld credits is blocked and purged, so no head waits for it and no beat is sent. Its
       stall score neither rises nor falls and stays above the threshold, and it is blocked again at every
       release.
     - high
     - The egress clears the stall scores of its port while the port is unavailable.
     - ``egress_unit`` stall phase
   * - 22
     - One host rings a doorbell mapped to vector 0 every few cycles, and another host's doorbell maps to
       vector 3. The MSI-X sender always takes the lowest pending vector, so vector 3 is never sent.
     - high
     - Pending vectors of one host are served round robin.
     - ``msix_order`` (top level), ``regs_unit``
   * - 23
     - An MSI-X write is a posted internal TLP, and posted heads do not check ordering stamps, so it could pass
       the 4 KB write that came before its doorbell.
     - high
     - No change was needed. The internal candidate of an egress, an MSI-X write or a completion, is eligible
       only when its stamps toward every peer are met, as the ordering rules state.
     - ``doorbell_msix`` (top level)
   * - 24
     - A host is blocked for withholding posted credits while it still returns completion credits. Its new
       reads are dropped and completions toward it are discarded, so its reads end in neither their byte count
       nor an error completion at the bridge.
     - high
     - None. A blocked host is being contained, and the architecture drops its requests because no completion
       can be promised to reach it. Its own completion timeout ends those reads, and management must release
       it. Listed in the known issues.
     - ``stall_isolation_np`` (top level)
   * - 25
     - Host 2's posted write reaches the bridge one cycle before host 1's doorbell write toward the same host
       executes. The MSI-X write is stamped before host 2's write is counted and may be sent first.
     - low
     - The MSI-X write is stamped when it reaches the port slice, after the doorbell write executed. The
       interface now states the guarantee for the ringing host's own earlier writes and for writes already
       enqueued, and leaves the order free against another host's write still in the ingress.
     - ``doorbell_msix`` (top level, a third host's write 64 cycles ahead of the doorbell)
   * - 26
     - A host's BAR0 write waits in the register file's queue of four when its port is fenced. The local unit
       drops only what it has not yet sent, so the write executes after the fence and changes a register that
       the reset host and management no longer expect to change.
     - medium
     - The register file drops every host access that its arbiter grants while the port is fenced, answers a
       dropped read with zero so the local unit can drop its completion, and counts each dropped write in
       ``BAR0_DROPS``. The dropped completion counts in ``PURGE_DROPS.READ_CPL``.
     - ``regs_unit`` (fenced accesses of every port), ``bar0_drops`` (top level)
   * - 27
     - A cell with an uncorrectable error is read by egress 2 from buffer 0. The buffer reports
       ``ERR_ECC_UNCORR`` under port 0 with a zero header and the egress reports it again under port 2, so the
       error counts twice and may take port 0's header log from a real error there. A corrected cell counts
       under port 0, not under the egress that read it.
     - low
     - The buffer reports only its descriptor errors. Uncorrectable cells are reported by the egress under its
       own port with the piece's header, and corrected cells reach the register file per reading client.
     - ``cellbuf_unit`` (injection case), ``regs_unit`` (corrected cells per client)
   * - 28
     - A posted write cut at the Max Payload Size, or a cut completion, is dropped by a purge after its first
       piece was granted. Its descriptor is freed without cells, so the cells no piece has read stay allocated
       for good, and every such purge shrinks the buffer.
     - high
     - The remaining pieces of such a head go to the data side, which reads their cells without keep and frees
       the descriptor. Their TLPs are removed at the transmit port and take no credits.
     - ``egress_unit`` (partial run)
   * - 29
     - Two reads of one host toward a fenced peer carry the same tag under two requester IDs, and both have
       completions stamped behind a purged write. The second read is taken as already answered, its first
       completion is dropped, and its last one leaves as a CA with too small a byte count.
     - medium
     - Answered reads are kept in eight slots per peer keyed by requester ID and tag, compared in parallel with
       the registered head. A bit per tag remains only for reads beyond the eighth.
     - ``egress_unit`` (stale run)
   * - 30
     - A fenced peer is released while its marked completions still wait for credits toward this host. The
       marks end at the release, and the completions leave as data after their posted writes were purged.
     - high
     - The marks are kept until the peer is available again and its completion class has been seen empty.
     - ``egress_unit`` (late stale run)
   * - 31
     - A marked completion joins a held tail of its read. It is sent unchanged with the tail, as data behind a
       purged write.
     - high
     - It is sent as the read's CA with the tail's byte count and lower address. The piece register is told
       that the head is marked and that it leaves without a grant, so it takes no marked completion whole into
       its store and frees the joined tail with its cells as an orphan, also when the joined piece would have
       left a new tail.
     - ``egress_unit`` (marked join runs)
   * - 32
     - Host s has ``rcb_128`` set and host d splits on 64 bytes. Host s issues about 60 reads of 512 bytes
       to host d, and host d answers the first 448 bytes of each and holds back the last 64. Each answer
       leaves a 64-byte tail that keeps its seven cells, and about 60 tails fill the completion room of
       buffer d (about 448 cells). The completions that would join the tails cannot be stored, host d runs
       out of completion credit, and its completions toward every host stop until a read times out. Up to
       256 tails of three requesters can hold cells of one buffer.
     - high
     - The tracker of the completer caps the entries of reads that can leave a tail (requester with ``rcb_128``
       set, completer with it clear) at min(floor((C − 32) / 3), D − 1), where C and D are the cells and
       descriptors the completion class of the completer's buffer can hold (row 55). Once the pieces ahead of
       it have been read, a tail keeps at most three cells and one descriptor (row 61), so the room always
       takes one more full completion. The cap is 109 at the reset values.
     - ``tracker_unit`` (cap at two settings), ``tail_room_hold`` and ``tail_cap_three`` (top level)
   * - 33
     - A joined piece is granted with ``join_free`` in cycle g, and a purge flush of its source starts in
       cycle g + 1. The valid flop of the tail's slot still reads 1 in that cycle, so the flush picks the
       slot and frees the tail descriptor with its cells in cycle g + 2. The data side frees the same
       descriptor again through ``join_free``, and two later TLPs can share cells.
     - high
     - The entry of a pending join clear is masked from the flush and orphan pick trees, and a registered
       pick is offered only while the valid flop of its entry is set and no clear of it is pending. A
       checker assertion states that a descriptor granted with ``join_free`` is never offered for a tail
       free until it is kept as a tail again.
     - ``reseg_unit`` (flush one and two cycles after a join grant, failed before the fix)
   * - 34
     - As row 33, with an error completion or a converted abort that joins the tail and is granted with
       ``join_free``, followed in the next cycle by a purge flush of its source.
     - high
     - As row 33.
     - ``reseg_unit`` (flush one and two cycles after an error completion that joins the tail, failed before
       the fix)
   * - 35
     - Host s has ``rcb_128`` set and host d answers 512-byte reads with 64-byte completions. While the store
       holds a tail, every head is held for a check cycle and a join takes another, so the source moves two
       completions in five cycles (40% of the beat rate), below the 90% read-throughput target.
     - medium
     - The piece register looks up the store with the head behind the current one a cycle ahead and
       extends the write bypass by a cycle. A completion that is a tail as a whole is then popped in its
       first cycle as the head, while no fence has armed the marks of its source, and the next completion
       of its read loads with the joined piece and is not held.
     - ``reseg_unit`` measures the rate (128 completions in 128 cycles) and fails if it drops below the
       stated figure, ``read_throughput_64b_rcb`` (top level, row 61)
   * - 38
     - Host x stops returning credits and is blocked while a register-read completion and an MSI-X write of
       host p are stamped behind a posted write of x toward p. The local unit and the MSI-X queue mark both
       on the block purge, although a block frees no posted write of x, so p gets CA for a good register read
       and loses its interrupt.
     - high
     - The local unit and the MSI-X queue register ``ctn_purge_fence`` with the pulse and mark only on fence
       purges.
     - ``local_unit`` (half the random purges are block purges), ``msix_unit`` (block purge of a peer with
       unmet stamps)
   * - 39
     - Buffer x holds 256 one-cell posted writes and x is blocked, then reset one cycle after its block purge
       was granted. The fence walk waits for the block walk, each takes 768 cycles with the cell release to
       itself, and the release is shared with client frees and ingress drops.
     - high
     - The cell release takes turns between ingress drops and the lists of the buffer cycle by cycle, and the
       walk reads its next descriptor in the cycle its last list is taken, so a pass takes at most two cycles
       per descriptor or per cell, whichever is more, and 32 more. The two walks of this case then take about
       1,120 cycles. A fence still does not take over an open block purge, because the sequencer and every
       unit answer the two purges in turn.
     - ``cellbuf_unit`` (block walks of a full buffer while the ingress drops, and a fence walk right after a
       block purge, each checked against its budget and their sum against 2,048 cycles), ``purge_walk_full``
       (top level, 204 one-cell writes, contained 572 cycles after the event)
   * - 40
     - x is blocked and contained, then reset before management releases it, and management writes
       ``CONTAIN_RELEASE`` during the fence purge.
     - medium
     - No fault in the sequencer. The event restarts the 16-cycle settle time, clears ``PURGE_DONE`` and
       raises class 7 again when the fence purge ends. The release during the purge is ignored, as the
       interface states. The containment checker does not check the settle time after such an event,
       because the port has been unavailable since the block.
     - ``contain_unit`` (event after a stall block)
   * - 41
     - Ports y and x are purged in one cycle, or x shortly after y. Egress y, purging its own port, answers
       the reads of source x that it drops, and the answers are relinked into the local queue of buffer x
       after buffer x has detached it for its own fence purge.
     - medium
     - The fenced local unit of x drops them, so no host sees them, but the buffer checker flags the pops.
       The rule that no unit answers a read of a port whose fence purge has been registered is stated in the
       ordering rules. The egress frees such a read without an answer, and an answer already on its way in
       the buffer is freed there (row 51).
     - ``contain_overlap``, ``contain_two_ports`` (buffer checker of the walked queues)
   * - 42
     - Hosts s and d are purged at once, and both purges count the posted writes of the queue from s to d.
     - high
     - A queue that an earlier purge still holds detached is shared, walked once and counted once.
     - model run ``purge_counts_shared_twice``, ``contain_two_ports``
   * - 43
     - Host d is purged while the purge of s is still answering, and tracker s keeps the read of host d for
       that answer. A CA toward d is queued after the purge of d.
     - high
     - Once d is purged no unit answers a read of host d. The buffer walk frees the reads of its own fenced
       port instead of answering them, also in a list detached earlier for another port.
     - model run ``plan_answer_purged``
   * - 44
     - A 512-byte read at 0x00 toward a requester with a 128-byte boundary gets one 64-byte completion and then
       times out. The tracker logs the bytes it had not queued (448 at 0x40), while the error completion that
       leaves also carries the 64 bytes held in the egress (512 at 0x00).
     - low
     - The tracker keeps whether the queued bytes of a read have reached a boundary and logs the header of the
       error completion. The log relies on the egress holding the tail, which the store of one slot per
       tracker entry does for every legal completer. A completer that ends two completions of one read in
       one boundary block breaks it, and the log and the completion then differ.
     - ``join_timeout`` (top level), ``tracker_unit`` (timeouts behind partly answered sub-requests checked
       against the boundary of their requester), ``completion_off_boundary`` (top level)
   * - 45
     - Hosts keep many short reads outstanding to host d, which answers each at once, while host x is reset.
       Tracker d needs a cycle without a lookup for most steps of its walk, and a step is also held back by
       any lookup of the entry it holds, so with a completion in nearly every cycle the walk for x can stall
       and x never reports contained.
     - high
     - While a walk is open the tracker accepts a lookup in at most every other cycle, a lookup of a purged
       source no longer holds back the engine's copy of its entry, and a sweep yields to a new purge. The
       pass is budgeted per entry and per held completion in the architecture.
     - ``tracker_unit`` (60 reads of the purged requester in flight, a completion naming the walked entry
       offered in every cycle)
   * - 46
     - Host y is reset, then host x a few cycles later. With the fence of x in the walk, tracker x links the
       held completions of y's reads and queues a CA toward y into the queue that y's purge already
       detached, so they can reach y after its release.
     - medium
     - A read whose source has an open purge of its own gets no answer. Its held completions are freed and its
       entries released without a CA, and a read of that source still being issued is cancelled without one.
     - ``tracker_unit`` (own port fenced five cycles after a requester with six reads in flight)
   * - 50
     - Nine reads of one host toward a fenced peer (tags 1 to 9) and a read of another requester ID with tag 9
       have completions stamped behind a purged write. The first eight take the answered slots and the ninth
       the tag-9 bit. The finishing completion of the other read matches that bit and is dropped, clearing it,
       so the ninth read later gets a second CA from its tracker and the other read gets none. Keyed by the
       entry of each sub-request instead, a split read whose marked completions come from two sub-requests
       gets a second CA, and the bit of its first sub-request stays set until the next fence purge, so a
       read that takes that entry again gets none.
     - medium
     - Answered reads are kept in one bit per tracker entry of each peer, selected by the entry of the read's
       first sub-request. The tracker keeps that entry beside the static fields of every sub-request, and the
       ingress writes it into every completion descriptor (``trk_first``), the tracker's CA included. A read
       that takes the first entry of a split read again while that read is still in flight can share its bit,
       which is stated as a limitation of the egress.
     - ``egress_unit`` (answered and split answered runs, the latter failed before the fix), ``tracker_unit``
       (first entry of every result), ``contain_mark_split`` (top level)
   * - 51
     - Host x is fenced while the purge walk of another port in buffer x is answering the reads of host x
       toward that port. An answer taken from the walked list waits a few cycles for the link port and is
       linked into the local queue of buffer x after the fence purge of x has detached it, so the local unit
       pops it and a descriptor is never freed by the walk.
     - medium
     - From the detach cycle of the fence purge of the buffer's own port until its done pulse, every answer
       still waiting for the link port is freed like a client free with cells, and the purge is answered only
       once these frees are done.
     - ``cellbuf_unit`` (own fence purge 2 to 13 cycles into a peer purge answering 24 reads),
       ``contain_during_purge`` (buffer checker of the walked queues)
   * - 52
     - Tracker d is linking the held completions of a read of host x when the purge of x arrives. The engine
       finishes the splice, and the links reach buffer d after its purge detached queue ``[x][CPL]``, so the
       completions stay queued until x is readmitted and then reach x for a read it no longer has.
     - medium
     - The ingress frees every held completion that the tracker links toward an unavailable requester, as it
       drops every other completion toward it.
     - ``ingress_unit`` (links toward an unavailable and an available port), containment checker in every
       top-level test
   * - 53
     - Host x is released while completions it queued before its fence still wait for credits at egress d, so
       the marks of x are kept. A completion that x sends before its next posted write toward d carries the
       latched enqueue count as its stamp, and one sent after 1,024 more posted writes carries it again once
       the counter wraps. Both lie in the latched window and are sent as CA or dropped, although they carry
       good data.
     - high
     - The ingress toggles an epoch bit at every release from a fence and writes it into every descriptor.
       The egress latches the epoch of x with the window at the fence purge and marks only completions of
       that epoch.
     - ``egress_unit`` (wrap run, failed before the fix), ``ingress_unit`` (epoch of every descriptor),
       ``contain_mark_wrap`` (top level)
   * - 54
     - Host s has a split read toward host x. Completions of a later sub-request arrive first and are parked
       in the tracker, then x sends a posted write toward s and the completions of the earlier sub-request.
       x is fenced and the write purged. The earlier completion is marked and sent as the read's CA, and the
       parked completions, linked behind it with their older stamps, are not marked and follow the CA as
       data.
     - high
     - The egress drops every completion of the latched epoch whose read is answered, whether it is marked
       or not.
     - ``egress_unit`` (read D of the split answered run, failed before the fix), ``contain_random_1`` to
       ``contain_random_3`` (top level)
   * - 55
     - Host d, with ``rcb_128`` clear, holds its 24 posted header and 384 data credits and sends no posted
       write. Host s, with ``rcb_128`` set, keeps 55 reads of 1,024 bytes open at d, which the cap of 55
       allowed, and d answers each with 512 bytes from offset 0x40, leaving a tail of eight cells. After 45
       reads the tails hold 360 cells, and with the 120 cells of the posted credits and 32 of the non-posted
       reserve buffer d grants no credit of any class. A margin of eight cells is also too small, because
       with 20 completion headers outstanding the grant bound lets at most eight data credits out.
     - high
     - The cap charges the posted and non-posted classes the larger of their reserve and what the host's
       credits can claim (120 and 12 cells, 24 and 8 descriptors) and keeps 32 cells for the next
       completion, so N = min(floor((C − 32) / 8), D − 1), 41 at the reset values.
     - ``tracker_unit`` (cap at two settings), ``tail_room_hold``, ``tail_cap_three`` (top level)
   * - 56
     - Port d has ``tag10_enable`` clear and tracker d is nearly full. Host d answers entry 7 of host s
       with a completion that ends off its own boundary, which is taken as the read's CA and releases the
       entry at once. Host t's next read takes entry 7, and host d's next completion of the old sub-request
       matches it by index and byte count and reaches host t as t's data.
     - high
     - The entry of a malformed completion goes to quarantine, charged to no source, with ``remaining``
       lowered by the bytes that completion carried. It is released when the rest of the sub-request has
       arrived and been dropped, or at the sweep as after a timeout. The read still gets one CA.
     - ``tracker_unit`` (reuse with the table full and 8-bit tags, rest of every refused sub-request in the
       random phases), tracker checker and formal properties
   * - 57
     - Host d reads 1 KB from host x as entries 40 and 41. Entry 40 finishes and is released, and host d's
       read B takes it again while entry 41 is in flight. Host x queues completions of both behind a posted
       write and is reset. The first completion of A sets answered bit 40, B's completions and its tracker CA
       are dropped and clear it, and A's next completion leaves as a second CA.
     - high
     - The tracker keeps the first entry of a split read out of its free FIFO, retained and charged to no
       source, until the read has ended, so no two reads in flight share the entry that names them.
     - ``contain_mark_entry_reuse`` and ``contain_mark_first_held`` (top level, the first failed before the
       fix), ``tracker_unit`` (checker rule that
       the first entry of an active entry's read is never free, which fails there without the fix), formal
       proof ``tracker``
   * - 58
     - Host x is fenced, and a read of host d toward x gets its CA from the first marked completion while its
       second completion waits for completion credits of d. x is released and fenced again. The second purge
       latches the new epoch and clears the answered record, so the second completion of that read, and every
       other completion stamped behind the write that the first purge removed, leaves as data.
     - high
     - The egress keeps one window and answered record per epoch of each peer. A fence purge arms the set of
       the current epoch and leaves the other set armed until the completions of its epoch have left.
     - ``egress_unit`` (refence run) and ``contain_mark_refence`` (top level), both failed before the fix
   * - 59
     - Host x holds reads at the other hosts, so their trackers hold entries of requester x, and the other hosts
       hold 256 reads toward x. Completions arrive at every tracker, x withholds its credits until it is blocked,
       and x is reset just after its block purge was granted. The fence purge starts only once every unit has
       answered the block purge. The block walks of the other trackers take 768 to 1,856 cycles and the fence
       walk of tracker x takes 1,536 more, so the containment takes at least 2,336 cycles.
     - medium
     - The fence purge of x is granted after its settle time also while the block purge is open. Every unit
       answers each pulse once, and a unit still purging x when the fence pulse arrives covers the fence by
       one pass from where it stands and then answers both. The arbiter counts the answers owed by every
       unit and completes the purge of x when none is owed.
     - ``contain_block_fence_trackers`` (top level, purge done 1,213 and 1,216 cycles after the
       event in the two simulators), ``contain_unit`` and ``tracker_unit`` (a fence during an open block
       purge), all three failed before the fix
   * - 60
     - Management sets ``rcb_128`` of host s while 150 reads of s that were not capped are outstanding at d,
       or raises ``CELL_RESERVE(0)`` or ``SPLIT_POOL`` of port d while 55 tails hold 440 cells. The tails
       then exceed the completion room and d's completions stop.
     - medium
     - The register manual allows ``rcb_128`` of a requester, and ``SPLIT_POOL``, ``CELL_RESERVE`` and
       ``DESC_RESERVE`` of a port, to change only while the port is contained or holds no read that can
       leave a tail.
     - none, a rule for software
   * - 61
     - A requester with ``rcb_128`` set reading a completer with ``rcb_128`` clear is held to the tail cap,
       so 41 reads of 512 bytes per completion latency carry about 38% of the completion beat rate, against
       the 90% read-throughput target.
     - medium
     - The data side frees the cells ahead of a held tail once the last piece before it has read them, with
       a partial free that leaves the descriptor and the tail cells held, so the cap becomes 109. A joined
       piece reads the tail cells for the last time and frees the tail without a read of its cell list,
       because that read gave every pair of 64-byte completions a third descriptor store read. The prefetch
       keeps four heads in flops, so the completion behind the next head is in place after a pair leaves in
       two cycles.
     - ``read_throughput_64b_rcb`` (0.94 of the completion beat rate), ``cellbuf_unit`` (partial frees followed
       by reads with keep, by a free with cells at once, and by a free without cells held behind the partial
       free), ``egress_unit`` and ``reseg_unit`` (cells named by every partial free), ``tail_room_hold``
   * - 62
     - ``SPLIT_POOL`` at 172 with ``CELL_RESERVE(2)`` at 200 charges 120 + 32 + 200 cells against the 340 that
       the pool leaves, and credits stop while the descriptor rule of the register manual is met.
     - low
     - The register manual also bounds ``SPLIT_POOL`` plus the larger of each class's cell reserve and its
       credit bound (120, 12 and 124 cells) by 512.
     - none, a rule for software
   * - 63
     - The purge walk takes a list's descriptor in the cycle the last cell of the list before it is freed,
       and a list without cells (reads, completions without data, built completions) has no such cycle.
     - low
     - The architecture states that a list without cells frees its descriptor without entering the cell
       release.
     - ``cellbuf_unit`` (walks of reads)
   * - 64
     - Port x is reset while the purge of port y is open. Ingress y took a built completion or a TLP toward x
       before x became unavailable, and it waits at the enqueue port of buffer y or in its enqueue stages
       behind an ``ENQ_FREE`` that yields the store to the walk (76 cycles in the case found). It reaches the
       links more than 16 cycles later, after the purge of x has detached the queues toward x, so it stays in
       a live queue that nothing reads, and its descriptor and cells are not freed while x is contained.
     - high
     - A buffer keeps the queues of a purged port closed until the port is available again. A link into a
       closed queue joins the list that the walk holds, or starts one, and the walk frees or answers it. A
       built completion toward an unavailable port is accepted at once and discarded, without waiting for the
       enqueue stages.
     - ``contain_during_purge`` (top level), ``cellbuf_unit`` (enqueues around a purge start, a held
       completion linked 0 to 39 cycles after the purge of its port starts, some of them while the port
       drains, and a built completion toward a port that becomes unavailable)
   * - 65
     - Host x is fenced and released while its completions of the first epoch wait for completion credits
       of host d, then fenced and released again. The epoch of x is one bit, so the completions x sends
       after the second release carry the epoch of the first containment, meet its armed marks and leave
       as CA or are dropped, although x answered them.
     - high
     - A release of x from a fence is held, and shown in ``CONTAIN_STATUS.RELEASE_HELD``, while any egress
       keeps the marks of the epoch that the release would start. Those marks end when the completions of
       that epoch have left, also while x is still contained.
     - ``contain_mark_two_releases`` (top level, failed before the fix), ``contain_release_held`` (top
       level), ``egress_unit`` (refence run and the run with only old completions waiting, which failed without the second rule), ``contain_unit``
       (held, cancelled and block releases)
   * - 66
     - Buffer q holds a long purge walk of port y. Ingress q accepts a posted write toward x, which waits behind
       an ``ENQ_FREE`` that yields to the walk. x is reset, its short purge ends and management releases it, so
       ``ctn_unavail[x]`` falls and x's queues reopen. The write then links into the live queue toward x and is
       delivered after the reset. A built completion waiting in the same place does the same.
     - high
     - A buffer counts x as walked only while its enqueue port and stages hold no link toward x. Every such
       link was decided before x became unavailable, joins a closed list of x and is walked before the buffer
       answers x.
     - ``cellbuf_unit`` (a completion toward a port that waits behind two frees during the walk of another
       port, while that port is purged and released at its done pulse, failed before the fix),
       ``contain_during_purge``, ``contain_late_link_release``
   * - 67
     - Port y is purged, a read of host x toward y waits at the enqueue port of buffer x, and x is fenced and
       its buffer reports done. The read links late into a queue closed by both purges, and the walk of y
       answers it because y is another port. The CA goes to the local queue of x after x's done and is not
       freed, so host x can receive a completion for a tag from before its reset.
     - high
     - A read in a queue closed by the fence purge of the buffer's own port is freed, also when a later purge
       of its destination detaches that queue. Answers toward the local queue are freed from the fence purge
       until its done pulse or until the port is available again, whichever is later.
     - ``cellbuf_unit`` (answers of reads that a peer egress popped before the fence, sent after the done pulse
       while the port is unavailable, failed before the fix), ``contain_late_answer_fenced``
   * - 68
     - Host A issues 128 reads of 1 KB to host x at a Max Read Request Size of 512, and x answers every first
       sub-request and holds the second. Tracker x then holds 128 active and 128 retained entries, and its free
       FIFO is empty while A is charged 128 and host B has its 32 reserved entries intact in the counts. B
       cannot allocate until A's reads end or time out.
     - high
     - A retained first entry stays charged to its source, and to the tail cap, until it returns to the free FIFO.
       A's reads stop at its 32 reserved and 160 shared entries, and B keeps its 32.
     - ``tracker_unit`` (source 0 issues reads of two sub-requests with only the first answered until it is
       refused, and sources 2 and 3 then each take 32 entries, failed before the fix),
       ``tracker_retained_reservation``
   * - 69
     - Requester r withholds completion credits with ``STALL_THRESHOLD`` at 0xFFFF while completions of x from
       before its previous release wait toward r. The release of x is held for as long as r withholds, so one
       host keeps another contained.
     - medium
     - A release held for 65,536 cycles has every egress drop the completions of the older epoch of x, counted
       in ``FENCE_DROPS`` of x, and is taken once they have gone. The reads concerned end by the completion
       timeout of r.
     - ``contain_unit`` (drop exactly at the bound, release taken after the marks end, drop ended by an event),
       ``egress_unit`` (stale drop phase), ``regs_unit`` (drops counted in ``FENCE_DROPS``),
       ``contain_release_hold_bound``
   * - 70
     - Read R1's last completion is queued toward r, which withholds credits, and its retained first entry i
       returns to the free FIFO. Read R3 takes i, and x is fenced. Completions of R1 and R3 then share answered
       bit i in the egress marks.
     - medium
     - None needed. Every completion of R1 and R3, the tracker's CAs included, waits in the one completion queue
       of buffer x toward r, and R3 is allocated only after R1's last completion was linked, so R1's completions
       reach the head first. R1 sets the bit only with a completion that does not finish it, and its finishing
       completion clears the bit as it is dropped, so R3 starts with the bit clear. R1's completions leave
       otherwise only with every completion toward r (a purge or block of r) or of their epoch (the stale drop),
       which takes R3's with them. The architecture states the argument, and that the registered write of the
       bit is seen by the next head through a bypass.
     - ``egress_unit`` (four pairs of reads on one entry, R3 queued straight behind R1, which fails when the
       bit is written a cycle late without the bypass), ``contain_mark_shared_first`` and
       ``contain_mark_entry_alias`` (top level)
   * - 71
     - The start of a fence purge after a block is stated as 16 cycles after the event in the overlapping-events
       table, as 32 in the containment budget and as the settle time and four cycles in the containment unit
       test, and was measured at 19.
     - medium
     - Every purge pulse, the fence purge after a block included, comes 19 cycles after the event on the pins
       (17 cycles after the port became unavailable or was fenced). The interface specification and the budget
       state this one figure, which the sequencer already met.
     - ``contain_unit`` (every fence purge exactly 19 cycles after the pins, every purge exactly 17 cycles after
       its block or fence), and ``purge_after_settle`` of the containment checker
   * - 72
     - Read R2's last entry stops with its chain open, and in the next cycle its chain is cancelled by a purge
       while the lookup queues the last completion of read R1 with its chain closed. Both retained first entries
       return in the following cycle with that cycle's release, three writes to a free FIFO that takes two, and
       one entry is lost.
     - medium
     - The retained first entries of every read that ends in a cycle go into a return queue of eight indexes,
       which writes one of them per cycle to the free FIFO beside the registered release. An entry in the queue is
       never taken as ended again. The checker asserts that the queue stays within its depth and that every
       retained entry belongs to a live read or waits in the queue.
     - ``tracker_first_unit`` (a leave and a cancel that end two reads in one cycle, a leave and a cancel of one
       read, and three reads ended in one cycle, failed before the fix), ``tracker_unit``,
       ``tracker_read_end_collision``, the tracker proof
   * - 73
     - The count that holds tail frees behind a partial free falls when the partial free enters the purge flop,
       while the partial free leaves through the reader's free queue. If the flushed tail's free with cells
       reaches the buffer first, the descriptor is returned and reused, and the partial free then releases cells
       of a new TLP.
     - low
     - Both frees already pass through one ordered path. The free queue of the reader and the tail frees of the
       piece register meet in the one free register of the egress toward each buffer, and the count falls as
       the partial free enters that register, so the tail free follows it at least one cycle later. The
       buffer reads a waiting partial free ahead of a free with cells. The architecture text that called the
       two ways unordered was corrected.
     - ``egress_unit`` (tails flushed by a purge of the own port while every partial free waits for its cell
       reads, passed before the text was corrected and fails when the tail free ignores the count),
       ``contain_tail_partial_free``
   * - 74
     - The containment checker requires a purge at least 16 cycles after its port became unavailable. A blocked
       port has been unavailable since its block, so a fence purge granted one cycle after the event passes the
       check.
     - low
     - The checker counts the cycles since the port became unavailable and since it was fenced, each from zero
       at the change, and requires a block purge exactly 17 cycles after the first and a fence purge exactly 17
       cycles after the second.
     - ``contain_unit``, whose assertion fails when the sequencer skips the settle time after an event on a
       blocked port
   * - 75
     - A completion flagged behind a write that the fence dropped waits in buffer x's enqueue stages while the
       purge ends and x is released. Egress y has disarmed the marks of that epoch, and the flagged head is held
       while its marks are not armed, so it and every later completion of x toward y wait until the next
       containment of x.
     - high
     - A completion head of an older epoch of x, whose set of marks was disarmed at the release, is checked as if
       the set were still armed, with the window, flag and answered record of its own epoch. Such a head waits one
       cycle for its mark and holds the next release of x while it waits.
     - ``egress_unit`` (two flagged completions of one read and the walk's CA reaching the head after the release,
       then a completion of the new epoch; held without end before the fix). ``fence_flag_release`` passes but does
       not reach the race, because every flagged completion left before the release.
   * - 76
     - Completions for the entry that the tracker walk holds are matched as late bytes and make the engine read
       the entry again. A completer answering the walked reads in 64-byte pieces in walk order stalls the walk on
       every entry, and a pass over 192 entries can take about 3,000 cycles.
     - high
     - The engine takes the lookup's new remaining count of the entry it holds into its copy. Only a late
       completion that releases the entry from quarantine, or one for the head a block holds, makes the engine read
       the entry again.
     - ``tracker_unit`` (192 entries of 512-byte reads answered in 64-byte pieces in walk order: the purge answered
       after 1,287 cycles, 3,975 before the fix)
   * - 77
     - A read of host x that the fence walk of its completer answered with a CA before x was blocked, or a
       register read of x, is answered after x's release, while the interface says x receives nothing more of any
       read sent before the block. If x has reused the tag by then, the late completion ends a new read.
     - medium
     - At a block of x, every completion toward x that answers a request x sent before the block and that port x
       has not started to send is dropped, the completions port x built itself included. Each of those is counted
       once in ``PURGE_DROPS.READ_CPL``, and its descriptor is freed as it is dropped.
     - ``local_unit`` (a stand-in CA, a UR, a CA and three register reads of a blocked host, offered after the
       release before the fix), ``block_release_tag_reuse``, ``block_register_read_release`` (no completion, one
       drop counted)
   * - 78
     - An MSI-X write toward a blocked host waits and is sent after the release, although the posted writes it was
       ordered behind were purged by the block, so the handler reads stale data.
     - medium
     - The MSI-X queue of x marks every interrupt write whose stamp for a peer is unmet at the block purge of x
       and in every later cycle until the release, and drops it as a fence purge does, counted in
       ``PURGE_DROPS.MSIX``.
     - ``msix_unit`` (writes built before and during the block and after the release, failing without the marks
       and with marks at the purge only), ``block_stale_msix`` (the interrupt write is cancelled, four of eight
       writes reached the host)
   * - 79
     - A block ends the earlier reads of the blocked host with no completion at all, which the invariant of
       exactly its byte count or one error completion does not allow.
     - medium
     - No fix yet. The fix suggested is to state the exception in the requirements' terms and in the invariant checks, or
       answer each dropped read with one CA at the release within the completion timeout.
     - No test yet
   * - 80
     - Completions that a contained port x queued toward a requester that withholds completion credits keep their
       cells until that requester is blocked, after up to STALL_THRESHOLD (4,096) cycles, so the cells of x are
       free only after more than 2,048 cycles.
     - medium
     - No fix yet. The fix suggested is to block such a requester sooner while a port is contained, or accept the condition
       that the specification now states.
     - No test yet
   * - 81
     - A host that takes one beat per STALL_WEIGHT held cycles is never blocked, and a source that alternates
       writes to it and to another host falls to the slow host's rate, because posted credits are per class and
       the cap toward the slow host fills.
     - medium
     - No fix yet. The fix suggested is to also block on a queue held at its per-destination cap for longer than the threshold.
     - ``block_slow_alternating`` fails: host 1 writing alternately to a host that takes one write every 28
       cycles and to host 2 sends 71% less to host 2 than without the slow host (hosts 0 and 1 together lose
       0.4%, within the 5% of the stall-isolation figure)
   * - 82
     - With no other write of x toward y in the window, a completion flagged behind a dropped write becomes a CA
       for the whole read, and the fence walk of tracker x builds a second CA for the bytes still expected.
     - medium
     - The second CA came from the walk's CA reaching egress y behind the flagged completion after the marks of its
       epoch were disarmed. With the fix of row 75 it is checked against the answered record of its epoch and
       dropped.
     - ``egress_unit`` (the walk's CA of an older epoch behind a flagged completion, a second CA before the fix),
       ``fence_flag_lone_write`` (4 of 12 rounds reach a flagged completion that becomes the CA of the whole read
       while tracker x still expects bytes)
   * - 83
     - The last completion of the head that a block holds is dropped unmatched, so its bytes are not counted and
       the entry stays in quarantine until the sweep.
     - low
     - Completions of the head that a block holds are matched as late bytes and dropped. The CA of the block is
       built from the head's remaining bytes before the first of them, and a head whose bytes have all arrived by
       then is released instead of quarantined.
     - ``tracker_unit`` (the head answered in full and in half while the block holds it; stayed in quarantine
       before the fix), ``block_issue_answers`` (an entry left in quarantine 1,046 cycles after the answers before
       the fix)
   * - 84
     - A read of host x waits in the enqueue stages of buffer x while x is fenced and purged. x is released in the
       cycle in which the purge of the read's destination detaches its queue, which the own fence had closed. The
       read links after the release into the list of freed reads that the walk is still working through, so it is
       freed and never answered.
     - high
     - A read that would join a list of freed reads after the own port's release waits in enqueue stage 2 until the
       walk has finished that list, and then starts a list of answered reads. The wait is bounded by the length of
       the list.
     - ``cellbuf_unit`` (four reads back to back across the detach cycle; a read linked after the detach was not
       answered before the fix, in both simulators), checker assertion ``a_read_join_outcome``
   * - 85
     - Egress y grants a TLP toward host y and takes its transmit credits, and the port of y is fenced before the
       TLP starts on the wire. The transmit stop removes the TLP, the controller never sees it and keeps counting
       those credits as held by the bridge, so every containment of y loses a few credits, and after enough of them
       no TLP of that class reaches y.
     - high
     - The transmit stop gives the header and data credits of every TLP it removes back to the scheduler one cycle
       after the beat. Pieces discarded by a purge were granted without credits and give nothing back.
     - ``egress_unit`` (64 one-DW writes after a fence on the credits held; 58 before the fix, in both simulators),
       ``contain_tail_partial_sweep`` and ``contain_late_link_sweep`` (hung after the release of the port at
       offsets 363 and 9 before the fix)
   * - 86
     - A fenced host keeps sending on the credits it holds, so the ingress flag that the tracker waits for before
       its own fence walk (nothing received, nothing in the header queue, no lookup offered) stays clear while
       beats arrive. The walk starts only once the host has spent its credits, and the 2,048-cycle figure is not
       derived for that wait.
     - high
     - The receive stage takes no beat once fenced, so the wait covers only the headers that the ingress held at
       the fence, up to 64 headers with 256 cells on the credits granted before it. The idle flag now rises with the
       lookup of the last completion among them, and while the port is fenced its drops take every cycle of the
       cell release, so the wait is at most 320 cycles (row 91).
     - ``ingress_unit`` (a completion ahead of six fenced 512-byte writes held at the drop port, flag still low 8
       cycles after the fence before the fix), ``contain_flr_sending`` (a host that keeps sending on its grant
       through its function-level reset, purge done within 1,319 cycles, which the ports cannot make longer)
   * - 87
     - Transmit credits are kept across link down and hot reset, and the stop gives back only the credits of TLPs
       it removed itself. The interface does not say what the controller does with the credits of TLPs it had
       accepted and flushed at the link reset, so they are either granted twice or lost.
     - high
     - The interface now states that a link down or hot reset restarts flow control: the controller discards the
       TLPs it holds and those that start up to cycle 8, and grants its initial credits again after the event. The
       egress holds its transmit credits at zero while the link is down or in hot reset and up to the first cycle
       after, and a TLP that the stop removes gives its credits back only when it was granted after the last such
       cycle.
     - ``egress_unit`` (a link down and a hot reset with six writes waiting in the data side; 64 one-DW writes
       sent on 64 credits granted after the event, while before the fix the bridge sent more than the controller
       had granted and the test failed on exceeded header credits, in the first simulator), ``tx_credit_link_reset`` (eight link downs and hot resets of a port under traffic, no TLP
       without credits; fails on the previous RTL with the controller model that grants its credits again)
   * - 88
     - The block paragraph shows the engine the head's remaining bytes from before the first late completion, while
       the engine copy rule writes the lookup's new count into the copy, so the two texts give different CAs for a
       head that a block holds.
     - high
     - Text only. The RTL keeps the two apart (read, not proved): a late completion for the head that a block holds
       is not forwarded into the engine copy, the engine is shown the count from before the first such completion,
       and the engine writes only the state, head, age and held fields of the entry, so the entry keeps the lowered
       count. The architecture now says so.
     - ``tracker_unit`` (the head answered in full and in half while the block holds it)
   * - 89
     - A flagged completion and the walk's CA of x wait in the enqueue stages of buffer x across two releases of x,
       so the one-bit epoch comes round, the completion is taken for one of the current epoch, and it is held until
       a third fence of x.
     - high
     - A release of x from a fence is held, with ``RELEASE_HELD`` set, while the ingress of x (header queue, lookup
       stages 2 to 4, tracker results and operations, enqueue port) or the enqueue stages of buffer x hold anything,
       and for eight cycles after. Every completion of a containment is then queued before the release that ends it,
       and the marks of its epoch stay armed until it has left and hold the next release. The hold is not ended by
       the 65,536-cycle limit.
     - ``contain_unit`` (buffer x busy across the first release and ingress x across the second; checker assertion
       ``fence_ends_enq_quiet`` fires without the hold), ``cellbuf_unit`` (the flag covers every offered enqueue and
       falls once the path is empty). No top-level test reaches the race.
   * - 90
     - A read that waits in enqueue stage 2 for the walk to finish a list of freed reads, and a walk that yields to
       an append to the list under its cursor, could wait on each other.
     - medium
     - Text only. The RTL does not count the waiting read as a link into the list (read, not proved): the join and
       the walk's yield both exclude it, so the walk goes on and the wait ends with the list. The architecture now
       says so.
     - ``cellbuf_unit`` (four reads back to back across the detach cycle)
   * - 91
     - The 2,048-cycle figure is not derived again for the fence walk that now links held completions of later sub-
       requests, nor for the wait for the ingress flag. With 4 KB reads split at 128 bytes and a one-cycle link
       step, the walk and the wait come to about 2,160 cycles.
     - medium
     - The architecture gives the sum: at its worst load (all 256 entries of the port as 4 KB reads split at 128
       bytes, 172 held completions, a full ingress backlog) the fence purge of the own port takes 2,033 cycles from
       the event with the fix of row 86, and 1,871 cycles at the load the split-read pool allows. A walk of another
       port open during the wait, or a backlog beyond the credits, lengthens it further.
     - ``contain_ca_order`` (purge done 1,838 cycles after a function-level reset of a port with 256 reads toward
       it), ``tracker_fence_worst`` (256 entries, 170 held completions, 1,367 cycles) and
       ``tracker_fence_backlog`` (884 cycles), none with the ingress backlog of the budget
   * - 92
     - A late completion for the entry the walk holds can be written in the cycle in which the engine loads its
       copy, so the copy takes the old count and the entry is put in quarantine waiting for bytes that have already
       arrived.
     - medium
     - Not examined. The engine checker asserts that a copy the engine acts on equals its entry, and it did not
       fire in ``tracker_unit``, whose last phase answers the walked entries in 64-byte pieces. Whether the phase
       meets the load cycle was not checked.
     - ``tracker_unit`` (checker ``a_copy_current``)
   * - 93
     - The text says that every header drop gives up the part of its charge beyond the cells it carries. A drop
       that came before the last cell of its TLP is written would give up cells that are still to be written.
     - medium
     - Text only. A header reaches the header queue only with the last cell of its TLP or with the cut of a fence,
       so no drop comes before its cells are written. The architecture now says so.
     - ``ingress_unit`` (fence cuts of 2 to 8 cells at every cell offset)
   * - 94
     - The ingress flag can read idle from the cycle before the fence in the cycle in which the tracker takes its
       own fence pulse.
     - low
     - No change. The pulse reaches the tracker 16 cycles after the fence, so the flag is taken from cycles in
       which the fence was in force.
     - ``fence_cpl_in_ingress``
   * - 95
     - The register manual says that ``SPLIT_POOL`` is held at 172 and the architecture says at or below 172, and
       the limit has two names.
     - low
     - The register manual now says that the register is clamped to at most 172 and gives both names, the
       package constant ``SPLIT_POOL_MAX`` and ``KNTB_SPLIT_POOL_MAX`` of the C header.
     - ``regs_unit`` (writes of 0x3FF, 173 and partial writes read back as at most 172)
   * - 96
     - A block walk passes an entry that is not a head. The head of its read then receives its last completion,
       and its successor, which the walk has passed, becomes the head. The walk never returns to it, so the read
       gets part of its data and no CA.
     - high
     - While a block walk is open, the last completion of a head whose successor lies between the walk's start and
       its current index is queued, but the head stays in place with no bytes expected, and the walk answers the
       rest of the read when it reaches it.
     - ``tracker_unit`` (a head finished behind the walk; "queued 128 bytes and ended 0" without the rule)
   * - 97
     - Egress x grants a read toward x in the cycle before it registers the block purge of x, and the read is
       allocated in tracker x in the cycle in which the block walk decides on its start entry. When that entry is
       the one allocated and the engine still holds a copy of it from the previous walk, the walk takes it for
       free and passes it, and the read ends only by its completion timeout.
     - high
     - The engine counts an entry as changed from the cycle it leaves the free FIFO, so it reads the entry again
       after the allocation is written.
     - ``tracker_unit`` (reads allocated at the walk's start entry 0, 1 and 2 cycles after the purge pulse; no CA
       for the 2-cycle case before the fix), checker assertion ``a_block_walk_waits_for_alloc``
   * - 98
     - Tracker x's fence walk frees held completions through the release of buffer x, which the fence walk of
       buffer x keeps busy. With 85 posted writes of 256 bytes from host x in buffer x, the first free waits about
       712 cycles, the ordered operations behind it stop, and the last answer comes about 2,270 cycles after the
       event. A purge of another port stalls the tracker walk the same way.
     - high
     - An ``ENQ_FREE`` has a list of its own in the cell release and takes the read port in the cycles that the
       walk leaves while it waits for its cells. While the own port is fenced its list comes after the drops and
       before the walk, and otherwise the two take turns. The fence walk of the own tracker then waits for one walk
       step per ``ENQ_FREE``, and the sum of the containment budget stays 2,033 cycles. A buffer walk of
       descriptors without cells still holds an ``ENQ_FREE``, two cycles per descriptor (at most 136 cycles at the
       budget's load, and up to ``2 x 256 + 32`` for another port's purge, README known issues).
     - ``cellbuf_unit`` (phase "frees of held completions beside a purge walk", fence walk of the own port and block
       walk of a peer), ``contain_walk_release``
   * - 99
     - A requester that withholds completion credits holds the 16 built-completion descriptors with the CAs of a
       fence walk, and the ordered operation stream stops, so the CAs of every other requester wait until that
       requester is blocked (after about 4,100 cycles). With ``STALL_THRESHOLD`` at 0xFFFF it is never blocked, the
       other requesters' reads are never answered, and the release hold of row 89 never ends.
     - high
     - The tracker counts the built-completion descriptors of its buffer per requester, two of its own each and ten
       shared, and emits a CA only with room for it, so no CA stops the stream. A fence walk appends a read of a
       requester without room to a list of that requester and steps on, and the list is answered once the
       requester has room, so the other requesters never wait for it. A block walk waits for a requester without
       room until it has gone 1,024 cycles without room, then leaves its reads whole, and the purge of the own port
       passes again once it has room. A requester without room for 65,536 cycles is given up, its reads
       end without an answer and count in ``TRK_UNANSWERED``, so the purge and the release hold end. A timeout
       toward a requester without room waits for room as a walk does, and is taken by a new sweep once a requester
       passed over has room again.
     - ``tracker_unit`` (a fence with one requester withholding its CAs: the other's last CA 559 cycles after the
       fence, or 596 when the withholding requester takes one CA every 1,000 cycles, and the purge done after the
       release or after 66,030 cycles with 12 reads given up. Before the fix the CAs toward the withholding
       requester took all sixteen descriptors and the stream stopped, and with the wait for room the trickling
       requester kept the other's CAs past 3,000 cycles), ``contain_withheld_cas`` and its hot reset,
       function-level reset and reset-threshold variants (the last CA of the requester that returns its credits
       538 cycles after the event, against 6,226 before the fix), ``contain_trickle_cas`` and its function-level
       reset variant (one completion credit every 1,000 cycles, 392 cycles), ``withheld_timeout_cas`` (timeout CAs and ordinary
       completions of another requester while one withholds), checker assertions ``a_synth_never_waits``,
       ``a_synth_with_room``, ``a_own_again_with_room``, ``a_list_once``, ``a_list_fence_head``,
       ``a_list_taken_head`` and ``a_lists_empty_at_done``. The wait of a block walk is README known issue 15.
   * - 100
     - A block walk of x is open when x is reset. Completions that x sent before the event finish heads whose
       successors hold completions, and six splice jobs fill the job queue, which jobs do not leave while a walk is
       open, so the tracker takes no lookup and the ingress flag that the fence walk waits for stays low until the
       block walk ends. The fence purge then ends more than 2,500 cycles after the event.
     - high
     - While the own fence waits, lookups pass the job limit and no lookup makes a job. A head whose successor would
       need a splice is kept with no bytes expected, as at a block walk (row 96), and an error completion of a head
       with a successor is held, so the fence walk answers both. The walk invariants of rows 96, 97 and 102 are
       unchanged, because the fence walk covers every entry in one pass from where it joins.
     - ``tracker_unit`` (phase "block rounds reset with a backlog of completions"), ``contain_block_then_fence``
   * - 101
     - The block walk of a full tracker (256 entries as eight 4 KB reads of each peer split at 128 bytes, 86 held
       completions) takes about 2,242 cycles from the block by the costs the architecture gives, and 256
       single-entry reads take 2,070, against the 2,048 cycles within which the interface answers every read.
     - high
     - No fix yet. The fix suggested is to shorten the cost per entry, for example by skipping sub-requests that
       the end job has already put in quarantine.
     - No test yet (the largest block walk run is 15 reads in 21 entries, 598 cycles)
   * - 102
     - The block walk judges entry c as no head over three cycles, and in the second of them the last completion
       of head H arrives, whose successor is c. If the interval of row 96 excludes the entry under the walk, c is
       promoted after it was judged and gets no CA.
     - medium
     - No fix yet. The architecture should state that the interval includes the entry under the walk until the
       walk's decision on it is written, and the RTL be checked against it.
     - No test yet
   * - 103
     - A hot reset high for one cycle sets the transmit restart for one cycle. A piece granted in that cycle on the
       old credits is loaded once the restart has fallen, counts as charged, and its credits come back when the
       stop removes it, so after the release the bridge can send one TLP beyond the controller's credits.
     - medium
     - No fix yet. The fix suggested is to tag each grant with a restart epoch and give back only pieces granted
       in the current epoch.
     - No test yet
   * - 104
     - A write of peer y toward blocked host x is freed by the block purge and counted as retired, and y rings the
       doorbell of x 100 cycles later. The interrupt write's stamp is met, so it is not cancelled, and it reaches x
       after the release without the write, as may one behind a write that the ingress dropped during the block.
     - medium
     - No fix yet. The fix suggested is to cancel every interrupt write toward x that depends on a peer with a
       write freed or dropped during the block, until the release.
     - No test yet
   * - 105
     - The ingress flag that starts the fence walk rises when every completion received has had its lookup. The
       text does not say that the fence closes a completion whose header is in the header queue and whose payload
       beats were cut, or takes it off the count, so the flag could stay low and the walk never start.
     - medium
     - No fix yet. The interface and architecture should state what the fence does with such a completion, and
       the RTL be checked against it.
     - No test yet
   * - 106
     - The controller discards TLPs that start in cycles 0 to 8 after a link down, but the pair counters count
       them, while the register manual counts only TLPs the controller takes.
     - low
     - No fix yet. The register manual should say that such TLPs count, or the counters skip them.
     - No test yet
   * - 107
     - The cell buffer text bounds the dropped cells of a fence at 256, while the tracker budget allows a backlog
       beyond the credits, and the drop priority of a fenced port delays every walk of its buffer, not only the
       walk of the own port.
     - low
     - No fix yet. Wording.
     - No test yet
