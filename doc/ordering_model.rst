Ordering and containment rules
==============================

Ordering is kept per source and destination pair by sequence stamps. The ingress of source s counts the posted writes
it enqueues toward destination d (the enqueued count), and the egress of d counts those it has finished (the retired
count). Every non-posted request and completion of the pair carries the stamp of the last posted write it must not
pass, and the egress holds it until that stamp is met. The rules below were checked by two Murphi models before the
RTL was written, and each counterexample that the models found is listed with the rule that removes it.

Stamps and the outstanding window
---------------------------------

The enqueued and retired counts of a pair are ``SEQ_W`` bits wide. A posted write takes the next enqueued value when
it is enqueued, and a non-posted request or completion is stamped with the enqueued count at its own enqueue. The
ingress enqueues TLPs in arrival order, so a stamp covers every posted write of the pair that arrived before the TLP.
A stamp is unmet only while

``0 < (stamp - retired) mod 2^SEQ_W <= (enqueued - retired) mod 2^SEQ_W``

and met otherwise, so a stamp older than every outstanding posted write is met however long the TLP waited.

A pair must never hold more than ``2^SEQ_W - 1`` posted writes that are enqueued and not retired, because at
``2^SEQ_W`` the window reads as empty and a read passes them. A buffer holds at most 256 descriptors, so ``SEQ_W``
must be at least 9. It is 10.

A completion with Relaxed Ordering set is marked order-free and never waits for posted writes. Reads never use Relaxed
Ordering to pass a posted write. A completion that the tracker parks is stamped when it arrives and keeps that stamp
when it is spliced into the queue.

ID-based ordering table
-----------------------

With ID-based ordering a read is stamped with the sequence of the last posted write of the pair from its requester ID,
and a completion with that of its completer ID. Each pair keeps a table of recent IDs with the sequence of their last
write, and a floor. When a posted write enqueues, the entry of its ID is updated or, on a miss, the least recently
written entry is evicted, its sequence becomes the floor, and the new ID takes the entry. The victim holds the oldest
sequence in the table, so the floor never moves back. A TLP whose ID misses is stamped with the floor. An entry or
floor that the retired count has overtaken is met by the window rule, so stale entries need no clearing.

Egress timing
-------------

The retired count of a pair may advance when the last piece of a posted write is granted rather than sent, because the
transmit path keeps grant order for every TLP, including TLPs without data. A TLP without data never bypasses a piece
whose cells are still being read or checked.

The copy of the enqueued count that the scheduler of d compares with must show a posted write no later than the first
cycle in which a TLP stamped after that write can be granted. A TLP enqueued in cycle t is granted in cycle t+3 at the
earliest, so at most three register stages may lie between the ingress counter and the scheduler.

Credits are taken in the grant cycle and returned credits reach the scheduler one cycle later. A late return only
delays a grant.

Internal source
---------------

The internal source of port d keeps two queues. MSI-X writes are in the posted queue, and register-read, Unsupported
Request and Completer Abort completions in the completion queue. An MSI-X write may pass internal completions, and an
internal completion is offered only while no MSI-X write waits, so it never passes one queued before it. Every
internal TLP is stamped at creation with the enqueued count of every peer pair toward d, and leaves only when all
those stamps are met. A Completer Abort that stands in for the answer of an unavailable peer x is the exception. It is
stamped with the enqueued count of the pair from x alone and with the retired count of every other pair, so it
follows the writes of x as an answer of x would. When x is contained its writes are purged and counted retired, and
when x is blocked they keep flowing, so the writes of other hosts toward d never delay it. It is also offered while
an MSI-X write waits, because that write follows the writes of every peer. The models hold one pair, so this exception
is not model checked.

Split reads that end in error
-----------------------------

An original read ends in error when a completer returns Unsupported Request or Completer Abort status for any of its
sub-requests, or when any sub-request times out. The tracker then queues exactly one error completion toward the
requester, behind the data already queued. Its status is the status received, or Completer Abort for a timeout, its
byte count covers every byte of the original read not yet queued, and its lower address is that of the first such
byte. The error completion waits for the data of the sub-requests before it, and the read ends when it is queued. A
sub-request before it that is never answered ends the read by its timeout, with CA. When the read ends, the tracker
discards the parked completions of the read, releases its outstanding sub-requests into quarantine,
so their late completions are discarded and counted as unexpected, and cancels the sub-requests not yet issued. A
poisoned completion does not end the read. It passes marked and counts toward the byte count.

Purge at containment
--------------------

A purge frees the posted writes of a pair that are still queued and advances the retired count by the number it frees.
A posted write whose last piece has been granted is not freed. It is sent and retires then, so the purge never sets
the retired count to the enqueued count. The freed writes may be counted retired before an older write in flight,
because that write is already ahead in the transmit stream.

A TLP whose enqueue was decided before the purge can reach its queue after the purge has begun. It is freed by the same
purge. A posted write among these late links was counted in the enqueued count before the purge, and it is counted
retired once, when it is freed, whichever purges named its queue.

When host x is contained, the purge of the pair from x to each destination d marks every TLP with an unmet stamp for
that pair, and only then advances the retired count. The TLPs concerned are the completions of host x in its own
buffer and the TLPs of the internal source of d. The internal source marks its queued TLPs at the purge. The egress
latches the outstanding window of the pair at the purge and marks a completion of x at the head when its stamp lies
in that window, which also covers completions linked late. Completions that x queues after its release are stamped
with the unchanged enqueued count of x, which lies inside that window, so each completion carries the containment
epoch of x and only those of the epoch that the purge ended are marked.

.. list-table::
   :header-rows: 1

   * - Marked TLP
     - Outcome
   * - Completion with data
     - The first marked completion of an original read is sent as one Completer Abort without data, with its own byte
       count and lower address. Every later completion of the same read is discarded, including the Completer Abort
       that the tracker queues for that read at containment.
   * - Error completion
     - Sent unchanged
   * - Register-read completion of the internal source
     - Sent as a Completer Abort without data
   * - MSI-X write
     - Discarded and counted. The doorbell bits stay as written, and the pending bit is not set.

A completion with Relaxed Ordering set has no stamp to meet, so it is never marked. The completions of one read form a
run of increasing stamps in the queue, so the marked ones are the tail of that run.

Purges of two ports can run at the same time, and a port can be purged while the purge of another is in progress. For
the pair from s to d this gives two rules:

* the queues of buffer s toward d are named by the purge of s and by the purge of d, and they are freed once, with
  each posted write freed counted retired once;
* once d is purged nothing more is queued toward d, so tracker s releases the entries of every read of host d into
  quarantine when d is purged, also while a purge of s has not answered yet, and no unit answers a read of host d
  after that.

Model findings
--------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome without the rule
     - Rule
   * - A completer returns Unsupported Request for the first sub-request of a split read before the second is issued.
     - The requester receives the error completion and later the data or a second error completion of the second
       sub-request, on a tag it has retired.
     - Split reads that end in error
   * - Host x writes to d, a completion of x, an MSI-X write from a doorbell of x or a register-read completion toward d
       is stamped behind that write, and x is contained before the write is sent.
     - The write is purged and the later TLP is delivered as a success.
     - Purge at containment
   * - A register-read completion waits at the head of a single internal queue while host d withholds completion
       credits, and an MSI-X write is queued behind it.
     - The MSI-X write never leaves.
     - Internal source
   * - A pair holds ``2^SEQ_W`` outstanding posted writes.
     - A read stamped behind them reads as met and passes them.
     - Stamps and the outstanding window
   * - The enqueued count reaches the scheduler through four register stages, and a read follows a posted write in the
       next cycle.
     - The read is granted before the write is sent.
     - Egress timing
   * - A completion with data is granted and its cell read stalled, and a Completer Abort without data granted behind
       it bypasses the staging buffer.
     - The requester receives the Completer Abort before the data.
     - Egress timing
   * - The retired count advances at grant, and a read without data bypasses the staging buffer right after the last
       piece of a posted write.
     - The read is sent before the write.
     - Egress timing
   * - Host x is contained while the last piece of one of its posted writes is granted and not yet sent, and the purge
       sets the retired count to the enqueued count.
     - The retired count passes the enqueued count when the piece is sent.
     - Purge at containment
   * - Hosts s and d are both purged, and the purge of d counts the posted writes of the queue from s to d that the
       purge of s already freed.
     - The retired count passes the enqueued count.
     - Purge at containment
   * - Host d is purged while the purge of s has marked and freed but not yet answered, and tracker s keeps the split
       read of host d for that answer.
     - A CA completion toward d is queued after the purge of d and stays there.
     - Purge at containment

Ordering models
---------------

Both models are in ``model/`` and run with ``make model``, which calls ``model/check.sh all``. It checks the adopted
design, every counterexample above as a variant that must report its error, and two safe alternatives. rumur (Debian
package ``rumur``) generates the checker, which is compiled with ``-O2 -mcx16``.

The drain property of a model holds when a drained state can be reached from every state. A purge frees queues, so
from a state in which a purge can still come a drained state is always reachable, however the normal path behaves.
Each model therefore checks its drain property twice, once without purges and once with the purge of s alone, and
checks safety with both purges in a third run. Once d is purged nothing is left toward d, so the purge of d adds no
state from which a drain has to be shown.

.. list-table:: Runs of ``make model``
   :header-rows: 1

   * - Run
     - Model and settings
     - Expected
     - States
     - Time (s)
   * - ``ordering_ids``
     - message model, ``NUM_SUBS=1 PURGE_S=false PURGE_D=false``
     - no error
     - 2,363,852
     - 149
   * - ``ordering_ids_purge_s``
     - message model, ``NUM_SUBS=1 PURGE_D=false``
     - no error
     - 2,527,225
     - 232
   * - ``ordering_ids_two_purges``
     - message model, ``NUM_SUBS=1 CHECK_DRAIN=false``
     - no error
     - 2,528,716
     - 53
   * - ``ordering_split``
     - message model, ``NUM_IDS=1 MAX_PIECES=2 PURGE_S=false PURGE_D=false``
     - no error
     - 1,668,212
     - 109
   * - ``ordering_split_purge_s``
     - message model, ``NUM_IDS=1 MAX_PIECES=2 PURGE_D=false``
     - no error
     - 1,796,986
     - 66
   * - ``ordering_split_two_purges``
     - message model, ``NUM_IDS=1 MAX_PIECES=2 CHECK_DRAIN=false``
     - no error
     - 1,798,057
     - 25
   * - ``egress_pipeline``
     - egress pipeline model, ``PURGE_S=false PURGE_D=false``
     - no error
     - 463,464
     - 129
   * - ``egress_purge_s``
     - egress pipeline model, ``PURGE_D=false``
     - no error
     - 620,802
     - 146
   * - ``egress_two_purges``
     - egress pipeline model, ``CHECK_DRAIN=false``
     - no error
     - 694,323
     - 37
   * - ``plan_sub_error``
     - message model, ``NUM_IDS=1 MAX_PIECES=2 PLAN_SUB_ERROR=true``
     - completion after the read was answered
     - 18,472
     - 0
   * - ``plan_purge``
     - message model, ``NUM_SUBS=1 PLAN_PURGE=true``
     - success completion, MSI-X write and register completion behind a purged write
     - 80,413
     - 1
   * - ``shared_internal_queue``
     - message model, ``NUM_IDS=1 MAX_PIECES=2 SHARED_INTERNAL_QUEUE=true PURGE_D=false``
     - queues do not drain
     - 1,796,986
     - 104
   * - ``narrow_counter``
     - message model, ``NUM_SUBS=1 SEQ_MOD=2``
     - read passes a posted write
     - 561
     - 0
   * - ``plan_answer_purged``
     - message model, ``NUM_IDS=1 PLAN_ANSWER_PURGED=true``
     - something queued toward a contained host
     - 562
     - 0
   * - ``late_enqueued_count``
     - egress pipeline model, ``ENQUEUED_DELAY=4``
     - read passes a posted write
     - 2,791
     - 0
   * - ``slowest_enqueued_count``
     - egress pipeline model, ``ENQUEUED_DELAY=3 CHECK_DRAIN=false``
     - no error
     - 1,203,165
     - 64
   * - ``retire_at_grant``
     - egress pipeline model, ``RETIRE_AT_GRANT=true``
     - no error
     - 743,274
     - 142
   * - ``retire_at_grant_bypass``
     - egress pipeline model, ``RETIRE_AT_GRANT=true DATALESS_BYPASS=true``
     - read passes a posted write
     - 11,771
     - 0
   * - ``dataless_bypass``
     - egress pipeline model, ``DATALESS_BYPASS=true``
     - completions out of order
     - 11,692
     - 1
   * - ``purge_sets_retired``
     - egress pipeline model, ``PURGE_SETS_RETIRED=true``
     - retired count passes the enqueued count
     - 37
     - 0
   * - ``purge_counts_shared_twice``
     - egress pipeline model, ``PURGE_COUNTS_SHARED_TWICE=true``
     - retired count passes the enqueued count
     - 71
     - 0

The states and times above come from one ``make model`` (rumur 2025.02.02, GCC 12), which took 1,670 s in all on an
eight-core machine shared with other jobs at a load average of 50 to 60. Runs that expect an assertion or invariant
error use one checker thread, so that the same trace is found every time, and the others use eight. The checker
proves the drain property after the search, and that step takes most of the time of the runs that check it. The safe
alternative ``retire_at_grant`` runs with both purges, so its drain property is shown only for the states in which
both purges have come.

Message model
~~~~~~~~~~~~~

``model/ordering.m`` holds one pair (host s toward host d) and the internal source of egress d. Host s posts writes to
d, reads from d and rings a doorbell that makes an MSI-X write toward d. Host d reads from s, whose egress splits the
read into two sub-requests that tracker s matches, parks and splices, and reads a register of its own BAR0. Host s can
be contained at any moment, and so can host d, before, during or after the containment of s. Host d either returns
every credit or withholds its non-posted and completion credits for good. Each TLP carries the stamp the hardware
would compute and a reference record of the posted writes queued ahead of it, and delivery checks the reference.

It checks that reads, non-relaxed completions and internal TLPs never pass a posted write they must follow (with
ID-based ordering honoured), that posted writes arrive in order and once unless purged, that every read of host d ends
in exactly its bytes in address order or one error completion for the rest, that no success completion, MSI-X write or
register completion follows a purged write, that nothing is queued toward or delivered to host d once d is purged,
that the tracker receives no completion in a state that does not expect one, and that posted and MSI-X writes drain
while d withholds credits and everything drains otherwise.

Its size is a posted counter modulo 3, at most two writes queued in the pair, one or two pieces a write, two requester
IDs and an ID table of one entry with its floor, one read of host s at a time, one read of host d split in two, one
MSI-X write and one register read. The requester IDs are a scalarset, so the checker keeps one state for every two that
differ only in the naming of the IDs, and a TLP without ID-based ordering holds no ID. The declared size, with a split
read and two IDs together, ran past ten minutes, so the model runs in the two settings of the table and no run
combines a split read with ID-based ordering. It leaves out the other peers and the reverse pair, buffer capacity, caps
and the split-read pool, weights and token buckets (a free choice of the next TLP stands in), tag generations and
reuse, completers that split one sub-request, the re-split to the requester's Max Payload Size, readmission after
containment with its epochs and held release, the purge toward a blocked destination, the choice of victim in a larger
ID table, and the quarantine of the reads of host s in other trackers. It links every TLP in the step that stamps it.
A completion of s linked after the purge of s began is marked like one queued before it, because s queues nothing in
between, and the late link of a posted write is checked in the egress pipeline model.

Egress pipeline model
~~~~~~~~~~~~~~~~~~~~~

``model/egress_pipeline.m`` runs egress d serving source s cycle by cycle. In one cycle the ingress of s may enqueue
one TLP, the prefetch reads one descriptor, the scheduler grants at most one piece from registered state, one cell is
read unless a write takes its bank, the decode stage checks the cell read before, the transmit stage sends one beat,
and host d may free one posted credit. The enqueued and retired counts reach the scheduler through ``ENQUEUED_DELAY``
and ``RETIRED_DELAY`` register stages. The only stalls are cell reads that yield to writes, a full staging buffer and
missing credits. Containment of s purges the pair between two cycles, and a purge of d can come between any two
cycles. The first purge can find one more posted write counted by ingress s and not yet linked, which a later step
frees as a late link.

It checks that a read or completion leaves only after every posted write queued before it has sent its last beat, that
posted writes and completions stay in order, that no posted piece is sent without a credit, that the retired count
never passes the enqueued count, also with a late link freed after one or both purges, and that the pipeline drains.

Its size is a posted counter modulo 3, two writes of two one-cell pieces, one read, one completion, a staging buffer
of two pieces and two posted credits. The serial numbers that check the order of delivery count modulo 3, because at
most three TLPs of one class (one queued and two staged) are in flight at once and any overtaking among them shows a
wrong serial. It leaves out the other sources and the internal source, weights, token buckets and the class round
robin (a free choice that may also grant nothing stands in), non-posted and completion credits, the two-start packing
of the beat, the other egress ports on the descriptor read port (so the prefetch reads in every cycle, the worst case
for the enqueued count), split reads, Relaxed and ID-based ordering, multi-cell pieces, and the transmit stop of a
fenced d, so the pieces granted before the purge of d are still sent as after a block.
