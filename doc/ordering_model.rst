Ordering and containment rules
==============================

Ordering is kept per source and destination pair by sequence stamps. The
ingress of source s counts the posted writes it enqueues toward destination d
(the enqueued count), and the egress of d counts those it has finished (the
retired count). Every non-posted request and completion of the pair carries
the stamp of the last posted write it must not pass, and the egress holds it
until that stamp is met. The rules below were confirmed by the ordering models
(Ordering models, Results), and each counterexample the models found is
listed with the rule that removes it under Model findings.

Stamps and the outstanding window
---------------------------------

The enqueued and retired counts of a pair are ``SEQ_W`` bits wide. A posted
write takes the next enqueued value when it is enqueued. A non-posted request
or completion is stamped with the enqueued count at its own enqueue. The
ingress enqueues TLPs in the order they arrived on the link, so a stamp covers
every posted write of the pair that arrived before the TLP.

A stamp is unmet only while

``0 < (stamp - retired) mod 2^SEQ_W <= (enqueued - retired) mod 2^SEQ_W``

and met otherwise. A stamp older than every outstanding posted write is met,
however long the TLP waited, so counter wrap cannot hang a queue.

A pair must never hold more than ``2^SEQ_W - 1`` posted writes that are
enqueued and not retired. At ``2^SEQ_W`` outstanding writes the window reads
as empty and a read passes them. A buffer holds at most 256 descriptors, so
``SEQ_W`` must be at least 9. It is 10.

A completion with Relaxed Ordering set is marked order-free and never waits
for posted writes. Reads never use Relaxed Ordering to pass a posted write.

A completion that the tracker parks is stamped when it arrives, as if it were
queued at once, and keeps that stamp when it is spliced into the queue.

ID-based ordering table
-----------------------

With ID-based ordering, a read is stamped with the sequence of the last
posted write of the pair from its requester ID, and a completion with that of
its completer ID. Each pair keeps a table of recent IDs with the sequence of
their last write and a floor. When a posted write enqueues, the entry of its
ID is updated or, on a miss, the least recently written entry is evicted,
its sequence becomes the floor, and the new ID takes the entry. Because the
victim always holds the oldest sequence in the table, the floor never moves
back. A TLP whose ID misses is stamped with the floor. A table entry or floor
that the retired count has overtaken is met by the window rule, so stale
entries need no clearing.

Egress timing
-------------

The retired count of a pair advances when the last beat of the last piece of
a posted write is sent. It may instead advance when that last piece is
granted, because the transmit path keeps grant order. Both give the same
order at the destination port.

The staging buffer and the transmit packer keep grant order for every TLP,
including TLPs without data. A TLP without data never bypasses a piece whose
cells are still being read or checked. Such a bypass lets a Completer Abort
overtake the data of its own read, and, with the retired count advanced at
grant, a read overtake a posted write.

The copy of the enqueued count that the scheduler of d compares with must
show a posted write no later than the first cycle in which a TLP stamped after
that write can be granted. In the planned descriptor path a TLP enqueued in
cycle t is read from the descriptor store in cycle t+1, held in the prefetch
register in cycle t+2 and granted in cycle t+3 at the earliest. At most three
register stages may therefore lie between the ingress counter and the
scheduler. With four stages a read stamped behind a write is granted while the
scheduler still sees the old count, which places the stamp outside the window.

Credits are taken in the grant cycle and returned credits reach the scheduler
one cycle later through the accumulator. A late return only delays a grant,
and no piece is sent without a credit.

Internal source
---------------

The internal source of port d keeps two queues. MSI-X writes are in the
posted queue. Register-read, Unsupported Request and Completer Abort
completions are in the completion queue. An MSI-X write may pass internal
completions, and an internal completion never passes an MSI-X write queued
before it. With a single queue, a register-read completion held by the
completion credits of host d blocks every MSI-X write behind it, and posted
traffic must never wait for a completion.

Every internal TLP is stamped at creation with the enqueued count of every
peer pair toward d, and it leaves only when all those stamps are met.

Split reads that end in error
-----------------------------

An original read ends in error when a completer returns Unsupported Request
or Completer Abort status for any of its sub-requests, or when any
sub-request times out. The tracker then does the following:

- It queues exactly one error completion toward the requester, behind the
  data already queued. Its status is the status received, or Completer Abort
  for a timeout. Its byte count covers every byte of the original read not
  yet queued, and its lower address is that of the first such byte.
- It discards the parked completions of the read.
- It releases outstanding sub-requests into quarantine, so their late
  completions are discarded and counted as unexpected.
- It cancels sub-requests not yet issued.

A poisoned completion does not end the read. It passes marked and counts
toward the byte count.

Purge at containment
--------------------

A purge frees the posted writes of a pair that are still queued and advances
the retired count of the pair by the number it frees. A posted write whose
last piece has been granted is not freed. It is sent and retires then. The
purge never sets the retired count to the enqueued count, because the
in-flight write would then retire a second time and the retired count would pass
the enqueued count. The window of the pair would then show almost every stamp
as unmet, and the completions that a contained host had already returned would
never leave. The purge may count the freed writes retired before an older
write in flight, because that write is already ahead in the transmit stream.

When host x is contained, the purge of the pair from x to each destination d
first marks every queued TLP that has an unmet stamp for that pair, and only
then advances the retired count. The TLPs concerned are the completions of
host x in its own buffer and the TLPs in the internal source of d. The marks
are set at the purge and not derived later from the purged range of sequences.
TLPs created after the purge are stamped with the unchanged enqueued count of
x, which lies inside that range.

.. list-table::
   :header-rows: 1

   * - Marked TLP
     - Outcome
   * - Completion with data
     - The first marked completion of an original read is sent as one
       Completer Abort without data, with its own byte count and lower
       address. Every later completion of the same read is discarded,
       including the Completer Abort that the tracker queues for that read at
       containment.
   * - Error completion
     - Sent unchanged.
   * - Register-read completion of the internal source
     - Sent as a Completer Abort without data.
   * - MSI-X write
     - Discarded and counted. The doorbell bits stay as written, so host d
       can still read them, and the pending bit is not set.

Purges of two ports can run at the same time, and a port can be purged
while the purge of another is in progress. For the pair from s to d this
gives two rules:

- The queues of buffer s toward d are named by the purge of s and by the
  purge of d. They are freed once, and each posted write freed is counted
  retired once. Counted by both purges, the retired count passes the enqueued
  count.
- Once d is purged, nothing more is queued toward d. Tracker s releases the
  entries of every read of host d into quarantine when d is purged, also
  while a purge of s is in progress and has not answered yet, and no unit
  answers a read of host d after that (the internal source queues no CA for
  it, and an egress frees such a read without an answer). An answer queued
  after the purge of d stays queued toward a contained host, where no later
  walk removes it.

A completion with Relaxed Ordering set has no stamp to meet, so it is never
marked. The completions of one read form a run of increasing stamps in the
queue, so the marked ones are the tail of that run. The walk identifies reads
by their restored requester ID and tag, which stay unique among queued
completions until the final completion of the read has left. It continues to the tail of the queue as it
moves, so it also sees the Completer Abort completions that the tracker walk
appends.

Model findings
--------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome without the rule
     - Rule
   * - A completer returns Unsupported Request for the first sub-request of a
       split read before the second is issued.
     - The requester receives the error completion, and later the data of the
       second sub-request or a second error completion, on a tag it has
       retired.
     - Split reads that end in error
   * - Host x writes to d, a completion of x (or an MSI-X write from a
       doorbell of x, or a register-read completion toward d) is stamped
       behind that write, and x is contained before the write is sent.
     - The write is purged and the later TLP is delivered as success, so d
       acts on data that never arrived.
     - Purge at containment
   * - A register-read completion waits at the head of the internal source
       while host d withholds completion credits, and an MSI-X write is queued
       behind it.
     - The MSI-X write never leaves.
     - Internal source
   * - A pair holds ``2^SEQ_W`` outstanding posted writes.
     - A read stamped behind them reads as met and passes them.
     - Stamps and the outstanding window
   * - The enqueued count reaches the scheduler through four register stages,
       and a read follows a posted write in the next cycle.
     - The read is granted before the write is sent.
     - Egress timing
   * - A completion with data is granted, its cell read is stalled, and a
       Completer Abort without data is granted behind it and bypasses the
       staging buffer.
     - The requester receives the Completer Abort before the data.
     - Egress timing
   * - The retired count advances at grant, and a read without data bypasses
       the staging buffer right after the last piece of a posted write.
     - The read is sent before the write.
     - Egress timing
   * - Host x is contained while the last piece of one of its posted writes
       is granted and not yet sent, and the purge sets the retired count to
       the enqueued count.
     - The retired count passes the enqueued count when the piece is sent.
     - Purge at containment
   * - Host s and host d are both purged, and the purge of d counts the
       posted writes of the queue from s to d that the purge of s already
       freed.
     - The retired count passes the enqueued count.
     - Purge at containment
   * - Host d is purged while the purge of s has marked and freed but not yet
       answered, and tracker s keeps the split read of host d for that
       answer.
     - A CA completion toward d is queued after the purge of d and stays
       there.
     - Purge at containment

Model size
----------

The purge of d makes the egress pipeline model too large to check for
draining within five minutes, so it is run twice: with the purge of d and
safety only (``CHECK_DRAIN=false``), and with the drain check and without the
purge of d. No run checks that the pipeline drains after a purge of d. The
message model checks both containments with its drain check.
